# Gate unit bench: opah_baseline_gate against a reference of the specification's withdraw, admit,
# hold, trigger-hold and shut limit rules, at the default set (DATA_W 16, AVG_LOG2_MAX 10,
# HOLD_MAX 1023, SHUT_LIMIT 4096), the reduced set (8, 3, 15, 32), the smallest hold with the
# lowest legal limit (HOLD_MAX 1, SHUT_LIMIT 3; DATA_W 4, AVG_LOG2_MAX 1), the lowest legal
# limit at the default hold (HOLD_MAX 1023, SHUT_LIMIT 1025; DATA_W 12, AVG_LOG2_MAX 6) and the
# widest counters (HOLD_MAX 65534, SHUT_LIMIT 65536, the largest legal pair; DATA_W 16,
# AVG_LOG2_MAX 12), each on a fixed seed.
BASELINE_GATE_BUILD := $(BUILD)/baseline-gate
BASELINE_GATE_RTL = $(addprefix $(RTL_DIR)/,opah_baseline_pkg.sv opah_baseline_gate.sv)
BASELINE_GATE_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv \
  tests/baseline/unit/gate/tb_opah_baseline_gate.sv
BASELINE_GATE_CONFIGS := \
  default:DATA_W=16,AVG_LOG2_MAX=10,HOLD_MAX=1023,SHUT_LIMIT=4096,SEED=401 \
  reduced:DATA_W=8,AVG_LOG2_MAX=3,HOLD_MAX=15,SHUT_LIMIT=32,SEED=402 \
  smallest:DATA_W=4,AVG_LOG2_MAX=1,HOLD_MAX=1,SHUT_LIMIT=3,SEED=403 \
  lowest_limit:DATA_W=12,AVG_LOG2_MAX=6,HOLD_MAX=1023,SHUT_LIMIT=1025,SEED=404 \
  widest:DATA_W=16,AVG_LOG2_MAX=12,HOLD_MAX=65534,SHUT_LIMIT=65536,SEED=405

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
