# Record line unit bench: opah_pileup_line against a plain queue of the records written, at four
# parameter sets in one build and one run (tb_opah_pileup_line_sets): reduced (WINDOW_MAX 15),
# default (1023), odd (5, a line of 6 that is no power of two) and smallest (1). Every POST, the
# bypass at 0, POST changed between a read and its data, the pointer wrapping, clocks without a
# write, resets and the restart after them; the line's checker and the RAM wrapper's are bound.
PILEUP_LINE_BUILD := $(BUILD)/pileup-line
PILEUP_LINE_RTL = $(addprefix $(RTL_DIR)/,opah_pileup_pkg.sv opah_ram_flop_array.sv \
  opah_ram_sky130_tiles.sv opah_ram_1r1w.sv opah_pileup_line.sv)
PILEUP_LINE_CHECKERS := tests/pileup/checkers/opah_pileup_line_checker.sv \
  tests/readout/checkers/opah_ram_1r1w_checker.sv
PILEUP_LINE_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv \
  $(addprefix tests/pileup/unit/line/,tb_opah_pileup_line.sv tb_opah_pileup_line_sets.sv)
# The bench's one run in the name:generics form of a configuration list, for make coverage
# (cov_config_runs gives the run pileup_line_sets); its parameter sets are in the sets bench.
PILEUP_LINE_CONFIGS := sets
PILEUP_LINE_COV_RUN := pileup_line_sets
PILEUP_LINE_SEED := 61

.PHONY: test-pileup-line
test-pileup-line:
	@$(call require,$(VERILATOR))
	@dir=$(PILEUP_LINE_BUILD); mkdir -p $$dir; \
	$(VERILATOR) $(BENCH_VFLAGS) $(call block_vlt,pileup) $(PILEUP_LINE_RTL) \
	  $(pileup_MODELS) $(PILEUP_LINE_CHECKERS) $(PILEUP_LINE_TB) \
	  --top-module tb_opah_pileup_line_sets -Mdir $$dir/obj -o ../tb >$$dir/build.log 2>&1 \
	  || { cat $$dir/build.log >&2; echo "test-pileup-line: build failed" >&2; exit 1; }; \
	$$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$(PILEUP_LINE_SEED) \
	  $(call bench_cov_file,$(PILEUP_LINE_COV_RUN)) >$$dir/run.log 2>&1 \
	  || { cat $$dir/run.log >&2; echo "test-pileup-line: failed" >&2; exit 1; }; \
	$(call pileup_unit_sets_passed,tb_opah_pileup_line,$$dir/run.log)

# The sets bench's last line names how many parameter sets passed; each of them must have printed
# its own PASS line: $(1) bench, $(2) run log. The inspect bench uses it too.
define pileup_unit_sets_passed
sets=$$(sed -n 's/^PASS $(1)_sets: \([0-9]*\) parameter sets passed$$/\1/p' $(2)); \
passes=$$(grep -c '^PASS $(1):' $(2) || true); \
grep '^PASS $(1):' $(2) || true; \
[ -n "$$sets" ] && [ "$$passes" -eq "$$sets" ] \
  || { cat $(2) >&2; echo "$(1): $$passes PASS lines, $${sets:-no} sets passed" >&2; exit 1; }; \
echo "PASS $(1)_sets: $$sets parameter sets"
endef
