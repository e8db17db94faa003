# Arming unit bench: opah_cfd_arming with its checker bound, against a reference of the
# specification's state table in the bench, at four parameter sets in one build and one run
# (tb_opah_cfd_arming_sets): the default set (DATA_W 16, FRACTION_W 8, WINDOW_MAX 255), the
# reduced set (8, 4, 15), the smallest widths (4, 1, 1) and the largest (16, 12, 1023).
CFD_ARMING_BUILD := $(BUILD)/cfd-arming
CFD_ARMING_RTL = $(addprefix $(RTL_DIR)/,opah_cfd_pkg.sv opah_cfd_arming.sv)
CFD_ARMING_CHECKERS := $(addprefix tests/cfd/checkers/,opah_cfd_arming_checker.sv \
  opah_cfd_binds.sv)
CFD_ARMING_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv \
  $(addprefix tests/cfd/unit/arming/,tb_opah_cfd_arming.sv tb_opah_cfd_arming_sets.sv)
# The bench's one run in the name:generics form of a configuration list, for make coverage
# (cov_config_runs gives the run cfd_arming_sets); its parameter sets are in the sets bench.
CFD_ARMING_CONFIGS := sets
CFD_ARMING_COV_RUN := cfd_arming_sets
CFD_ARMING_SEED := 101

# cfd_unit_sets_passed is defined in tests/cfd/unit/divider/bench.mk.
.PHONY: test-cfd-arming
test-cfd-arming:
	@$(call require,$(VERILATOR))
	@dir=$(CFD_ARMING_BUILD); mkdir -p $$dir; \
	$(VERILATOR) $(BENCH_VFLAGS) $(call block_vlt,cfd) $(CFD_ARMING_RTL) $(CFD_ARMING_CHECKERS) \
	  $(CFD_ARMING_TB) --top-module tb_opah_cfd_arming_sets -Mdir $$dir/obj -o ../tb \
	  >$$dir/build.log 2>&1 \
	  || { cat $$dir/build.log >&2; echo "test-cfd-arming: build failed" >&2; exit 1; }; \
	$$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$(CFD_ARMING_SEED) \
	  $(call bench_cov_file,$(CFD_ARMING_COV_RUN)) >$$dir/run.log 2>&1 \
	  || { cat $$dir/run.log >&2; echo "test-cfd-arming: failed" >&2; exit 1; }; \
	$(call cfd_unit_sets_passed,tb_opah_cfd_arming,$$dir/run.log)
