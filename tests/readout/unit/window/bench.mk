# Window tracker unit bench: opah_readout_window driven by a bench model of the writer's outputs,
# the descriptor FIFO's fill and the readout's releases, at the default and the reduced parameter
# sets, each on a fixed seed. No checker is bound to the window tracker on its own (the writer's
# checker is bound into the top and needs the whole block).
READOUT_WINDOW_BUILD := $(BUILD)/readout-window
READOUT_WINDOW_RTL = $(addprefix $(RTL_DIR)/,opah_readout_pkg.sv opah_readout_window.sv)
READOUT_WINDOW_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv \
  tests/readout/unit/window/tb_opah_readout_window.sv
READOUT_WINDOW_CONFIGS := \
  default:BUF_SAMPLES=2048,PRE_MAX=255,POST_MAX=767,MAX_EVENT=1024,DESC_DEPTH=16,DATA_W=16,SEED=51 \
  reduced:BUF_SAMPLES=64,PRE_MAX=7,POST_MAX=15,MAX_EVENT=32,DESC_DEPTH=4,DATA_W=8,SEED=52

.PHONY: test-readout-window
test-readout-window:
	@$(call require,$(VERILATOR))
	@for config in $(READOUT_WINDOW_CONFIGS); do \
	  name=$${config%%:*}; generics=$${config#*:}; dir=$(READOUT_WINDOW_BUILD)/$$name; \
	  seed=$${generics##*SEED=}; mkdir -p $$dir; \
	  $(VERILATOR) $(BENCH_VFLAGS) $(call block_vlt,readout) $(READOUT_WINDOW_RTL) \
	    $(READOUT_WINDOW_TB) --top-module tb_opah_readout_window \
	    $$(echo "$$generics" | tr ',' '\n' | sed 's/^/-G/') -Mdir $$dir/obj -o ../tb \
	    >$$dir/build.log 2>&1 \
	    || { cat $$dir/build.log >&2; echo "test-readout-window: $$name build failed" >&2; exit 1; }; \
	  $$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$$seed \
	    $(call bench_cov_file,readout_window_$$name) >$$dir/run.log 2>&1 \
	    || { cat $$dir/run.log >&2; echo "test-readout-window: $$name failed" >&2; exit 1; }; \
	  grep '^PASS tb_opah_readout_window' $$dir/run.log \
	    || { cat $$dir/run.log >&2; echo "test-readout-window: $$name gave no PASS line" >&2; \
	      exit 1; }; \
	done
