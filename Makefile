# opah-shaper project build: every block in BLOCKS gets lint, test, elab, formal, coverage and
# mutants; synth and pnr run per block outside CI. Every target fails when a tool it needs is missing.
SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
export TMPDIR ?= /tmp

# The blocks. Block <b> has its top opah_<b> in rtl/, its file list rtl/opah_<b>.f (package
# first), its Verilator waiver file rtl/opah_<b>.vlt, its specification doc/<b>.rst, its tests in
# tests/<b>/ (block.mk), its proofs in formal/<b>/ (proofs.mk) and its flow settings in flow/<b>/.
BLOCKS := shaper readout trapezoid cfd pileup baseline

# A reduced parameter set per block, run by lint, elab and the benches, so the parameters are real.
shaper_REDUCED := DATA_W=8 COEF_W=12 COEF_FRAC=10 GUARD_W=4 SECTIONS=2
readout_REDUCED := DATA_W=8 BUF_SAMPLES=64 PRE_MAX=7 POST_MAX=15 MAX_EVENT=32 DESC_DEPTH=4 COUNT_W=4
trapezoid_REDUCED := DATA_W=8 RISE_MAX=8 FLAT_MAX=8 DECAY_W=12 DECAY_FRAC=4 ENERGY_W=12 PEAK_MAX=31
cfd_REDUCED := DATA_W=8 DELAY_MAX=4 FRACTION_W=4 FINE_W=4 WINDOW_MAX=15 MISSED_W=4 TIME_W=48
pileup_REDUCED := WINDOW_MAX=15 HOLDOFF_MAX=15 COUNT_W=6 TIME_W=48
baseline_REDUCED := DATA_W=8 AVG_LOG2_MAX=3 PRE_GUARD_MAX=3 HOLD_MAX=15 SHUT_LIMIT=32

# Simulation models of hard macros a block instantiates, read by lint and elab after its sources
# (the layout flow takes the kit's views instead).
shaper_MODELS :=
readout_MODELS := tests/common/sram_1rw1r_32_256_8_sky130.sv
trapezoid_MODELS := tests/common/sram_1rw1r_32_256_8_sky130.sv
cfd_MODELS :=
pileup_MODELS :=
baseline_MODELS := tests/common/sram_1rw1r_32_256_8_sky130.sv

# The RTL folder compiled; a copy of rtl/ with a planted fault can be put in its place.
RTL_DIR ?= rtl
block_top = opah_$(1)
block_f = rtl/opah_$(1).f
block_vlt = rtl/opah_$(1).vlt
block_src = $(addprefix $(RTL_DIR)/,$(shell cat rtl/opah_$(1).f))

# The shaper's names, used by its bench makefiles.
RTL_F := $(call block_f,shaper)
RTL_SRC = $(call block_src,shaper)
RTL_VLT := $(call block_vlt,shaper)
REDUCED_GENERICS := $(shaper_REDUCED)

SV_FILES = $(shell find rtl tests formal -name '*.sv' -o -name '*.svh' | sort)

# Verilator's C++ builds go through ccache where it is installed: every bench compiles the same
# Verilator runtime, which is then compiled once. One cache for the whole run, under BUILD.
export OBJCACHE ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

# Bench build and run flags shared by every Verilator bench: assertions on, random initial state.
# Warnings do not stop a bench build (lint is where they count), but an elaboration-time $error
# of an illegal parameter set does.
BENCH_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
                -Wno-fatal -Werror-USERERROR -j $(JOBS) --build-jobs $(JOBS) -CFLAGS -O1 \
                $(BENCH_EXTRA_VFLAGS)
BENCH_RUNFLAGS := +verilator+rand+reset+2 $(BENCH_EXTRA_RUNFLAGS)

require = command -v $(1) >/dev/null || { echo "error: $(1) not found on PATH" >&2; exit 1; }

# Each block's tests/<b>/block.mk sets <b>_TESTS (bench names; `test-<name>` runs one) and
# includes the benches' makefiles.
include $(foreach block,$(BLOCKS),tests/$(block)/block.mk)
TESTS := $(foreach block,$(BLOCKS),$($(block)_TESTS))

.PHONY: all lint lint-verilator lint-slang lint-format format test elab clean \
  $(addprefix test-,$(TESTS)) $(addprefix test-block-,$(BLOCKS)) \
  $(addprefix lint-block-,$(BLOCKS)) $(addprefix elab-block-,$(BLOCKS))

all: lint test elab

lint: lint-verilator lint-slang lint-format

# Verilator and slang on one block at its default and its reduced parameters.
$(addprefix lint-block-,$(BLOCKS)): lint-block-%:
	@$(call require,$(VERILATOR))
	@$(call require,$(SLANG))
	$(VERILATOR) --lint-only -Wall $(call block_vlt,$*) $(call block_src,$*) $($*_MODELS) \
	  --top-module $(call block_top,$*)
	$(VERILATOR) --lint-only -Wall $(call block_vlt,$*) $(call block_src,$*) $($*_MODELS) \
	  --top-module $(call block_top,$*) $(addprefix -G,$($*_REDUCED))
	$(SLANG) --top $(call block_top,$*) -Wextra -Werror $(call block_src,$*) $($*_MODELS)
	$(SLANG) --top $(call block_top,$*) -Wextra -Werror $(addprefix -G,$($*_REDUCED)) \
	  $(call block_src,$*) $($*_MODELS)

lint-verilator lint-slang: $(addprefix lint-block-,$(BLOCKS))

lint-format:
	@$(call require,$(VERIBLE_FORMAT))
	@fail=0; for file in $(SV_FILES); do \
	  $(VERIBLE_FORMAT) --flagfile=.verible-format.flags --verify $$file >/dev/null 2>&1 \
	    || { echo "format: $$file differs from verible-verilog-format"; fail=1; }; \
	done; [ $$fail -eq 0 ] && echo "format: $(words $(SV_FILES)) files clean"

format:
	$(VERIBLE_FORMAT) --flagfile=.verible-format.flags --inplace $(SV_FILES)

# Runs the benches named in $(1) one after another, counts them and fails if any failed.
define run_benches
pass=0; fail=0; failed=""; \
for name in $(1); do \
  if $(MAKE) --no-print-directory test-$$name; then pass=$$((pass + 1)); \
  else fail=$$((fail + 1)); failed="$$failed test-$$name"; fi; \
done; \
[ -z "$$failed" ] || echo "failed:$$failed"; \
echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]
endef

# The blocks' bench lists run side by side, each block's benches one after another (a block's
# benches share its vector files); each block's output is kept in a log and printed whole, in
# block order, then the count over all benches.
TEST_LOGS := $(BUILD)/test-logs
test:
	@rm -rf $(TEST_LOGS) && mkdir -p $(TEST_LOGS)
	@for block in $(BLOCKS); do \
	  { $(MAKE) --no-print-directory test-block-$$block > $(TEST_LOGS)/$$block.log 2>&1; \
	    echo $$? > $(TEST_LOGS)/$$block.rc; } & \
	done; wait
	@pass=0; fail=0; for block in $(BLOCKS); do \
	  echo "== $$block"; cat $(TEST_LOGS)/$$block.log; \
	  [ -f $(TEST_LOGS)/$$block.rc ] || { echo "test: $$block left no exit status"; exit 1; }; \
	  counts=$$(tail -1 $(TEST_LOGS)/$$block.log | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\1 \2/p'); \
	  [ -n "$$counts" ] || { echo "test: no count line from $$block"; counts="0 1"; }; \
	  set -- $$counts; pass=$$((pass + $$1)); fail=$$((fail + $$2)); \
	  [ "$$(cat $(TEST_LOGS)/$$block.rc)" -eq 0 ] || [ $$2 -gt 0 ] || fail=$$((fail + 1)); \
	done; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# A block without benches fails: an empty list is never a pass.
$(addprefix test-block-,$(BLOCKS)): test-block-%:
	@[ -n "$(strip $($*_TESTS))" ] || { echo "test-block-$*: no benches listed"; echo "0 passed, 1 failed"; exit 1; }
	@$(call run_benches,$($*_TESTS))

# Yosys reads a whole block at its default and reduced parameters and fails on any latch,
# combinational loop, undriven or multiply driven net, or register initial value.
elab_checks = hierarchy -check -top $(1); proc; flatten; opt_clean; check -assert; \
  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
  select -assert-none a:init

$(addprefix elab-block-,$(BLOCKS)): elab-block-%:
	@$(call require,$(YOSYS))
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/$*_default.log \
	  -p "read_slang --top $(call block_top,$*) $(call block_src,$*) $($*_MODELS); $(call elab_checks,$(call block_top,$*))"
	$(YOSYS) -q -l $(BUILD)/elab/$*_reduced.log \
	  -p "read_slang --top $(call block_top,$*) $(addprefix -G ,$($*_REDUCED)) $(call block_src,$*) $($*_MODELS); $(call elab_checks,$(call block_top,$*))"
	@echo "elab $*: default and reduced parameter sets clean"

elab: $(addprefix elab-block-,$(BLOCKS))

clean:
	rm -rf $(BUILD)

include tests/coverage.mk

# Proofs and mutants; and, outside the per-landing CI, synthesis, layout and gate-level runs.
.PHONY: formal mutants synth pnr gatelevel
include formal/formal.mk
include tests/mutants/mutants.mk
include flow/flow.mk
include flow/gatelevel.mk
