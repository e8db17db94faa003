# OpenROAD-flow-scripts design settings for opah_baseline on sky130hd (one 25 MHz clock), with
# two tiles of the kit's sram_1rw1r_32_256_8_sky130 macro for the averaging window (512 x 32 bits).
OPAH_FLOW_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
OPAH_ROOT := $(abspath $(OPAH_FLOW_DIR)/../..)
include $(OPAH_ROOT)/flow/common.mk
include $(OPAH_ROOT)/flow/sram_macro.mk

export DESIGN_NAME = opah_baseline

# The same file list every other tool reads; the package comes first in it. The macro's
# simulation model is not in it: synthesis blackboxes the macro from its Liberty.
export VERILOG_FILES = $(addprefix $(OPAH_ROOT)/rtl/,$(shell cat $(OPAH_ROOT)/rtl/opah_baseline.f))
export SDC_FILE = $(OPAH_FLOW_DIR)/constraint.sdc

# Floorplan: two macros of 376 x 446 um with 20 um halos, and a few thousand cells of logic
# beside them (about 47,000 um^2, the admission line's flops the largest part): side by side
# the macros and halos take 832 um of the 880 um core. Not yet run through placement: the
# area is sized from the macros and the synthesized cell area (README.md).
export DIE_AREA = 0 0 900 900
export CORE_AREA = 10 10 890 890
export PLACE_DENSITY = 0.55
