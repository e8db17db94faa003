# Window unit bench: opah_baseline_window against the bench's own queue of the admitted samples
# and its plain sum, restarted by the flush, by the gate's shut limit or by both, with the RAM
# checker bound: at the default set (DATA_W 16, AVG_LOG2_MAX 10, 512 x 32 in two macro tiles of
# the project's macro model; every N), at one tile (AVG_LOG2_MAX 9; N = 0, 1, 2, 8 and 9 swept),
# at the reduced set (8, 3: flops, every N) and at the smallest window (DATA_W 4, AVG_LOG2_MAX 1:
# one word, every N), each on a fixed seed.
BASELINE_WINDOW_BUILD := $(BUILD)/baseline-window
BASELINE_WINDOW_RTL = $(addprefix $(RTL_DIR)/,opah_baseline_pkg.sv opah_ram_flop_array.sv \
  opah_ram_sky130_tiles.sv opah_ram_1r1w.sv opah_baseline_window.sv) $(baseline_MODELS)
BASELINE_WINDOW_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv \
  tests/readout/checkers/opah_ram_1r1w_checker.sv tests/readout/checkers/opah_ram_1r1w_bind.sv \
  tests/baseline/unit/window/tb_opah_baseline_window.sv
BASELINE_WINDOW_CONFIGS := \
  default:DATA_W=16,AVG_LOG2_MAX=10,EVERY_N=1,SEED=421 \
  one_tile:DATA_W=16,AVG_LOG2_MAX=9,EVERY_N=0,SEED=422 \
  reduced:DATA_W=8,AVG_LOG2_MAX=3,EVERY_N=1,SEED=423 \
  smallest:DATA_W=4,AVG_LOG2_MAX=1,EVERY_N=1,SEED=424

.PHONY: test-baseline-window
test-baseline-window:
	@$(call require,$(VERILATOR))
	@for config in $(BASELINE_WINDOW_CONFIGS); do \
	  name=$${config%%:*}; generics=$${config#*:}; dir=$(BASELINE_WINDOW_BUILD)/$$name; \
	  seed=$${generics##*SEED=}; mkdir -p $$dir; \
	  $(VERILATOR) $(BENCH_VFLAGS) $(call block_vlt,baseline) $(BASELINE_WINDOW_RTL) \
	    $(BASELINE_WINDOW_TB) --top-module tb_opah_baseline_window \
	    $$(echo "$$generics" | tr ',' '\n' | sed 's/^/-G/') -Mdir $$dir/obj -o ../tb \
	    >$$dir/build.log 2>&1 \
	    || { cat $$dir/build.log >&2; echo "test-baseline-window: $$name build failed" >&2; \
	      exit 1; }; \
	  $$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$$seed \
	    $(call bench_cov_file,baseline_window_$$name) >$$dir/run.log 2>&1 \
	    || { cat $$dir/run.log >&2; echo "test-baseline-window: $$name failed" >&2; exit 1; }; \
	  grep '^PASS tb_opah_baseline_window' $$dir/run.log \
	    || { cat $$dir/run.log >&2; echo "test-baseline-window: $$name gave no PASS line" >&2; \
	      exit 1; }; \
	done
