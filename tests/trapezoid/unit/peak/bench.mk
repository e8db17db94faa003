# Peak capture unit bench: opah_trapezoid_peak against a reference of the specification's capture
# table, at PEAK_MAX 1023 (default), 31 (reduced), 1 and 0, each on a fixed seed.
TRAPEZOID_PEAK_BUILD := $(BUILD)/trapezoid-peak
TRAPEZOID_PEAK_RTL = $(addprefix $(RTL_DIR)/,opah_trapezoid_pkg.sv opah_trapezoid_peak.sv)
TRAPEZOID_PEAK_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv \
  tests/trapezoid/unit/peak/tb_opah_trapezoid_peak.sv
TRAPEZOID_PEAK_CONFIGS := default:PEAK_MAX=1023,SEED=241 reduced:PEAK_MAX=31,SEED=242 \
  one:PEAK_MAX=1,SEED=243 zero:PEAK_MAX=0,SEED=244

.PHONY: test-trapezoid-peak
test-trapezoid-peak:
	@$(call require,$(VERILATOR))
	@for config in $(TRAPEZOID_PEAK_CONFIGS); do \
	  name=$${config%%:*}; generics=$${config#*:}; dir=$(TRAPEZOID_PEAK_BUILD)/$$name; \
	  seed=$${generics##*SEED=}; mkdir -p $$dir; \
	  $(VERILATOR) $(BENCH_VFLAGS) $(call block_vlt,trapezoid) $(TRAPEZOID_PEAK_RTL) \
	    $(TRAPEZOID_PEAK_TB) --top-module tb_opah_trapezoid_peak \
	    $$(echo "$$generics" | tr ',' '\n' | sed 's/^/-G/') -Mdir $$dir/obj -o ../tb \
	    >$$dir/build.log 2>&1 \
	    || { cat $$dir/build.log >&2; echo "test-trapezoid-peak: $$name build failed" >&2; \
	      exit 1; }; \
	  $$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$$seed \
	    $(call bench_cov_file,trapezoid_peak_$$name) >$$dir/run.log 2>&1 \
	    || { cat $$dir/run.log >&2; echo "test-trapezoid-peak: $$name failed" >&2; exit 1; }; \
	  grep '^PASS tb_opah_trapezoid_peak' $$dir/run.log \
	    || { cat $$dir/run.log >&2; echo "test-trapezoid-peak: $$name gave no PASS line" >&2; \
	      exit 1; }; \
	done
