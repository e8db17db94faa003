# SymbiYosys proofs. Each proof is <sby file>.<task> (or the sby file alone when it has no tasks); every
# one must end PASS: a failed, undecided (UNKNOWN), timed-out or errored proof fails `make formal`.
# The proofs run in parallel, FORMAL_JOBS at a time, each into $(BUILD)/formal/<proof>/.
SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_JOBS ?= $(JOBS)
# a hard stop beyond the sby timeout of each proof, so a hung tool still ends as a failure
FORMAL_KILL_AFTER ?= 1200

FORMAL_PROOFS := latency.sections3 latency.sections1 \
  swap_biquad.section0 swap_biquad.later swap_shaper.sections3 swap_shaper.sections1 \
  saturation.clamp_section0 saturation.clamp_later saturation.range_section0 saturation.range_later \
  trigger_disc trigger_shaper \
  arith.contract_4x4 arith.contract_4x6 arith.contract_5x6 arith.contract_6x6 arith.contract_7x7 \
  arith.mac_4x4
# Proofs that take several minutes each, outside `make formal`: run them with `make formal-slow`.
FORMAL_SLOW_PROOFS := saturation.range_default_section0 saturation.range_default_later \
  saturation.exact_section0 saturation.exact_later arith.contract_8x8

FORMAL_TOOLS := $(SBY) $(YOSYS) yosys-smtbmc yices-smt2 bitwuzla

.PHONY: formal formal-slow formal-check-tools \
  $(addprefix formal-run-,$(FORMAL_PROOFS) $(FORMAL_SLOW_PROOFS))

formal-check-tools:
	@for tool in $(FORMAL_TOOLS); do $(call require,$$tool); done

# Each run target records one line, "<status> <seconds>", and never fails itself; the summary decides.
$(addprefix formal-run-,$(FORMAL_PROOFS) $(FORMAL_SLOW_PROOFS)): formal-run-%:
	@mkdir -p $(FORMAL_DIR)
	@proof=$*; file=$${proof%%.*}; task=""; \
	if [ "$$file" != "$$proof" ]; then task=$${proof#*.}; fi; \
	rm -f $(FORMAL_DIR)/$$proof.result; start=$$(date +%s); \
	timeout $(FORMAL_KILL_AFTER) $(SBY) -f -d $(FORMAL_DIR)/$$proof formal/$$file.sby $$task \
	  >$(FORMAL_DIR)/$$proof.log 2>&1 || true; \
	status=$$(awk 'NR == 1 {print $$1}' $(FORMAL_DIR)/$$proof/status 2>/dev/null); \
	echo "$${status:-ERROR} $$(( $$(date +%s) - start ))" >$(FORMAL_DIR)/$$proof.result

# The summary: one line per proof, then the count; anything but PASS counts as failed.
formal_summary = pass=0; fail=0; \
  for proof in $(1); do \
    read -r status seconds <$(FORMAL_DIR)/$$proof.result 2>/dev/null || { status=ERROR; seconds=0; }; \
    if [ "$$status" = PASS ]; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
    printf 'formal %-28s %-8s %4s s   %s\n' "$$proof" "$$status" "$$seconds" \
      "$(FORMAL_DIR)/$$proof.log"; \
  done; \
  echo "$$pass passed, $$fail failed"; [ $$fail -eq 0 ]

formal: formal-check-tools
	@rm -f $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_PROOFS)))
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) $(addprefix formal-run-,$(FORMAL_PROOFS))
	@$(call formal_summary,$(FORMAL_PROOFS))

formal-slow: formal-check-tools
	@rm -f $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_SLOW_PROOFS)))
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) $(addprefix formal-run-,$(FORMAL_SLOW_PROOFS))
	@$(call formal_summary,$(FORMAL_SLOW_PROOFS))
