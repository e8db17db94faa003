# Discriminator unit bench: opah_trigger_disc with the control checkers bound, at DATA_W 16 and at
# the reduced DATA_W 8, each on a fixed seed.
DISC_BUILD := $(BUILD)/disc
DISC_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv tests/shaper/unit/disc/tb_opah_trigger_disc.sv
DISC_CHECKERS := $(addprefix tests/shaper/checkers/,opah_coef_loader_checker.sv \
  opah_trigger_disc_checker.sv opah_input_stage_checker.sv opah_output_stage_checker.sv \
  opah_reset_sync_checker.sv opah_control_binds.sv)
DISC_CONFIGS := default:DATA_W=16,SEED=21 reduced:DATA_W=8,SEED=22

.PHONY: test-disc
test-disc:
	@$(call require,$(VERILATOR))
	@for config in $(DISC_CONFIGS); do \
	  name=$${config%%:*}; generics=$${config#*:}; dir=$(DISC_BUILD)/$$name; \
	  seed=$${generics##*SEED=}; mkdir -p $$dir; \
	  $(VERILATOR) $(BENCH_VFLAGS) $(RTL_VLT) $(RTL_SRC) $(DISC_CHECKERS) $(DISC_TB) \
	    --top-module tb_opah_trigger_disc $$(echo "$$generics" | tr ',' '\n' | sed 's/^/-G/') \
	    -Mdir $$dir/obj -o ../tb >$$dir/build.log 2>&1 \
	    || { cat $$dir/build.log >&2; echo "test-disc: $$name build failed" >&2; exit 1; }; \
	  $$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$$seed $(call bench_cov_file,disc_$$name) \
	    >$$dir/run.log 2>&1 \
	    || { cat $$dir/run.log >&2; echo "test-disc: $$name failed" >&2; exit 1; }; \
	  grep '^PASS tb_opah_trigger_disc' $$dir/run.log \
	    || { cat $$dir/run.log >&2; echo "test-disc: $$name gave no PASS line" >&2; exit 1; }; \
	done
