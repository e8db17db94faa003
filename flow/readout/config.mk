# OpenROAD-flow-scripts design settings for opah_readout on sky130hd (one 25 MHz clock), with
# four tiles of the kit's sram_1rw1r_32_256_8_sky130 macro for the sample ring.
OPAH_FLOW_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
OPAH_ROOT := $(abspath $(OPAH_FLOW_DIR)/../..)
include $(OPAH_ROOT)/flow/common.mk
include $(OPAH_ROOT)/flow/sram_macro.mk

export DESIGN_NAME = opah_readout

# The same file list every other tool reads; the package comes first in it. The macro's
# simulation model is not in it: synthesis blackboxes the macro from its Liberty.
export VERILOG_FILES = $(addprefix $(OPAH_ROOT)/rtl/,$(shell cat $(OPAH_ROOT)/rtl/opah_readout.f))
export SDC_FILE = $(OPAH_FLOW_DIR)/constraint.sdc

export SYNTH_HIERARCHICAL = 1

# Floorplan: four macros of 376 x 446 um with their halos, and the logic beside them.
export DIE_AREA = 0 0 1100 1100
export CORE_AREA = 10 10 1090 1090
export PLACE_DENSITY = 0.55
