# mutants: every block's table tests/<b>/mutants/mutants.tsv, 30 planted one-line faults each run
# on its own copy of rtl/ under $(BUILD)/mutants/<b>/ against the bench named in its row; fails on
# a survivor or a bad row. mutants-top, outside CI: every row against the block's top-level bench.
# A block of BLOCKS with no table yet fails both unless it is listed here; a listed block is
# reported as not run. The companion blocks have no table yet.
MUTANTS_PENDING := readout trapezoid cfd pileup baseline
MUTANT_RUNNER := tests/mutants/run_mutants.sh
# mutants-top builds the top bench twice per mutant: two mutants at once, three Verilator jobs each.
MUTANT_TOP_PARALLEL := 2
MUTANT_TOP_MAKE_JOBS := 3

# The block's top-level bench: the one of its benches named top (or <b>-top).
mutant_top_test = $(filter top $(1)-top,$($(1)_TESTS))
# Every variable naming the RTL folder a bench compiles ends in RTL_DIR; a run overrides them all.
mutant_env = BUILD=$(BUILD) MUTANT_TESTS="$(addprefix test-,$($(1)_TESTS))" \
  MUTANT_RTL_VARS="$(sort $(filter %RTL_DIR,$(.VARIABLES)))"

# $(1): block, $(2): runner settings, $(3): runner arguments. A pending block with a table fails.
define mutant_block_run
if [ -n "$(filter $(1),$(MUTANTS_PENDING))" ]; then \
  if [ -f tests/$(1)/mutants/mutants.tsv ]; then \
    echo "mutants $(1): has a table but is listed in MUTANTS_PENDING" >&2; exit 1; fi; \
  echo "mutants $(1): NOT RUN, no mutant table yet (listed in MUTANTS_PENDING)"; \
else $(call mutant_env,$(1)) $(2) $(MUTANT_RUNNER) $(3) $(1); fi
endef

.PHONY: mutants-top $(addprefix mutants-block-,$(BLOCKS)) $(addprefix mutants-top-block-,$(BLOCKS))

$(addprefix mutants-block-,$(BLOCKS)): mutants-block-%:
	@$(call mutant_block_run,$*,,)

$(addprefix mutants-top-block-,$(BLOCKS)): mutants-top-block-%:
	@[ "$(words $(call mutant_top_test,$*))" -eq 1 ] || [ -n "$(filter $*,$(MUTANTS_PENDING))" ] \
	  || { echo "mutants-top $*: no single top bench among $($*_TESTS)" >&2; exit 1; }
	@$(call mutant_block_run,$*,MUTANT_PARALLEL=$(MUTANT_TOP_PARALLEL) \
	  MUTANT_MAKE_JOBS=$(MUTANT_TOP_MAKE_JOBS),--top test-$(call mutant_top_test,$*))

# Every block is run even when one fails; the run fails if any did.
define mutant_blocks_run
failed=""; for block in $(BLOCKS); do \
  $(MAKE) --no-print-directory $(1)-block-$$block || failed="$$failed $$block"; done; \
[ -z "$$failed" ] || { echo "$(1): failed for$$failed" >&2; exit 1; }
endef

mutants:
	@$(call mutant_blocks_run,mutants)

mutants-top:
	@$(call mutant_blocks_run,mutants-top)
