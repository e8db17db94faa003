# Baseline restorer reference model: its own checks (test-baseline-model) and the top-level
# vectors with a summary per case and the true baseline of the drift cases (baseline-vectors), at
# the default and the reduced parameter set.
BASELINE_MODEL_DIR := tests/baseline/model
BASELINE_MODEL_SRC := $(wildcard $(BASELINE_MODEL_DIR)/*.py) $(wildcard tests/baseline/cases/*.py)
BASELINE_MODEL_PYTHON := PYTHONDONTWRITEBYTECODE=1 $(PYTHON)

# Every case is written at both parameter sets; the top bench plays both builds.
BASELINE_VECTOR_CASES := const_noise drift_ramp drift_sine pulses_trig pulses_selfgate withdraw \
  n_zero n_max full_scale valid_gaps flush_mid reset_mid reset_pulse settings status_race random \
  shut_step shut_drift shut_triggers
# The drift cases, which write a .ref file and the largest deviation from the true baseline.
BASELINE_DRIFT_CASES := drift_ramp drift_sine
# The shut cases, whose summary gives the pins cycle of the Shut limit's bound (recover_from) and
# the band every sample from it on outside the trigger spans must be restored within; every other
# case gives none.
BASELINE_SHUT_CASES := shut_step shut_drift shut_triggers
BASELINE_VECTORS_DIR := $(BUILD)/baseline/vectors
BASELINE_VECTORS_REDUCED_DIR := $(BUILD)/baseline/vectors_reduced

.PHONY: test-baseline-model baseline-vectors

baseline-vectors: $(BASELINE_VECTORS_DIR)/stamp $(BASELINE_VECTORS_REDUCED_DIR)/stamp

# Each case is checked against the sample-level reading of the specification while it is
# written; summary.txt collects the per-case SUMMARY lines. The reduced vectors are written only
# when the model's reduced set is the Makefile's baseline_REDUCED.
$(BASELINE_VECTORS_DIR)/stamp: $(BASELINE_MODEL_SRC)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(BASELINE_MODEL_PYTHON) $(BASELINE_MODEL_DIR)/gen_vectors.py $(@D) \
	  --cases $(BASELINE_VECTOR_CASES) > $(@D)/summary.txt || { cat $(@D)/summary.txt; exit 1; }
	@touch $@

$(BASELINE_VECTORS_REDUCED_DIR)/stamp: $(BASELINE_MODEL_SRC) Makefile
	@rm -rf $(@D) && mkdir -p $(@D)
	@[ -n "$(baseline_REDUCED)" ] || { echo "error: baseline_REDUCED is not set" >&2; exit 1; }
	$(BASELINE_MODEL_PYTHON) $(BASELINE_MODEL_DIR)/gen_vectors.py $(@D) --reduced \
	  --generics "$(baseline_REDUCED)" --cases $(BASELINE_VECTOR_CASES) \
	  > $(@D)/summary.txt || { cat $(@D)/summary.txt; exit 1; }
	@touch $@

# Fields of the SUMMARY lines of one folder: $(1) folder, $(2) field.
baseline_summary_field = sed -n 's/^SUMMARY .* $(2)=\([^ ]*\).*/\1/p' $(1)/summary.txt

# The model's figures: one summary per case in each folder, each with a .sum file; out_valid G + 3
# clocks after in_valid in every output of every case; the drift cases' largest deviation of
# baseline_value from the true baseline measured (a .ref file and a number) and printed; the
# shut cases' bound a cycle and a band, and none in the other cases.
test-baseline-model: $(BASELINE_VECTORS_DIR)/stamp $(BASELINE_VECTORS_REDUCED_DIR)/stamp
	@mkdir -p $(BUILD)/baseline/model
	$(BASELINE_MODEL_PYTHON) $(BASELINE_MODEL_DIR)/check_model.py \
	  | tee $(BUILD)/baseline/model/check_model.log
	@devs=""; bounds=""; \
	for dir in $(BASELINE_VECTORS_DIR) $(BASELINE_VECTORS_REDUCED_DIR); do \
	  cases=$$(grep -c '^SUMMARY ' $$dir/summary.txt); \
	  [ "$$cases" -eq $(words $(BASELINE_VECTOR_CASES)) ] \
	    || { echo "FAIL baseline-model: $$cases summaries in $$dir"; exit 1; }; \
	  for case in $(BASELINE_VECTOR_CASES); do \
	    [ -s $$dir/$$case.sum ] && [ -s $$dir/$$case.vec ] \
	      || { echo "FAIL baseline-model: $$dir/$$case.sum or .vec missing"; exit 1; }; \
	  done; \
	  latency=$$($(call baseline_summary_field,$$dir,latency) | sort -u); \
	  [ "$$latency" = "3..3" ] \
	    || { echo "FAIL baseline-model: latency minus G '$$latency' in $$dir"; exit 1; }; \
	  for case in $(BASELINE_DRIFT_CASES); do \
	    dev=$$(sed -n 's/^SUMMARY '"$$case"' .* max_baseline_dev=\([^ ]*\).*/\1/p' \
	      $$dir/summary.txt); \
	    [ -n "$$dev" ] && [ "$$dev" != none ] && [ -s $$dir/$$case.ref ] \
	      || { echo "FAIL baseline-model: no baseline deviation for $$case in $$dir"; exit 1; }; \
	    devs="$$devs $$(basename $$dir) $$case $$dev"; \
	  done; \
	  for case in $(BASELINE_VECTOR_CASES); do \
	    from=$$(sed -n 's/^SUMMARY '"$$case"' .* recover_from=\([^ ]*\).*/\1/p' $$dir/summary.txt); \
	    band=$$(sed -n 's/^SUMMARY '"$$case"' .* recover_band=\([^ ]*\).*/\1/p' $$dir/summary.txt); \
	    case " $(BASELINE_SHUT_CASES) " in \
	      *" $$case "*) \
	        [[ "$$from" =~ ^[0-9]+$$ && "$$band" =~ ^[0-9]+$$ ]] \
	          || { echo "FAIL baseline-model: no recovery bound for $$case in $$dir"; exit 1; }; \
	        bounds="$$bounds $$(basename $$dir) $$case from $$from within $$band";; \
	      *) \
	        [ "$$from" = none ] && [ "$$band" = none ] \
	          || { echo "FAIL baseline-model: recovery bound '$$from' '$$band' for $$case in" \
	                 "$$dir, a case without a shut"; exit 1; };; \
	    esac; \
	  done; \
	  tail -n 1 $$dir/summary.txt; \
	done; \
	echo "PASS baseline-model: $(words $(BASELINE_VECTOR_CASES)) cases at both parameter sets;" \
	  "out_valid G + 3 clocks after in_valid in every output; largest deviation of" \
	  "baseline_value from the true baseline (LSB):$$devs; pins cycle of the Shut limit's" \
	  "bound and band (LSB):$$bounds"
