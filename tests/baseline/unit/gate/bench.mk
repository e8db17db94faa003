# Gate unit bench: opah_baseline_gate against a reference of the specification's withdraw, admit,
# hold, trigger-hold and shut limit rules, at the default set (DATA_W 16, AVG_LOG2_MAX 10,
# HOLD_MAX 1023, SHUT_LIMIT 4096), the reduced set (8, 3, 15, 32), the smallest hold with the
# gate's lowest limit (HOLD_MAX 1, SHUT_LIMIT 2; DATA_W 4, AVG_LOG2_MAX 1), a limit below the hold
# (HOLD_MAX 1023, SHUT_LIMIT 8; DATA_W 12, AVG_LOG2_MAX 6) and the widest simulated counters
# (HOLD_MAX 65535, SHUT_LIMIT 65536: a 16-bit shut counter; DATA_W 16, AVG_LOG2_MAX 12), each on a
# fixed seed. Limits of 17 to 20 bits (SHUT_LIMIT 65,537 up to 2^20, the specification's largest)
# are elaborated only, not simulated: each directed shut case counts up to the limit and the
# trigger trains several times over, so a run there takes minutes to an hour instead of seconds.
BASELINE_GATE_BUILD := $(BUILD)/baseline-gate
BASELINE_GATE_RTL = $(addprefix $(RTL_DIR)/,opah_baseline_pkg.sv opah_baseline_gate.sv)
BASELINE_GATE_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv \
  tests/baseline/unit/gate/tb_opah_baseline_gate.sv
BASELINE_GATE_CONFIGS := \
  default:DATA_W=16,AVG_LOG2_MAX=10,HOLD_MAX=1023,SHUT_LIMIT=4096,SEED=401 \
  reduced:DATA_W=8,AVG_LOG2_MAX=3,HOLD_MAX=15,SHUT_LIMIT=32,SEED=402 \
  smallest:DATA_W=4,AVG_LOG2_MAX=1,HOLD_MAX=1,SHUT_LIMIT=2,SEED=403 \
  limit_below_hold:DATA_W=12,AVG_LOG2_MAX=6,HOLD_MAX=1023,SHUT_LIMIT=8,SEED=404 \
  widest:DATA_W=16,AVG_LOG2_MAX=12,HOLD_MAX=65535,SHUT_LIMIT=65536,SEED=405
# Elaborated only (bench and gate, Verilator): the smallest limit of each width from 17 to 20 bits
# and the largest legal one.
BASELINE_GATE_ELAB_CONFIGS := \
  shut17:DATA_W=16,AVG_LOG2_MAX=12,HOLD_MAX=65535,SHUT_LIMIT=65537 \
  shut18:DATA_W=16,AVG_LOG2_MAX=12,HOLD_MAX=65535,SHUT_LIMIT=131073 \
  shut19:DATA_W=16,AVG_LOG2_MAX=12,HOLD_MAX=65535,SHUT_LIMIT=262145 \
  shut20:DATA_W=16,AVG_LOG2_MAX=12,HOLD_MAX=65535,SHUT_LIMIT=524289 \
  shut_max:DATA_W=16,AVG_LOG2_MAX=12,HOLD_MAX=65535,SHUT_LIMIT=1048576

.PHONY: test-baseline-gate
test-baseline-gate:
	@$(call require,$(VERILATOR))
	@for config in $(BASELINE_GATE_ELAB_CONFIGS); do \
	  name=$${config%%:*}; generics=$${config#*:}; dir=$(BASELINE_GATE_BUILD)/$$name; \
	  mkdir -p $$dir; \
	  $(VERILATOR) --lint-only --timing -Wno-fatal -Werror-USERERROR $(call block_vlt,baseline) \
	    $(BASELINE_GATE_RTL) $(BASELINE_GATE_TB) --top-module tb_opah_baseline_gate \
	    $$(echo "$$generics" | tr ',' '\n' | sed 's/^/-G/') >$$dir/elab.log 2>&1 \
	    || { cat $$dir/elab.log >&2; echo "test-baseline-gate: $$name elaboration failed" >&2; \
	      exit 1; }; \
	  echo "test-baseline-gate: $$name ($$generics) elaborated, not simulated"; \
	done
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
