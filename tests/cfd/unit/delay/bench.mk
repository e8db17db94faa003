# Delay register unit bench: opah_cfd_delay against a reference delay line in the bench, at four
# parameter sets in one build and one run (tb_opah_cfd_delay_sets): the default set (DATA_W 16,
# DELAY_MAX 32), the reduced set (8, 4), the largest delay (16, 64) and the smallest widths (4, 1).
# No checker is bound to the delay register on its own (the top's checker reads its entries inside
# the whole block).
CFD_DELAY_BUILD := $(BUILD)/cfd-delay
CFD_DELAY_RTL = $(addprefix $(RTL_DIR)/,opah_cfd_pkg.sv opah_cfd_delay.sv)
CFD_DELAY_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv \
  $(addprefix tests/cfd/unit/delay/,tb_opah_cfd_delay.sv tb_opah_cfd_delay_sets.sv)
# The bench's one run in the name:generics form of a configuration list, for make coverage
# (cov_config_runs gives the run cfd_delay_sets); its parameter sets are in the sets bench.
CFD_DELAY_CONFIGS := sets
CFD_DELAY_COV_RUN := cfd_delay_sets
CFD_DELAY_SEED := 91

# cfd_unit_sets_passed is defined in tests/cfd/unit/divider/bench.mk.
.PHONY: test-cfd-delay
test-cfd-delay:
	@$(call require,$(VERILATOR))
	@dir=$(CFD_DELAY_BUILD); mkdir -p $$dir; \
	$(VERILATOR) $(BENCH_VFLAGS) $(call block_vlt,cfd) $(CFD_DELAY_RTL) $(CFD_DELAY_TB) \
	  --top-module tb_opah_cfd_delay_sets -Mdir $$dir/obj -o ../tb >$$dir/build.log 2>&1 \
	  || { cat $$dir/build.log >&2; echo "test-cfd-delay: build failed" >&2; exit 1; }; \
	$$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$(CFD_DELAY_SEED) \
	  $(call bench_cov_file,$(CFD_DELAY_COV_RUN)) >$$dir/run.log 2>&1 \
	  || { cat $$dir/run.log >&2; echo "test-cfd-delay: failed" >&2; exit 1; }; \
	$(call cfd_unit_sets_passed,tb_opah_cfd_delay,$$dir/run.log)
