# Loader unit bench: opah_coef_loader with the control checkers bound, at the default parameters and
# at a small set (COEF_W 12, COEF_FRAC 10, SECTIONS 2), each on a fixed seed.
LOADER_BUILD := $(BUILD)/loader
LOADER_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv tests/shaper/unit/loader/tb_opah_coef_loader.sv
LOADER_CHECKERS := $(addprefix tests/shaper/checkers/,opah_coef_loader_checker.sv \
  opah_trigger_disc_checker.sv opah_input_stage_checker.sv opah_output_stage_checker.sv \
  opah_reset_sync_checker.sv opah_control_binds.sv)
LOADER_CONFIGS := default:COEF_W=27,COEF_FRAC=24,SECTIONS=3,SEED=11 \
  small:COEF_W=12,COEF_FRAC=10,SECTIONS=2,SEED=12

.PHONY: test-loader
test-loader:
	@$(call require,$(VERILATOR))
	@for config in $(LOADER_CONFIGS); do \
	  name=$${config%%:*}; generics=$${config#*:}; dir=$(LOADER_BUILD)/$$name; \
	  seed=$${generics##*SEED=}; mkdir -p $$dir; \
	  $(VERILATOR) $(BENCH_VFLAGS) $(RTL_VLT) $(RTL_SRC) $(LOADER_CHECKERS) $(LOADER_TB) \
	    --top-module tb_opah_coef_loader $$(echo "$$generics" | tr ',' '\n' | sed 's/^/-G/') \
	    -Mdir $$dir/obj -o ../tb >$$dir/build.log 2>&1 \
	    || { cat $$dir/build.log >&2; echo "test-loader: $$name build failed" >&2; exit 1; }; \
	  $$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$$seed $(call bench_cov_file,loader_$$name) \
	    >$$dir/run.log 2>&1 \
	    || { cat $$dir/run.log >&2; echo "test-loader: $$name failed" >&2; exit 1; }; \
	  grep '^PASS tb_opah_coef_loader' $$dir/run.log \
	    || { cat $$dir/run.log >&2; echo "test-loader: $$name gave no PASS line" >&2; exit 1; }; \
	done
