# Output scaling unit bench: opah_trapezoid_scale against the specification's formula, at the two
# instances of the default set (S 50 bits to the 16-bit trapezoid and to the 24-bit energy) and of
# the reduced set (25 bits to 8 and 12), and exhaustively (every S word at every shift word) at two
# small instances, one with no fraction bits, each on a fixed seed.
TRAPEZOID_SCALE_BUILD := $(BUILD)/trapezoid-scale
TRAPEZOID_SCALE_RTL = $(addprefix $(RTL_DIR)/,opah_trapezoid_pkg.sv opah_trapezoid_scale.sv)
TRAPEZOID_SCALE_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv \
  tests/trapezoid/unit/scale/tb_opah_trapezoid_scale.sv
TRAPEZOID_SCALE_CONFIGS := \
  default_trap:WORD_W=50,OUT_W=16,FRAC=8,SHIFT_W=6,EXHAUSTIVE=0,SEED=231 \
  default_energy:WORD_W=50,OUT_W=24,FRAC=8,SHIFT_W=6,EXHAUSTIVE=0,SEED=232 \
  reduced_trap:WORD_W=25,OUT_W=8,FRAC=4,SHIFT_W=5,EXHAUSTIVE=0,SEED=233 \
  reduced_energy:WORD_W=25,OUT_W=12,FRAC=4,SHIFT_W=5,EXHAUSTIVE=0,SEED=234 \
  small:WORD_W=10,OUT_W=4,FRAC=2,SHIFT_W=3,EXHAUSTIVE=1,SEED=235 \
  no_fraction:WORD_W=9,OUT_W=4,FRAC=0,SHIFT_W=4,EXHAUSTIVE=1,SEED=236

.PHONY: test-trapezoid-scale
test-trapezoid-scale:
	@$(call require,$(VERILATOR))
	@for config in $(TRAPEZOID_SCALE_CONFIGS); do \
	  name=$${config%%:*}; generics=$${config#*:}; dir=$(TRAPEZOID_SCALE_BUILD)/$$name; \
	  seed=$${generics##*SEED=}; mkdir -p $$dir; \
	  $(VERILATOR) $(BENCH_VFLAGS) $(call block_vlt,trapezoid) $(TRAPEZOID_SCALE_RTL) \
	    $(TRAPEZOID_SCALE_TB) --top-module tb_opah_trapezoid_scale \
	    $$(echo "$$generics" | tr ',' '\n' | sed 's/^/-G/') -Mdir $$dir/obj -o ../tb \
	    >$$dir/build.log 2>&1 \
	    || { cat $$dir/build.log >&2; echo "test-trapezoid-scale: $$name build failed" >&2; \
	      exit 1; }; \
	  $$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$$seed \
	    $(call bench_cov_file,trapezoid_scale_$$name) >$$dir/run.log 2>&1 \
	    || { cat $$dir/run.log >&2; echo "test-trapezoid-scale: $$name failed" >&2; exit 1; }; \
	  grep '^PASS tb_opah_trapezoid_scale' $$dir/run.log \
	    || { cat $$dir/run.log >&2; echo "test-trapezoid-scale: $$name gave no PASS line" >&2; \
	      exit 1; }; \
	done
