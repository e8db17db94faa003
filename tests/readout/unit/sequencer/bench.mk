# Sequencer unit bench: opah_readout_sequencer with the ring in an opah_ram_1r1w and a bench model
# of the writer and the descriptor FIFO, the sequencer's and the RAM's checkers bound, at the
# default parameters (the ring in four macro tiles) and at the reduced set (flops), each on a
# fixed seed.
READOUT_SEQ_BUILD := $(BUILD)/readout-sequencer
READOUT_SEQ_RTL = $(addprefix $(RTL_DIR)/,opah_readout_pkg.sv opah_readout_sequencer.sv \
  opah_ram_flop_array.sv opah_ram_sky130_tiles.sv opah_ram_1r1w.sv) $(readout_MODELS)
READOUT_SEQ_CHECKERS := $(addprefix tests/readout/checkers/,opah_ram_1r1w_checker.sv \
  opah_ram_1r1w_bind.sv opah_readout_desc_fifo_checker.sv opah_readout_sequencer_checker.sv \
  opah_readout_binds.sv)
READOUT_SEQ_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv \
  tests/readout/unit/sequencer/tb_opah_readout_sequencer.sv
READOUT_SEQ_CONFIGS := \
  default:DATA_W=16,BUF_SAMPLES=2048,PRE_MAX=255,MAX_EVENT=1024,DESC_DEPTH=16,SEED=71 \
  reduced:DATA_W=8,BUF_SAMPLES=64,PRE_MAX=7,MAX_EVENT=32,DESC_DEPTH=4,SEED=72

.PHONY: test-readout-sequencer
test-readout-sequencer:
	@$(call require,$(VERILATOR))
	@for config in $(READOUT_SEQ_CONFIGS); do \
	  name=$${config%%:*}; generics=$${config#*:}; dir=$(READOUT_SEQ_BUILD)/$$name; \
	  seed=$${generics##*SEED=}; mkdir -p $$dir; \
	  $(VERILATOR) $(BENCH_VFLAGS) $(call block_vlt,readout) $(READOUT_SEQ_RTL) \
	    $(READOUT_SEQ_CHECKERS) $(READOUT_SEQ_TB) --top-module tb_opah_readout_sequencer \
	    $$(echo "$$generics" | tr ',' '\n' | sed 's/^/-G/') -Mdir $$dir/obj -o ../tb \
	    >$$dir/build.log 2>&1 \
	    || { cat $$dir/build.log >&2; echo "test-readout-sequencer: $$name build failed" >&2; \
	      exit 1; }; \
	  $$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$$seed \
	    $(call bench_cov_file,readout_sequencer_$$name) >$$dir/run.log 2>&1 \
	    || { cat $$dir/run.log >&2; echo "test-readout-sequencer: $$name failed" >&2; exit 1; }; \
	  grep '^PASS tb_opah_readout_sequencer' $$dir/run.log \
	    || { cat $$dir/run.log >&2; echo "test-readout-sequencer: $$name gave no PASS line" >&2; \
	      exit 1; }; \
	done
