# OpenROAD-flow-scripts design settings for opah_shaper on sky130hd (one 25 MHz clock).
# Paths are relative to this file, or built from the flow's $(FLOW_HOME) and the kit's $(PDK_ROOT).

OPAH_FLOW_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
OPAH_ROOT := $(abspath $(OPAH_FLOW_DIR)/../..)
include $(OPAH_ROOT)/flow/common.mk

export DESIGN_NAME = opah_shaper

# The same file list every other tool reads; the package comes first in it.
export VERILOG_FILES = $(addprefix $(OPAH_ROOT)/rtl/,$(shell cat $(OPAH_ROOT)/rtl/opah_shaper.f))
export SDC_FILE = $(OPAH_FLOW_DIR)/constraint.sdc

# Hierarchical mode keeps a unit as its own ABC run only above this size (NAND2 equivalents). No
# unit of this block reaches it, so the netlist is flat: kept as modules, the carry-save trees
# could not absorb the constant bits of their rows, which cost 24 % more cell area.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 60000

# Floorplan for some tens of thousands of cells: the synthesized cell area, about 0.42 mm^2
# (flow/shaper/README.md), at about a third of a 1,160 x 1,160 um core, with one empty site
# padded on each side of every cell in global and detailed placement. At 43 % utilization,
# no padding and PLACE_DENSITY 0.55 the global route had no overflow, but detailed routing
# started with 43,757 met1 shorts where the compressor trees' pins crowd the lowest layer; the
# padding leaves room to reach every pin, and the density target stays a little above the
# padded utilization (about 42 %) so the cells spread evenly. The core sits 10 um inside the die
# on every side, room for the pins.
export DIE_AREA = 0 0 1180 1180
export CORE_AREA = 10 10 1170 1170
export PLACE_DENSITY = 0.50
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
# Global-route capacity: the platform takes 20 % off every layer; this block takes 40 % off met1
# and 30 % off met2, which the pin access needs, and so moves signal wires to met3 to met5 (48 %
# and less used in the earlier runs).
export FASTROUTE_TCL = $(OPAH_FLOW_DIR)/fastroute.tcl
# Before placement every register-to-register path has more than 16 ns of slack at the slow
# corner, so timing-driven placement would only add run time.
export GPL_TIMING_DRIVEN = 0
