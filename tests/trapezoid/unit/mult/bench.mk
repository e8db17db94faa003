# Pole-zero multiply unit bench: opah_trapezoid_pz_mult against the bench's plain product, at the
# default widths (d 18 bits x Mi 24 bits: directed extremes and random products) and exhaustively
# at the reduced widths (10 x 12), each on a fixed seed.
TRAPEZOID_MULT_BUILD := $(BUILD)/trapezoid-mult
TRAPEZOID_MULT_RTL = $(addprefix $(RTL_DIR)/,opah_pkg.sv opah_trapezoid_pkg.sv opah_booth_pp.sv \
  opah_csa_3to2.sv opah_csa_tree.sv opah_trapezoid_pz_mult.sv)
TRAPEZOID_MULT_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv \
  tests/trapezoid/unit/mult/tb_opah_trapezoid_pz_mult.sv
TRAPEZOID_MULT_CONFIGS := default:DATA_W=16,DECAY_W=24,EXHAUSTIVE=0,SEED=211 \
  reduced:DATA_W=8,DECAY_W=12,EXHAUSTIVE=1,SEED=212

.PHONY: test-trapezoid-mult
test-trapezoid-mult:
	@$(call require,$(VERILATOR))
	@for config in $(TRAPEZOID_MULT_CONFIGS); do \
	  name=$${config%%:*}; generics=$${config#*:}; dir=$(TRAPEZOID_MULT_BUILD)/$$name; \
	  seed=$${generics##*SEED=}; mkdir -p $$dir; \
	  $(VERILATOR) $(BENCH_VFLAGS) $(call block_vlt,trapezoid) $(TRAPEZOID_MULT_RTL) \
	    $(TRAPEZOID_MULT_TB) --top-module tb_opah_trapezoid_pz_mult \
	    $$(echo "$$generics" | tr ',' '\n' | sed 's/^/-G/') -Mdir $$dir/obj -o ../tb \
	    >$$dir/build.log 2>&1 \
	    || { cat $$dir/build.log >&2; echo "test-trapezoid-mult: $$name build failed" >&2; \
	      exit 1; }; \
	  $$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$$seed \
	    $(call bench_cov_file,trapezoid_mult_$$name) >$$dir/run.log 2>&1 \
	    || { cat $$dir/run.log >&2; echo "test-trapezoid-mult: $$name failed" >&2; exit 1; }; \
	  grep '^PASS tb_opah_trapezoid_pz_mult' $$dir/run.log \
	    || { cat $$dir/run.log >&2; echo "test-trapezoid-mult: $$name gave no PASS line" >&2; \
	      exit 1; }; \
	done
