# Gate unit bench: opah_baseline_gate against a reference of the specification's withdraw, admit
# and hold rules, at the default set (DATA_W 16, AVG_LOG2_MAX 10, HOLD_MAX 1023), the reduced set
# (8, 3, 15) and the smallest hold (HOLD_MAX 1, DATA_W 4, AVG_LOG2_MAX 1), each on a fixed seed.
BASELINE_GATE_BUILD := $(BUILD)/baseline-gate
BASELINE_GATE_RTL = $(addprefix $(RTL_DIR)/,opah_baseline_pkg.sv opah_baseline_gate.sv)
BASELINE_GATE_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv \
  tests/baseline/unit/gate/tb_opah_baseline_gate.sv
BASELINE_GATE_CONFIGS := \
  default:DATA_W=16,AVG_LOG2_MAX=10,HOLD_MAX=1023,SEED=401 \
  reduced:DATA_W=8,AVG_LOG2_MAX=3,HOLD_MAX=15,SEED=402 \
  smallest:DATA_W=4,AVG_LOG2_MAX=1,HOLD_MAX=1,SEED=403

.PHONY: test-baseline-gate
test-baseline-gate:
	@$(call require,$(VERILATOR))
	@for config in $(BASELINE_GATE_CONFIGS); do \
	  name=$${config%%:*}; generics=$${config#*:}; dir=$(BASELINE_GATE_BUILD)/$$name; \
	  seed=$${generics##*SEED=}; mkdir -p $$dir; \
	  $(VERILATOR) $(BENCH_VFLAGS) $(call block_vlt,baseline) $(BASELINE_GATE_RTL) \
	    $(BASELINE_GATE_TB) --top-module tb_opah_baseline_gate \
	    $$(echo "$$generics" | tr ',' '\n' | sed 's/^/-G/') -Mdir $$dir/obj -o ../tb \
	    >$$dir/build.log 2>&1 \
	    || { cat $$dir/build.log >&2; echo "test-baseline-gate: $$name build failed" >&2; \
	      exit 1; }; \
	  $$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$$seed \
	    $(call bench_cov_file,baseline_gate_$$name) >$$dir/run.log 2>&1 \
	    || { cat $$dir/run.log >&2; echo "test-baseline-gate: $$name failed" >&2; exit 1; }; \
	  grep '^PASS tb_opah_baseline_gate' $$dir/run.log \
	    || { cat $$dir/run.log >&2; echo "test-baseline-gate: $$name gave no PASS line" >&2; \
	      exit 1; }; \
	done
