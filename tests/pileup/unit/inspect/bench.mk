# Inspection unit bench: opah_pileup_inspect against the specification's rules kept as a list of
# the history's trigger clocks and the last veto clock (not an age register), at four parameter
# sets in one build and one run (tb_opah_pileup_inspect_sets): reduced (WINDOW_MAX 15, HOLDOFF_MAX
# 15), default (1023, 1023), smallest (1, 1) and mixed (6, 3). Pairs around PRE and POST, windows
# of 0 and WINDOW_MAX, gaps past the age register's range, restarts, hold-off restart and run-out,
# resets; the inspection's checker is bound.
PILEUP_INSPECT_BUILD := $(BUILD)/pileup-inspect
PILEUP_INSPECT_RTL = $(addprefix $(RTL_DIR)/,opah_pileup_pkg.sv opah_pileup_inspect.sv)
PILEUP_INSPECT_CHECKERS := tests/pileup/checkers/opah_pileup_inspect_checker.sv
PILEUP_INSPECT_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv \
  $(addprefix tests/pileup/unit/inspect/,tb_opah_pileup_inspect.sv \
  tb_opah_pileup_inspect_sets.sv)
# The bench's one run in the name:generics form of a configuration list, for make coverage
# (cov_config_runs gives the run pileup_inspect_sets); its parameter sets are in the sets bench.
PILEUP_INSPECT_CONFIGS := sets
PILEUP_INSPECT_COV_RUN := pileup_inspect_sets
PILEUP_INSPECT_SEED := 71

# pileup_unit_sets_passed is defined in tests/pileup/unit/line/bench.mk.
.PHONY: test-pileup-inspect
test-pileup-inspect:
	@$(call require,$(VERILATOR))
	@dir=$(PILEUP_INSPECT_BUILD); mkdir -p $$dir; \
	$(VERILATOR) $(BENCH_VFLAGS) $(call block_vlt,pileup) $(PILEUP_INSPECT_RTL) \
	  $(PILEUP_INSPECT_CHECKERS) $(PILEUP_INSPECT_TB) \
	  --top-module tb_opah_pileup_inspect_sets -Mdir $$dir/obj -o ../tb >$$dir/build.log 2>&1 \
	  || { cat $$dir/build.log >&2; echo "test-pileup-inspect: build failed" >&2; exit 1; }; \
	$$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$(PILEUP_INSPECT_SEED) \
	  $(call bench_cov_file,$(PILEUP_INSPECT_COV_RUN)) >$$dir/run.log 2>&1 \
	  || { cat $$dir/run.log >&2; echo "test-pileup-inspect: failed" >&2; exit 1; }; \
	$(call pileup_unit_sets_passed,tb_opah_pileup_inspect,$$dir/run.log)
