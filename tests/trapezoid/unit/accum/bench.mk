# Accumulator unit bench: opah_trapezoid_accum against exact sums reduced modulo 2^P_W and 2^S_W,
# at the default and the reduced parameter sets, at an instance narrower than the derivation allows
# for random words (largest rise 1, no flat top: P_W 9, S_W 22, both wrap at once), and with no
# fraction bits (DECAY_FRAC 0), each on a fixed seed.
TRAPEZOID_ACCUM_BUILD := $(BUILD)/trapezoid-accum
TRAPEZOID_ACCUM_RTL = $(addprefix $(RTL_DIR)/,opah_trapezoid_pkg.sv opah_csa_3to2.sv \
  opah_trapezoid_accum.sv)
TRAPEZOID_ACCUM_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv \
  tests/trapezoid/unit/accum/tb_opah_trapezoid_accum.sv
TRAPEZOID_ACCUM_CONFIGS := \
  default:DATA_W=16,RISE_MAX=256,FLAT_MAX=256,DECAY_W=24,DECAY_FRAC=8,SEED=221 \
  reduced:DATA_W=8,RISE_MAX=8,FLAT_MAX=8,DECAY_W=12,DECAY_FRAC=4,SEED=222 \
  narrow:DATA_W=8,RISE_MAX=1,FLAT_MAX=0,DECAY_W=12,DECAY_FRAC=4,SEED=223 \
  no_fraction:DATA_W=8,RISE_MAX=8,FLAT_MAX=8,DECAY_W=4,DECAY_FRAC=0,SEED=224

.PHONY: test-trapezoid-accum
test-trapezoid-accum:
	@$(call require,$(VERILATOR))
	@for config in $(TRAPEZOID_ACCUM_CONFIGS); do \
	  name=$${config%%:*}; generics=$${config#*:}; dir=$(TRAPEZOID_ACCUM_BUILD)/$$name; \
	  seed=$${generics##*SEED=}; mkdir -p $$dir; \
	  $(VERILATOR) $(BENCH_VFLAGS) $(call block_vlt,trapezoid) $(TRAPEZOID_ACCUM_RTL) \
	    $(TRAPEZOID_ACCUM_TB) --top-module tb_opah_trapezoid_accum \
	    $$(echo "$$generics" | tr ',' '\n' | sed 's/^/-G/') -Mdir $$dir/obj -o ../tb \
	    >$$dir/build.log 2>&1 \
	    || { cat $$dir/build.log >&2; echo "test-trapezoid-accum: $$name build failed" >&2; \
	      exit 1; }; \
	  $$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$$seed \
	    $(call bench_cov_file,trapezoid_accum_$$name) >$$dir/run.log 2>&1 \
	    || { cat $$dir/run.log >&2; echo "test-trapezoid-accum: $$name failed" >&2; exit 1; }; \
	  grep '^PASS tb_opah_trapezoid_accum' $$dir/run.log \
	    || { cat $$dir/run.log >&2; echo "test-trapezoid-accum: $$name gave no PASS line" >&2; \
	      exit 1; }; \
	done
