# Pile-up rejector reference model: its own checks (test-pileup-model) and the top-level vectors
# with a trigger list and a summary per case (pileup-vectors), at the default and reduced sets.
PILEUP_MODEL_DIR := tests/pileup/model
PILEUP_MODEL_SRC := $(wildcard $(PILEUP_MODEL_DIR)/*.py) $(wildcard tests/pileup/cases/*.py)
PILEUP_MODEL_PYTHON := PYTHONDONTWRITEBYTECODE=1 $(PYTHON)

# Every case is written at both parameter sets; the top bench plays both builds.
PILEUP_VECTOR_CASES := isolated pairs_pre pairs_post trains every_clock windows_zero windows_max \
  veto_short veto_long saturation clear_race flush_mid reset_mid reset_pulse time_clear \
  settings_range poisson_low poisson_mid poisson_high random dense_random
PILEUP_POISSON_CASES := poisson_low poisson_mid poisson_high
PILEUP_VECTORS_DIR := $(BUILD)/pileup/vectors
PILEUP_VECTORS_REDUCED_DIR := $(BUILD)/pileup/vectors_reduced

.PHONY: test-pileup-model pileup-vectors

pileup-vectors: $(PILEUP_VECTORS_DIR)/stamp $(PILEUP_VECTORS_REDUCED_DIR)/stamp

# Each case is checked against the trigger-list reading of the specification while it is
# written; summary.txt collects the SUMMARY lines and the cover points the vectors reach. The
# reduced vectors are written only when the model's reduced set is the Makefile's pileup_REDUCED.
$(PILEUP_VECTORS_DIR)/stamp: $(PILEUP_MODEL_SRC)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(PILEUP_MODEL_PYTHON) $(PILEUP_MODEL_DIR)/gen_vectors.py $(@D) --cases $(PILEUP_VECTOR_CASES) \
	  > $(@D)/summary.txt || { cat $(@D)/summary.txt; exit 1; }
	@touch $@

$(PILEUP_VECTORS_REDUCED_DIR)/stamp: $(PILEUP_MODEL_SRC) Makefile
	@rm -rf $(@D) && mkdir -p $(@D)
	@[ -n "$(pileup_REDUCED)" ] || { echo "error: pileup_REDUCED is not set" >&2; exit 1; }
	$(PILEUP_MODEL_PYTHON) $(PILEUP_MODEL_DIR)/gen_vectors.py $(@D) --reduced \
	  --generics "$(pileup_REDUCED)" --cases $(PILEUP_VECTOR_CASES) \
	  > $(@D)/summary.txt || { cat $(@D)/summary.txt; exit 1; }
	@touch $@

# Field $(2) of the SUMMARY lines in folder $(1); with $(3), of that case only (a shell word).
pileup_summary_field = sed -n 's/^SUMMARY '"$(or $(3),[^ ]*)"' \(.* \)*$(2)=\([^ ]*\).*/\2/p' \
  $(1)/summary.txt

# The model's figures, per folder: one summary per case; every decision exactly POST + 4 after
# its trigger; exactly one decision per decided trigger (decision_valid pulses = decided) and
# every registered trigger decided or dropped (triggers = decided + dropped_flush +
# dropped_reset); the Poisson cases' accepted fractions printed beside (1 - p)^(PRE + POST).
# Across both folders, every cover point of the test plan reached by the vectors.
test-pileup-model: $(PILEUP_VECTORS_DIR)/stamp $(PILEUP_VECTORS_REDUCED_DIR)/stamp
	@mkdir -p $(BUILD)/pileup/model
	$(PILEUP_MODEL_PYTHON) $(PILEUP_MODEL_DIR)/check_model.py \
	  | tee $(BUILD)/pileup/model/check_model.log
	@check_set() { \
	  dir=$$1; \
	  cases=$$(grep -c '^SUMMARY ' $$dir/summary.txt); \
	  [ "$$cases" -eq $(words $(PILEUP_VECTOR_CASES)) ] \
	    || { echo "FAIL pileup-model: $$cases summaries in $$dir"; exit 1; }; \
	  for case in $(PILEUP_VECTOR_CASES); do \
	    [ -s $$dir/$$case.vec ] && [ -s $$dir/$$case.sum ] && [ -s $$dir/$$case.trig ] \
	      || { echo "FAIL pileup-model: $$case files missing in $$dir"; exit 1; }; \
	  done; \
	  latency=$$($(call pileup_summary_field,$$dir,latency) | grep -v '^none$$' | sort -u \
	    | tr '\n' ' '); \
	  [ "$$latency" = "4..4 " ] \
	    || { echo "FAIL pileup-model: decision latency POST + $$latency in $$dir"; exit 1; }; \
	  bad=$$(awk '/^SUMMARY / { delete v; for (i = 3; i <= NF; i++) { split($$i, kv, "="); \
	      v[kv[1]] = kv[2] }; if (!("decisions" in v) || v["decisions"] != v["decided"] \
	      || v["triggers"] != v["decided"] + v["dropped_flush"] + v["dropped_reset"]) \
	      print $$2 }' $$dir/summary.txt); \
	  [ -z "$$bad" ] \
	    || { echo "FAIL pileup-model: decisions and triggers do not match in $$dir:" \
	      "$$bad"; exit 1; }; \
	  cycles=$$($(call pileup_summary_field,$$dir,cycles) | awk '{ s += $$1 } END { print s }'); \
	  decided=$$($(call pileup_summary_field,$$dir,decided) | awk '{ s += $$1 } END { print s }'); \
	  fractions=""; \
	  for case in $(PILEUP_POISSON_CASES); do \
	    rate=$$($(call pileup_summary_field,$$dir,p,$$case)); \
	    model=$$($(call pileup_summary_field,$$dir,accepted_fraction,$$case)); \
	    live=$$($(call pileup_summary_field,$$dir,accepted_fraction_live,$$case)); \
	    theory=$$($(call pileup_summary_field,$$dir,accepted_fraction_theory,$$case)); \
	    [ -n "$$rate" ] && [ -n "$$model" ] && [ -n "$$theory" ] \
	      || { echo "FAIL pileup-model: no accepted fraction in $$case in $$dir"; exit 1; }; \
	    fractions="$$fractions; $$case p $$rate: $$model of decided, $$live of live,"; \
	    fractions="$$fractions (1 - p)^(PRE + POST) $$theory"; \
	  done; \
	  echo "pileup-model $$dir: $$cases cases, $$cycles cycles, $$decided decisions, each POST + 4" \
	    "after its trigger, one per decided trigger$$fractions"; \
	}; \
	check_set $(PILEUP_VECTORS_DIR); check_set $(PILEUP_VECTORS_REDUCED_DIR); \
	missing=$$(for dir in $(PILEUP_VECTORS_DIR) $(PILEUP_VECTORS_REDUCED_DIR); do \
	    sed -n 's/^COVER hit=[^ ]* missing=\(.*\)$$/\1/p' $$dir/summary.txt | tr ',' '\n'; \
	  done | sort | uniq -c | awk '$$2 != "none" && $$1 == 2 { print $$2 }' | tr '\n' ' '); \
	covers=$$(cat $(PILEUP_VECTORS_DIR)/summary.txt $(PILEUP_VECTORS_REDUCED_DIR)/summary.txt \
	  | grep -c '^COVER '); \
	[ "$$covers" -eq 2 ] || { echo "FAIL pileup-model: no cover line in a summary"; exit 1; }; \
	[ -z "$$missing" ] \
	  || { echo "FAIL pileup-model: cover points no vector reaches: $$missing"; exit 1; }; \
	echo "PASS pileup-model: $(words $(PILEUP_VECTOR_CASES)) cases at both parameter sets;" \
	  "every decision POST + 4 after its trigger, one per decided trigger; every cover point of" \
	  "the test plan reached by the vectors"
