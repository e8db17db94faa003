# opah-shaper build: lint, test and elab run in CI; formal runs beside them once its harnesses land.
# Every target fails when a tool it needs is missing. Benches live in tests/*/bench.mk.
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

RTL_F := rtl/opah_shaper.f
# The RTL folder compiled; a copy of rtl/ with a planted fault can be put in its place.
RTL_DIR ?= rtl
RTL_SRC = $(addprefix $(RTL_DIR)/,$(shell cat $(RTL_F)))
RTL_VLT := rtl/opah_shaper.vlt
SV_FILES = $(shell find rtl tests formal -name '*.sv' -o -name '*.svh' | sort)
# A reduced parameter set, run by lint, elab and the benches, so the parameters are shown to be real.
REDUCED_GENERICS := DATA_W=8 COEF_W=12 COEF_FRAC=10 GUARD_W=4 SECTIONS=2

# Bench build and run flags shared by every Verilator bench: assertions on, random initial state.
BENCH_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
                -Wno-fatal -j $(JOBS) --build-jobs $(JOBS) -CFLAGS -O1 $(BENCH_EXTRA_VFLAGS)
BENCH_RUNFLAGS := +verilator+rand+reset+2 $(BENCH_EXTRA_RUNFLAGS)

require = command -v $(1) >/dev/null || { echo "error: $(1) not found on PATH" >&2; exit 1; }

TESTS := model arith biquad loader disc stages top

.PHONY: all lint lint-verilator lint-slang lint-format format test elab clean $(addprefix test-,$(TESTS))

all: lint test elab

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@$(call require,$(VERILATOR))
	$(VERILATOR) --lint-only -Wall $(RTL_VLT) $(RTL_SRC) --top-module opah_shaper
	$(VERILATOR) --lint-only -Wall $(RTL_VLT) $(RTL_SRC) --top-module opah_shaper \
	  $(addprefix -G,$(REDUCED_GENERICS))

lint-slang:
	@$(call require,$(SLANG))
	$(SLANG) --top opah_shaper -Wextra -Werror $(RTL_SRC)
	$(SLANG) --top opah_shaper -Wextra -Werror $(addprefix -G,$(REDUCED_GENERICS)) $(RTL_SRC)

lint-format:
	@$(call require,$(VERIBLE_FORMAT))
	@fail=0; for file in $(SV_FILES); do \
	  $(VERIBLE_FORMAT) --flagfile=.verible-format.flags --verify $$file >/dev/null 2>&1 \
	    || { echo "format: $$file differs from verible-verilog-format"; fail=1; }; \
	done; [ $$fail -eq 0 ] && echo "format: $(words $(SV_FILES)) files clean"

format:
	$(VERIBLE_FORMAT) --flagfile=.verible-format.flags --inplace $(SV_FILES)

# Each bench target exits non-zero on any mismatch; this loop runs them all and counts.
test:
	@pass=0; fail=0; failed=""; \
	for name in $(TESTS); do \
	  if $(MAKE) --no-print-directory test-$$name; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); failed="$$failed test-$$name"; fi; \
	done; \
	[ -z "$$failed" ] || echo "failed:$$failed"; \
	echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

include tests/model/bench.mk
include tests/unit/arith/bench.mk
include tests/unit/biquad/bench.mk
include tests/unit/loader/bench.mk
include tests/unit/disc/bench.mk
include tests/unit/stages/bench.mk
include tests/top/bench.mk
include tests/coverage.mk

# Yosys reads the whole design at the default and the reduced parameters and fails on any latch,
# combinational loop, undriven or multiply driven net, or register initial value.
ELAB_CHECKS := hierarchy -check -top opah_shaper; proc; flatten; opt_clean; check -assert; \
  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
  select -assert-none a:init

elab:
	@$(call require,$(YOSYS))
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/default.log \
	  -p "read_slang --top opah_shaper $(RTL_SRC); $(ELAB_CHECKS)"
	$(YOSYS) -q -l $(BUILD)/elab/reduced.log \
	  -p "read_slang --top opah_shaper $(addprefix -G ,$(REDUCED_GENERICS)) $(RTL_SRC); $(ELAB_CHECKS)"
	@echo "elab: default and reduced parameter sets clean"

clean:
	rm -rf $(BUILD)

# Proofs and mutants; and, outside the per-landing CI, synthesis, layout and gate-level runs.
.PHONY: formal mutants synth pnr gatelevel
include formal/formal.mk
include tests/mutants/mutants.mk
include flow/flow.mk
include flow/gatelevel.mk
