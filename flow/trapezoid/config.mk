# OpenROAD-flow-scripts design settings for opah_trapezoid on sky130hd (one 25 MHz clock), with
# two tiles of the kit's sram_1rw1r_32_256_8_sky130 macro for delay line 2 (512 x 17 bits).
OPAH_FLOW_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
OPAH_ROOT := $(abspath $(OPAH_FLOW_DIR)/../..)
include $(OPAH_ROOT)/flow/common.mk
include $(OPAH_ROOT)/flow/sram_macro.mk

export DESIGN_NAME = opah_trapezoid

# The same file list every other tool reads; the packages come first in it. The macro's
# simulation model is not in it: synthesis blackboxes the macro from its Liberty.
export VERILOG_FILES = $(addprefix $(OPAH_ROOT)/rtl/,$(shell cat $(OPAH_ROOT)/rtl/opah_trapezoid.f))
export SDC_FILE = $(OPAH_FLOW_DIR)/constraint.sdc

# Hierarchical mode keeps a unit as its own ABC run only above this size (NAND2 equivalents), as
# for the shaper: kept as a module, the pole-zero multiply's carry-save tree could not absorb the
# constant bits of its rows (the Booth sign constant, the zero bits of each row).
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 60000

# Floorplan: two macros of 376 x 446 um with 20 um halos, and the logic beside them (line 1's
# 4,096 flops the largest part of it). Not yet run through placement: the area is sized from the
# synthesized cell area (README.md).
export DIE_AREA = 0 0 1100 1100
export CORE_AREA = 10 10 1090 1090
export PLACE_DENSITY = 0.55
