# gatelevel: the netlist of `make synth` on the kit's functional cell models, at the default
# parameters (the netlist's). Icarus starts it from unknown state, checks reset and the release
# (tests/shaper/gate) and plays one case's vectors; Verilator runs it through the top-level bench on every
# case, without the checkers, which bind to RTL internals a flat netlist no longer has.
# Included after tests/*/bench.mk and flow/flow.mk, whose variables its rules use.
IVERILOG ?= iverilog
VVP ?= vvp
GATE_BUILD ?= $(BUILD)/gate
GATE_DIR := tests/shaper/gate
# The Yosys netlist as the flow (flow/flow.mk) leaves it; another one can be named instead.
GATE_NETLIST ?= $(call flow_work,shaper)/results/sky130hd/opah_shaper/base/1_2_yosys.v
GATE_CELL_DIR = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/verilog
GATE_CELLS = $(GATE_CELL_DIR)/primitives.v $(GATE_CELL_DIR)/sky130_fd_sc_hd.v
# Sources a netlist is older than at its peril: the RTL, its file list and the flow settings.
GATE_NETLIST_INPUTS = $(RTL_SRC) $(RTL_F) flow/shaper/config.mk
# Icarus: swap_toggle's first accepted commit is at cycle 452, so 700 cycles carry a programmed set
# through the cascade; GATE_CYCLES=0 plays the whole case (about 4 minutes).
GATE_CASE ?= swap_toggle
GATE_CYCLES ?= 700
# Verilator: whole cases through the top-level bench, a few seconds each.
GATE_TOP_CASES ?= $(TOP_CASES)
GATE_TIMEOUT := 600
GATE_COPY := $(GATE_BUILD)/opah_shaper_gates.v
GATE_TOP_BIN := $(GATE_BUILD)/top/Vtb_opah_shaper
GATE_CELL_DEFINES := -DFUNCTIONAL
# Verilator takes the netlist's two flop cells from behavioral stand-ins (tests/shaper/gate) in place of
# the kit's table-based ones, which race there; a netlist with any other sequential cell is refused.
# The stand-ins come first and MODDUP is off so that the kit's later definitions are the ones dropped.
GATE_VLT_FLOP_CELLS := sky130_fd_sc_hd__dfrtp_1 sky130_fd_sc_hd__dfstp_1
GATE_VLT_FLOPS := $(GATE_DIR)/gate_dfrtp_model.sv $(GATE_DIR)/gate_dfstp_model.sv
# The flat netlist's C++ took about 4 minutes to compile unoptimized on 8 cores, 18 at the bench's
# usual -Os on 6; a whole case then runs in about a second.
GATE_VLT_FLAGS = $(BENCH_VFLAGS) -Wno-MODDUP -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  $(GATE_CELL_DEFINES) -DUNIT_DELAY= --timescale 1ns/1ps --top-module tb_opah_shaper \
  -o Vtb_opah_shaper

.PHONY: gatelevel gatelevel-netlist gatelevel-icarus gatelevel-verilator

gatelevel: gatelevel-icarus gatelevel-verilator
	@echo "PASS gatelevel: $(GATE_NETLIST) in Icarus ($(GATE_CASE)) and Verilator ($(GATE_TOP_CASES))"

# Fails unless the netlist is there, newer than every source it comes from, and names the top.
gatelevel-netlist:
	@[ -f "$(GATE_NETLIST)" ] || { echo "error: no synthesized netlist $(GATE_NETLIST): run make synth-shaper" >&2; exit 1; }
	@for source in $(GATE_NETLIST_INPUTS); do \
	  [ "$(GATE_NETLIST)" -nt $$source ] \
	    || { echo "error: $(GATE_NETLIST) is older than $$source: run make synth again" >&2; exit 1; }; \
	done
	@grep -q '^module opah_shaper(' "$(GATE_NETLIST)" \
	  || { echo "error: $(GATE_NETLIST) holds no module opah_shaper" >&2; exit 1; }
	@for cells in $(GATE_CELLS); do [ -f "$$cells" ] \
	  || { echo "error: no cell models $$cells: PDK_ROOT must hold sky130A" >&2; exit 1; }; done

# The copy for Verilator has its module renamed for the stand-in top (tests/shaper/gate); it is rewritten
# only when the netlist changed, so the Verilator build is not redone for nothing.
$(GATE_COPY): gatelevel-netlist
	@mkdir -p $(@D)
	@sed 's/^module opah_shaper(/module opah_shaper_gates(/' "$(GATE_NETLIST)" > $@.new
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

# Icarus with unit clock-to-Q delay in the flops, as the cell models are written for it.
gatelevel-icarus: gatelevel-netlist $(VECTORS_DIR)/stamp
	@$(call require,$(IVERILOG))
	@$(call require,$(VVP))
	@mkdir -p $(GATE_BUILD)
	$(IVERILOG) -g2012 $(GATE_CELL_DEFINES) -DUNIT_DELAY='#1' -s tb_gate_reset \
	  -o $(GATE_BUILD)/tb_gate_reset.vvp $(GATE_CELLS) "$(GATE_NETLIST)" $(GATE_DIR)/tb_gate_reset.sv \
	  > $(GATE_BUILD)/icarus_build.log 2>&1 || { tail -n 20 $(GATE_BUILD)/icarus_build.log; exit 1; }
	@log=$(GATE_BUILD)/$(GATE_CASE).icarus.log; \
	if timeout $(GATE_TIMEOUT) $(VVP) -n $(GATE_BUILD)/tb_gate_reset.vvp \
	    +vec=$(VECTORS_DIR)/$(GATE_CASE).vec +case=$(GATE_CASE) +cycles=$(GATE_CYCLES) \
	    > $$log 2>&1 && grep -q '^PASS gate/$(GATE_CASE):' $$log; then \
	  grep '^PASS gate/' $$log; \
	else tail -n 15 $$log; echo "FAIL gate/$(GATE_CASE): see $$log"; exit 1; fi

$(GATE_TOP_BIN): $(GATE_COPY) rtl/opah_pkg.sv $(GATE_VLT_FLOPS) $(GATE_DIR)/opah_shaper_gates_wrap.sv \
    $(TOP_TB_SRC)
	@$(call require,$(VERILATOR))
	@sequential=$$(grep -oE '^ *sky130_fd_sc_hd__[a-z0-9_]+' $(GATE_COPY) | sed 's/^ *//' | sort -u \
	  | grep -E '__(s?e?df|s?dl[^y])' | grep -vxF $(addprefix -e ,$(GATE_VLT_FLOP_CELLS)) || true); \
	if [ -n "$$sequential" ]; then \
	  echo "error: the netlist has flops without a Verilator stand-in:" $$sequential >&2; exit 1; fi
	@mkdir -p $(@D)
	$(VERILATOR) $(GATE_VLT_FLAGS) rtl/opah_pkg.sv $(GATE_VLT_FLOPS) $(GATE_CELLS) $(GATE_COPY) \
	  $(GATE_DIR)/opah_shaper_gates_wrap.sv $(TOP_TB_SRC) -Mdir $(@D) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

gatelevel-verilator: $(GATE_TOP_BIN) $(VECTORS_DIR)/stamp
	@mkdir -p $(GATE_BUILD)/top/runs
	@rm -f $(GATE_BUILD)/top/runs/*
	@fail=0; for case in $(GATE_TOP_CASES); do \
	  $(call top_run_case,$(GATE_TOP_BIN),$(VECTORS_DIR),$$case,$(GATE_BUILD)/top/runs,gate-top); \
	done; [ $$fail -eq 0 ]
