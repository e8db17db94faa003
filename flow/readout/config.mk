# OpenROAD-flow-scripts design settings for opah_readout on sky130hd (one 25 MHz clock), with
# four tiles of the kit's sram_1rw1r_32_256_8_sky130 macro for the sample ring.
OPAH_FLOW_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
OPAH_ROOT := $(abspath $(OPAH_FLOW_DIR)/../..)
OPAH_SC_LIB_DIR := $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib
OPAH_SRAM_DIR := $(PDK_ROOT)/sky130A/libs.ref/sky130_sram_macros

export DESIGN_NAME = opah_readout
export PLATFORM = sky130hd

# The same file list every other tool reads; the package comes first in it. The macro's
# simulation model is not in it: synthesis blackboxes the macro from its Liberty.
export VERILOG_FILES = $(addprefix $(OPAH_ROOT)/rtl/,$(shell cat $(OPAH_ROOT)/rtl/opah_readout.f))
export SDC_FILE = $(OPAH_FLOW_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# Without -noabc the generic ABC pass turns the adders into ripple chains before the flow's own
# adder mapping sees them.
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# The macro: its LEF with the platform's layer names (written by prepare_macros.sh into the work
# folder before the flow starts), its GDS, and its typical Liberty for synthesis, which
# blackboxes it.
export ADDITIONAL_LEFS = $(WORK_HOME)/macros/sram_1rw1r_32_256_8_sky130.lef
export ADDITIONAL_GDS = $(OPAH_SRAM_DIR)/gds/sram_1rw1r_32_256_8_sky130.gds
export ADDITIONAL_LIBS = $(OPAH_SRAM_DIR)/lib/sram_1rw1r_32_256_8_sky130_TT_1p8V_25C.lib

# Sign-off corners: setup at slow (ss, 100 C, 1.60 V), hold at fast (ff, -40 C, 1.95 V) for the
# standard cells. The macro has slow and fast Liberty only at 1.8 V and 25 C (SS and FF process),
# so its corners are not the cells' corners: the nearest the kit has.
export CORNERS = slow fast
export SLOW_LIB_FILES = $(OPAH_SC_LIB_DIR)/sky130_fd_sc_hd__ss_100C_1v60.lib \
  $(OPAH_SRAM_DIR)/lib/sram_1rw1r_32_256_8_sky130_SS_1p8V_25C.lib
export FAST_LIB_FILES = $(OPAH_SC_LIB_DIR)/sky130_fd_sc_hd__ff_n40C_1v95.lib \
  $(OPAH_SRAM_DIR)/lib/sram_1rw1r_32_256_8_sky130_FF_1p8V_25C.lib
export HOLD_SLACK_MARGIN = 0.15

export RCX_RULES = $(PDK_ROOT)/sky130A/libs.tech/openlane/rules.openrcx.sky130A.nom.calibre

export NUM_CORES := $(shell nproc)

# Floorplan: four macros of 376 x 446 um in two columns with 20 um halos, and the logic beside
# them. The macros' power pins are vdd and gnd, which the platform's global connections do not
# name: macro_power.tcl adds them before the platform's PDN script, whose macro grids tie the
# macros' met4 pins to the met5 straps.
export DIE_AREA = 0 0 1100 1100
export CORE_AREA = 10 10 1090 1090
export MACRO_PLACE_HALO = 20 20
export PRE_PDN_TCL = $(OPAH_FLOW_DIR)/macro_power.tcl
export PLACE_DENSITY = 0.55
