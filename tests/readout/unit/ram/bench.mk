# RAM unit bench: opah_ram_flop_array, opah_ram_sky130_tiles and opah_ram_1r1w on one fixed-seed
# sequence at 1024 x 32 (four macro tiles), 32 x 16 (the reduced ring, flops in the wrapper) and
# 16 x 80 (three macro columns, flops in the wrapper), with the RAM checker bound to all three;
# then a run that plants one same-address read and write, which the checker must stop.
READOUT_RAM_BUILD := $(BUILD)/readout-ram
READOUT_RAM_RTL = $(addprefix $(RTL_DIR)/,opah_ram_flop_array.sv opah_ram_sky130_tiles.sv \
  opah_ram_1r1w.sv) $(readout_MODELS)
READOUT_RAM_TB := tests/common/tb_xorshift_pkg.sv tests/common/tb_verdict_pkg.sv \
  tests/readout/checkers/opah_ram_1r1w_checker.sv tests/readout/checkers/opah_ram_1r1w_bind.sv \
  tests/readout/unit/ram/tb_opah_ram.sv
READOUT_RAM_CONFIGS := tiles4:DEPTH=1024,WIDTH=32,SEED=41 ring_reduced:DEPTH=32,WIDTH=16,SEED=42 \
  wide:DEPTH=16,WIDTH=80,SEED=43
READOUT_RAM_CHECKER_MESSAGE := RAM checker: read of the address written in the same clock

.PHONY: test-readout-ram
test-readout-ram:
	@$(call require,$(VERILATOR))
	@for config in $(READOUT_RAM_CONFIGS); do \
	  name=$${config%%:*}; generics=$${config#*:}; dir=$(READOUT_RAM_BUILD)/$$name; \
	  seed=$${generics##*SEED=}; mkdir -p $$dir; \
	  $(VERILATOR) $(BENCH_VFLAGS) $(READOUT_RAM_RTL) $(READOUT_RAM_TB) --top-module tb_opah_ram \
	    $$(echo "$$generics" | tr ',' '\n' | sed 's/^/-G/') -Mdir $$dir/obj -o ../tb \
	    >$$dir/build.log 2>&1 \
	    || { cat $$dir/build.log >&2; echo "test-readout-ram: $$name build failed" >&2; exit 1; }; \
	  $$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+$$seed \
	    $(call bench_cov_file,readout_ram_$$name) >$$dir/run.log 2>&1 \
	    || { cat $$dir/run.log >&2; echo "test-readout-ram: $$name failed" >&2; exit 1; }; \
	  grep '^PASS tb_opah_ram' $$dir/run.log \
	    || { cat $$dir/run.log >&2; echo "test-readout-ram: $$name gave no PASS line" >&2; exit 1; }; \
	done
	@dir=$(READOUT_RAM_BUILD)/tiles4; \
	if $$dir/tb $(BENCH_RUNFLAGS) +verilator+seed+41 +inject_conflict >$$dir/conflict.log 2>&1; then \
	  cat $$dir/conflict.log >&2; \
	  echo "test-readout-ram: a planted same-address read was not stopped" >&2; exit 1; \
	fi; \
	grep -q '$(READOUT_RAM_CHECKER_MESSAGE)' $$dir/conflict.log \
	  || { cat $$dir/conflict.log >&2; \
	    echo "test-readout-ram: the planted same-address read failed, but not in the checker" >&2; \
	    exit 1; }; \
	echo "test-readout-ram: planted same-address read stopped by the RAM checker"
