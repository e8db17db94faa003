# Delay line unit bench: opah_trapezoid_delay_line against a reference queue, with the RAM checker
# and the bench's RAM port probe bound, at the default lines (line 1, 256 x 16 in flops; line 2,
# 512 x 17 in macro tiles, a spread of delays), at the reduced lines (8 x 8 and 16 x 9, every
# delay), at a largest delay that is not a power of two (12, 16 words) and at the smallest line
# (largest delay 1), each on a fixed seed.
TRAPEZOID_DELAY_BUILD := $(BUILD)/trapezoid-delay
TRAPEZOID_DELAY_RTL = $(addprefix $(RTL_DIR)/,opah_trapezoid_pkg.sv opah_ram_flop_array.sv \
  opah_ram_sky130_tiles.sv opah_ram_1r1w.sv opah_trapezoid_delay_line.sv) $(trapezoid_MODELS)
TRAPEZOID_DELAY_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv \
  tests/readout/checkers/opah_ram_1r1w_checker.sv \
  $(addprefix tests/trapezoid/unit/delay/,tb_delay_ram_probe_pkg.sv tb_delay_ram_probe.sv \
  tb_delay_ram_bind.sv tb_opah_trapezoid_delay_line.sv)
TRAPEZOID_DELAY_CONFIGS := \
  line1_default:DELAY_MAX=256,WIDTH=16,EVERY_DELAY=0,SEED=201 \
  line2_default:DELAY_MAX=512,WIDTH=17,EVERY_DELAY=0,SEED=202 \
  line1_reduced:DELAY_MAX=8,WIDTH=8,EVERY_DELAY=1,SEED=203 \
  line2_reduced:DELAY_MAX=16,WIDTH=9,EVERY_DELAY=1,SEED=204 \
  odd:DELAY_MAX=12,WIDTH=5,EVERY_DELAY=1,SEED=205 \
  smallest:DELAY_MAX=1,WIDTH=4,EVERY_DELAY=1,SEED=206

.PHONY: test-trapezoid-delay
test-trapezoid-delay:
	@$(call require,$(VERILATOR))
	@for config in $(TRAPEZOID_DELAY_CONFIGS); do \
	  name=$${config%%:*}; generics=$${config#*:}; dir=$(TRAPEZOID_DELAY_BUILD)/$$name; \
	  seed=$${generics##*SEED=}; mkdir -p $$dir; \
	  $(VERILATOR) $(BENCH_VFLAGS) $(call block_vlt,trapezoid) $(TRAPEZOID_DELAY_RTL) \
	    $(TRAPEZOID_DELAY_TB) --top-module tb_opah_trapezoid_delay_line \
	    $$(echo "$$generics" | tr ',' '\n' | sed 's/^/-G/') -Mdir $$dir/obj -o ../tb \
	    >$$dir/build.log 2>&1 \
	    || { cat $$dir/build.log >&2; echo "test-trapezoid-delay: $$name build failed" >&2; \
	      exit 1; }; \
	  $$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$$seed \
	    $(call bench_cov_file,trapezoid_delay_$$name) >$$dir/run.log 2>&1 \
	    || { cat $$dir/run.log >&2; echo "test-trapezoid-delay: $$name failed" >&2; exit 1; }; \
	  grep '^PASS tb_opah_trapezoid_delay_line' $$dir/run.log \
	    || { cat $$dir/run.log >&2; echo "test-trapezoid-delay: $$name gave no PASS line" >&2; \
	      exit 1; }; \
	done
