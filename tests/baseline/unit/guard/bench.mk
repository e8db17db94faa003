# Admission line unit bench: opah_baseline_guard against a reference built from the history of the
# s1 clocks, every G from 0 to PRE_GUARD_MAX, at the default set (DATA_W 16, PRE_GUARD_MAX 31), the
# reduced set (8, 3), the shortest line (PRE_GUARD_MAX 1) and one that is not a power of two less
# one (PRE_GUARD_MAX 5, DATA_W 4), each on a fixed seed.
BASELINE_GUARD_BUILD := $(BUILD)/baseline-guard
BASELINE_GUARD_RTL = $(addprefix $(RTL_DIR)/,opah_baseline_pkg.sv opah_baseline_guard.sv)
BASELINE_GUARD_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv \
  tests/baseline/unit/guard/tb_opah_baseline_guard.sv
BASELINE_GUARD_CONFIGS := \
  default:DATA_W=16,PRE_GUARD_MAX=31,SEED=411 \
  reduced:DATA_W=8,PRE_GUARD_MAX=3,SEED=412 \
  shortest:DATA_W=8,PRE_GUARD_MAX=1,SEED=413 \
  odd:DATA_W=4,PRE_GUARD_MAX=5,SEED=414

.PHONY: test-baseline-guard
test-baseline-guard:
	@$(call require,$(VERILATOR))
	@for config in $(BASELINE_GUARD_CONFIGS); do \
	  name=$${config%%:*}; generics=$${config#*:}; dir=$(BASELINE_GUARD_BUILD)/$$name; \
	  seed=$${generics##*SEED=}; mkdir -p $$dir; \
	  $(VERILATOR) $(BENCH_VFLAGS) $(call block_vlt,baseline) $(BASELINE_GUARD_RTL) \
	    $(BASELINE_GUARD_TB) --top-module tb_opah_baseline_guard \
	    $$(echo "$$generics" | tr ',' '\n' | sed 's/^/-G/') -Mdir $$dir/obj -o ../tb \
	    >$$dir/build.log 2>&1 \
	    || { cat $$dir/build.log >&2; echo "test-baseline-guard: $$name build failed" >&2; \
	      exit 1; }; \
	  $$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$$seed \
	    $(call bench_cov_file,baseline_guard_$$name) >$$dir/run.log 2>&1 \
	    || { cat $$dir/run.log >&2; echo "test-baseline-guard: $$name failed" >&2; exit 1; }; \
	  grep '^PASS tb_opah_baseline_guard' $$dir/run.log \
	    || { cat $$dir/run.log >&2; echo "test-baseline-guard: $$name gave no PASS line" >&2; \
	      exit 1; }; \
	done
