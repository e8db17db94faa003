# Descriptor FIFO unit bench: opah_readout_desc_fifo with its checker bound, at DESC_DEPTH 16 with
# the default descriptor, at the reduced set's 4 and at the smallest legal depth, 2, with the
# reduced descriptor, each on a fixed seed.
READOUT_FIFO_BUILD := $(BUILD)/readout-fifo
READOUT_FIFO_RTL = $(addprefix $(RTL_DIR)/,opah_readout_pkg.sv opah_readout_desc_fifo.sv)
READOUT_FIFO_CHECKERS := $(addprefix tests/readout/checkers/,opah_readout_desc_fifo_checker.sv \
  opah_readout_binds.sv)
READOUT_FIFO_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv \
  tests/readout/unit/fifo/tb_opah_readout_desc_fifo.sv
READOUT_FIFO_CONFIGS := default:DESC_DEPTH=16,ADDR_W=11,SEED=61 \
  reduced:DESC_DEPTH=4,ADDR_W=6,SEED=62 smallest:DESC_DEPTH=2,ADDR_W=6,SEED=63

.PHONY: test-readout-fifo
test-readout-fifo:
	@$(call require,$(VERILATOR))
	@for config in $(READOUT_FIFO_CONFIGS); do \
	  name=$${config%%:*}; generics=$${config#*:}; dir=$(READOUT_FIFO_BUILD)/$$name; \
	  seed=$${generics##*SEED=}; mkdir -p $$dir; \
	  $(VERILATOR) $(BENCH_VFLAGS) $(call block_vlt,readout) $(READOUT_FIFO_RTL) \
	    $(READOUT_FIFO_CHECKERS) $(READOUT_FIFO_TB) --top-module tb_opah_readout_desc_fifo \
	    $$(echo "$$generics" | tr ',' '\n' | sed 's/^/-G/') -Mdir $$dir/obj -o ../tb \
	    >$$dir/build.log 2>&1 \
	    || { cat $$dir/build.log >&2; echo "test-readout-fifo: $$name build failed" >&2; exit 1; }; \
	  $$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$$seed \
	    $(call bench_cov_file,readout_fifo_$$name) >$$dir/run.log 2>&1 \
	    || { cat $$dir/run.log >&2; echo "test-readout-fifo: $$name failed" >&2; exit 1; }; \
	  grep '^PASS tb_opah_readout_desc_fifo' $$dir/run.log \
	    || { cat $$dir/run.log >&2; echo "test-readout-fifo: $$name gave no PASS line" >&2; \
	      exit 1; }; \
	done
