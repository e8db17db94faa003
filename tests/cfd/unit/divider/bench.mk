# Divider unit bench: opah_cfd_divider alone against integer division in the bench, at four
# parameter sets in one build and one run (tb_opah_cfd_divider_sets): reduced, C_W 13 and FINE_W 4
# (the reduced set), every legal pair a > 0 >= c(n) of 13 bits, one a clock, on 64 instances of
# 262,208 clocks each, then random pairs; default, C_W 25 and FINE_W 10, random pairs with the
# range ends; narrow, C_W 6 and FINE_W 1 (the smallest widths), every legal pair; wide, C_W 29 and
# FINE_W 16 (the largest), random pairs. Random gaps and resets mid-run at every set. The divider's
# checker is instantiated by the bench on each set's main instance (a bind would also reach the
# sweep's instances, where its assertion threads would cost most of the run).
CFD_DIVIDER_BUILD := $(BUILD)/cfd-divider
CFD_DIVIDER_RTL = $(addprefix $(RTL_DIR)/,opah_cfd_pkg.sv opah_cfd_divider.sv)
CFD_DIVIDER_CHECKERS := tests/cfd/checkers/opah_cfd_divider_checker.sv
CFD_DIVIDER_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv \
  $(addprefix tests/cfd/unit/divider/,tb_opah_cfd_divider_lane.sv tb_opah_cfd_divider.sv \
  tb_opah_cfd_divider_sets.sv)
# The bench's one run in the name:generics form of a configuration list, for make coverage
# (cov_config_runs gives the run cfd_divider_sets); its parameter sets are in the sets bench.
CFD_DIVIDER_CONFIGS := sets
CFD_DIVIDER_COV_RUN := cfd_divider_sets
CFD_DIVIDER_SEED := 81

.PHONY: test-cfd-divider
test-cfd-divider:
	@$(call require,$(VERILATOR))
	@dir=$(CFD_DIVIDER_BUILD); mkdir -p $$dir; \
	$(VERILATOR) $(BENCH_VFLAGS) $(call block_vlt,cfd) $(CFD_DIVIDER_RTL) $(CFD_DIVIDER_CHECKERS) \
	  $(CFD_DIVIDER_TB) --top-module tb_opah_cfd_divider_sets -Mdir $$dir/obj -o ../tb \
	  >$$dir/build.log 2>&1 \
	  || { cat $$dir/build.log >&2; echo "test-cfd-divider: build failed" >&2; exit 1; }; \
	$$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$(CFD_DIVIDER_SEED) \
	  $(call bench_cov_file,$(CFD_DIVIDER_COV_RUN)) >$$dir/run.log 2>&1 \
	  || { cat $$dir/run.log >&2; echo "test-cfd-divider: failed" >&2; exit 1; }; \
	$(call cfd_unit_sets_passed,tb_opah_cfd_divider,$$dir/run.log)

# The sets bench's last line names how many parameter sets passed; each of them must have printed
# its own PASS line: $(1) bench, $(2) run log. The delay and arming benches use it too.
define cfd_unit_sets_passed
sets=$$(sed -n 's/^PASS $(1)_sets: \([0-9]*\) parameter sets passed$$/\1/p' $(2)); \
passes=$$(grep -c '^PASS $(1):' $(2) || true); \
grep '^PASS $(1):' $(2) || true; \
[ -n "$$sets" ] && [ "$$passes" -eq "$$sets" ] \
  || { cat $(2) >&2; echo "$(1): $$passes PASS lines, $${sets:-no} sets passed" >&2; exit 1; }; \
echo "PASS $(1)_sets: $$sets parameter sets"
endef
