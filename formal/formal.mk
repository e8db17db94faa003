# SymbiYosys proofs. Each proof is <sby file>.<task> (or the sby file alone when it has no tasks); every
# one must end PASS: a failed, undecided (UNKNOWN), timed-out or errored proof fails `make formal`.
# The proofs run in parallel, FORMAL_JOBS at a time, each into $(BUILD)/formal/<proof>/.
SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_JOBS ?= $(JOBS)
# a hard stop beyond the sby timeout of each proof, so a hung tool still ends as a failure
FORMAL_KILL_AFTER ?= 1200

# Each block's formal/<b>/proofs.mk lists its proofs as <sby file>.<task>; here they are named
# <b>/<sby file>.<task>, and the sby file is formal/<b>/<sby file>.sby.
include $(foreach block,$(BLOCKS),formal/$(block)/proofs.mk)
FORMAL_PROOFS := $(foreach block,$(BLOCKS),$(addprefix $(block)/,$($(block)_FORMAL_PROOFS)))
FORMAL_SLOW_PROOFS := $(foreach block,$(BLOCKS),$(addprefix $(block)/,$($(block)_FORMAL_SLOW_PROOFS)))

FORMAL_TOOLS := $(SBY) $(YOSYS) yosys-smtbmc yices-smt2 bitwuzla

.PHONY: formal formal-slow formal-check-tools \
  $(addprefix formal-run-,$(FORMAL_PROOFS) $(FORMAL_SLOW_PROOFS))

formal-check-tools:
	@for tool in $(FORMAL_TOOLS); do $(call require,$$tool); done

# Each run target records one line, "<status> <seconds>", and never fails itself; the summary decides.
$(addprefix formal-run-,$(FORMAL_PROOFS) $(FORMAL_SLOW_PROOFS)): formal-run-%:
	@mkdir -p $(FORMAL_DIR)/$(dir $*)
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
