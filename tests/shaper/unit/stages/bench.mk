# Stages unit bench: input stage, output stage, sticky flags and reset synchronizer with the control
# checkers bound, at the package's default DATA_W and GUARD_W and at DATA_W 8 / GUARD_W 4, each on a
# fixed seed.
STAGES_BUILD := $(BUILD)/stages
STAGES_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv tests/shaper/unit/stages/tb_opah_stages.sv
STAGES_CHECKERS := $(addprefix tests/shaper/checkers/,opah_coef_loader_checker.sv \
  opah_trigger_disc_checker.sv opah_input_stage_checker.sv opah_output_stage_checker.sv \
  opah_reset_sync_checker.sv opah_control_binds.sv)
STAGES_CONFIGS := default:STICKY_W=3,SEED=31 \
  reduced:DATA_W=8,GUARD_W=4,STICKY_W=2,SEED=32

.PHONY: test-stages
test-stages:
	@$(call require,$(VERILATOR))
	@for config in $(STAGES_CONFIGS); do \
	  name=$${config%%:*}; generics=$${config#*:}; dir=$(STAGES_BUILD)/$$name; \
	  seed=$${generics##*SEED=}; mkdir -p $$dir; \
	  $(VERILATOR) $(BENCH_VFLAGS) $(RTL_VLT) $(RTL_SRC) $(STAGES_CHECKERS) $(STAGES_TB) \
	    --top-module tb_opah_stages $$(echo "$$generics" | tr ',' '\n' | sed 's/^/-G/') \
	    -Mdir $$dir/obj -o ../tb >$$dir/build.log 2>&1 \
	    || { cat $$dir/build.log >&2; echo "test-stages: $$name build failed" >&2; exit 1; }; \
	  $$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$$seed $(call bench_cov_file,stages_$$name) \
	    >$$dir/run.log 2>&1 \
	    || { cat $$dir/run.log >&2; echo "test-stages: $$name failed" >&2; exit 1; }; \
	  grep '^PASS tb_opah_stages' $$dir/run.log \
	    || { cat $$dir/run.log >&2; echo "test-stages: $$name gave no PASS line" >&2; exit 1; }; \
	done
