# OpenROAD-flow-scripts design settings for opah_cfd on sky130hd (one 25 MHz clock, no macros).
# Paths are relative to this file, or built from the flow's $(FLOW_HOME) and the kit's $(PDK_ROOT).
OPAH_FLOW_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
OPAH_ROOT := $(abspath $(OPAH_FLOW_DIR)/../..)
include $(OPAH_ROOT)/flow/common.mk

export DESIGN_NAME = opah_cfd

# The same file list every other tool reads; the packages come first in it.
export VERILOG_FILES = $(addprefix $(OPAH_ROOT)/rtl/,$(shell cat $(OPAH_ROOT)/rtl/opah_cfd.f))
export SDC_FILE = $(OPAH_FLOW_DIR)/constraint.sdc

# Flat synthesis (the flow's default): the block is a few thousand cells, and the shaper found that
# a carry-save tree kept as a module of its own cannot absorb the constant bits of its rows.

# Floorplan: the synthesized cell area, about 0.104 mm^2 (README.md), at about 45 % core
# utilization; the core sits 10 um inside the die on every side, room for the pins.
export DIE_AREA = 0 0 500 500
export CORE_AREA = 10 10 490 490
export PLACE_DENSITY = 0.55
