# Flow settings every block shares, included by flow/<block>/config.mk after it has set
# OPAH_ROOT: the sign-off corners, hold margin and core count.
OPAH_SC_LIB_DIR := $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib

export PLATFORM = sky130hd
# slang reads the packages, packed structs and type parameters that Yosys's own reader does not.
export SYNTH_HDL_FRONTEND = slang
# Without -noabc the generic ABC pass turns the adders into ripple chains before the flow's own
# adder mapping sees them.
export SYNTH_ARGS = -noabc

# Sign-off corners: setup at slow (ss, 100 C, 1.60 V), hold at fast (ff, -40 C, 1.95 V).
export CORNERS = slow fast
export SLOW_LIB_FILES = $(OPAH_SC_LIB_DIR)/sky130_fd_sc_hd__ss_100C_1v60.lib
export FAST_LIB_FILES = $(OPAH_SC_LIB_DIR)/sky130_fd_sc_hd__ff_n40C_1v95.lib
# Over-fix hold by 0.15 ns so the fast corner keeps positive hold slack after routing, where the
# extracted wires differ from the estimates the repair worked with.
export HOLD_SLACK_MARGIN = 0.15

# Extraction rules: set on the flow's command line (flow/flow.mk), since the platform's
# configuration, read after this file, would override an assignment here.

export NUM_CORES := $(shell nproc)
