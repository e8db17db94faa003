# OpenROAD-flow-scripts design settings for opah_pileup on sky130hd (one 25 MHz clock, no macros).
# Paths are relative to this file, or built from the flow's $(FLOW_HOME) and the kit's $(PDK_ROOT).
OPAH_FLOW_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
OPAH_ROOT := $(abspath $(OPAH_FLOW_DIR)/../..)
include $(OPAH_ROOT)/flow/common.mk

export DESIGN_NAME = opah_pileup

# The same file list every other tool reads; the package comes first in it. The record line is
# 1,024 x 4 = 4,096 bits, which opah_ram_1r1w keeps in flops: no macro, no SRAM settings.
export VERILOG_FILES = $(addprefix $(OPAH_ROOT)/rtl/,$(shell cat $(OPAH_ROOT)/rtl/opah_pileup.f))
export SDC_FILE = $(OPAH_FLOW_DIR)/constraint.sdc

# Flat synthesis (the flow's default): the block is a flop array with its read mux and a few small
# counters, nothing a kept hierarchy would help.

# Floorplan: the synthesized cell area (README.md) at about 45 % core utilization; the core sits
# 10 um inside the die on every side, room for the pins.
export DIE_AREA = 0 0 720 720
export CORE_AREA = 10 10 710 710
export PLACE_DENSITY = 0.55
