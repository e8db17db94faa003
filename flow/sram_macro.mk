# Flow settings of a block with tiles of the kit's sram_1rw1r_32_256_8_sky130 macro, included by
# its flow/<block>/config.mk after flow/common.mk (flow/README.md, "SRAM macros").
OPAH_SRAM_DIR := $(PDK_ROOT)/sky130A/libs.ref/sky130_sram_macros

# The macro's LEF with the platform's layer names (written by flow/sram_prepare.sh into the work
# folder before the flow starts), its GDS, and its typical Liberty for synthesis, which
# blackboxes it.
export ADDITIONAL_LEFS = $(WORK_HOME)/macros/sram_1rw1r_32_256_8_sky130.lef
export ADDITIONAL_GDS = $(OPAH_SRAM_DIR)/gds/sram_1rw1r_32_256_8_sky130.gds
export ADDITIONAL_LIBS = $(OPAH_SRAM_DIR)/lib/sram_1rw1r_32_256_8_sky130_TT_1p8V_25C.lib

# The macro has slow and fast Liberty only at 1.8 V and 25 C (SS and FF process), not at the
# standard cells' corners: it is timed at the nearest the kit has.
SLOW_LIB_FILES += $(OPAH_SRAM_DIR)/lib/sram_1rw1r_32_256_8_sky130_SS_1p8V_25C.lib
FAST_LIB_FILES += $(OPAH_SRAM_DIR)/lib/sram_1rw1r_32_256_8_sky130_FF_1p8V_25C.lib

# The macro's supply pins are vdd and gnd, which the platform's global connections do not name:
# sram_power.tcl ties them to VDD and VSS before the platform's PDN script, whose macro grids
# connect the macros' met4 pins to the met5 straps.
export MACRO_PLACE_HALO = 20 20
export PRE_PDN_TCL = $(OPAH_ROOT)/flow/sram_power.tcl
