# Trapezoidal filter reference model: its own checks (test-trapezoid-model) and the top-level
# vectors with a summary per case (trapezoid-vectors), at the default and the reduced parameter set.
TRAPEZOID_MODEL_DIR := tests/trapezoid/model
TRAPEZOID_MODEL_SRC := $(wildcard $(TRAPEZOID_MODEL_DIR)/*.py) \
  $(wildcard tests/trapezoid/cases/*.py)
TRAPEZOID_MODEL_PYTHON := PYTHONDONTWRITEBYTECODE=1 $(PYTHON)

# Every case is written at both parameter sets; the top bench plays both builds.
TRAPEZOID_VECTOR_CASES := exp_matched exp_mismatched step_m0 impulse_m0 k_m_extremes full_scale \
  long_dc pileup valid_gaps flush_mid reset_mid reset_pulse settings saturation orphan random \
  random_noise
TRAPEZOID_VECTORS_DIR := $(BUILD)/trapezoid/vectors
TRAPEZOID_VECTORS_REDUCED_DIR := $(BUILD)/trapezoid/vectors_reduced

.PHONY: test-trapezoid-model trapezoid-vectors

trapezoid-vectors: $(TRAPEZOID_VECTORS_DIR)/stamp $(TRAPEZOID_VECTORS_REDUCED_DIR)/stamp

# Each case is checked against the convolution reading of the specification while it is written;
# summary.txt collects the per-case SUMMARY lines.
$(TRAPEZOID_VECTORS_DIR)/stamp: $(TRAPEZOID_MODEL_SRC)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(TRAPEZOID_MODEL_PYTHON) $(TRAPEZOID_MODEL_DIR)/gen_vectors.py $(@D) \
	  --cases $(TRAPEZOID_VECTOR_CASES) > $(@D)/summary.txt || { cat $(@D)/summary.txt; exit 1; }
	@touch $@

$(TRAPEZOID_VECTORS_REDUCED_DIR)/stamp: $(TRAPEZOID_MODEL_SRC)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(TRAPEZOID_MODEL_PYTHON) $(TRAPEZOID_MODEL_DIR)/gen_vectors.py $(@D) --reduced \
	  --cases $(TRAPEZOID_VECTOR_CASES) > $(@D)/summary.txt || { cat $(@D)/summary.txt; exit 1; }
	@touch $@

# Values of one field over the SUMMARY lines of both folders: $(1) field.
trapezoid_summary_field = for dir in $(TRAPEZOID_VECTORS_DIR) $(TRAPEZOID_VECTORS_REDUCED_DIR); do \
  sed -n 's/^SUMMARY .* $(1)=\([^ ]*\).*/\1/p' $$dir/summary.txt; done
# Largest numeric value of one field over both folders ("none" when no case measured it).
trapezoid_summary_max = { $(call trapezoid_summary_field,$(1)); } | grep -v '^none$$' \
  | sort -g | tail -n 1

# flat_span, flat_dev and tail of the exp_matched line.
trapezoid_flat_word := \([^ ]*\)
trapezoid_flat_keys := flat_span=$(trapezoid_flat_word) flat_dev=$(trapezoid_flat_word) \
  tail=$(trapezoid_flat_word)
trapezoid_flat_fields := s/^SUMMARY exp_matched .* $(trapezoid_flat_keys) .*/\1 \2 \3/p

test-trapezoid-model: $(TRAPEZOID_VECTORS_DIR)/stamp $(TRAPEZOID_VECTORS_REDUCED_DIR)/stamp
	@mkdir -p $(BUILD)/trapezoid/model
	$(TRAPEZOID_MODEL_PYTHON) $(TRAPEZOID_MODEL_DIR)/check_model.py \
	  | tee $(BUILD)/trapezoid/model/check_model.log
	@for dir in $(TRAPEZOID_VECTORS_DIR) $(TRAPEZOID_VECTORS_REDUCED_DIR); do \
	  cases=$$(grep -c '^SUMMARY ' $$dir/summary.txt); \
	  [ "$$cases" -eq $(words $(TRAPEZOID_VECTOR_CASES)) ] \
	    || { echo "FAIL trapezoid-model: $$cases summaries in $$dir"; exit 1; }; \
	  tail -n 1 $$dir/summary.txt; \
	done
	@latency=$$({ $(call trapezoid_summary_field,latency); } | sort -u); \
	[ "$$latency" = "4..4" ] || { echo "FAIL trapezoid-model: latency $$latency"; exit 1; }; \
	pipeline=$$({ $(call trapezoid_summary_field,energy_pipeline); \
	  $(call trapezoid_summary_field,energy_latency_minus_peak); } | grep -v '^none$$' | sort -u); \
	[ "$$pipeline" = "4..4" ] \
	  || { echo "FAIL trapezoid-model: energy latency minus peak_delay $$pipeline"; exit 1; }; \
	trap=$$($(call trapezoid_summary_max,trap_error)); \
	energy=$$($(call trapezoid_summary_max,energy_error)); \
	awk -v t="$$trap" -v e="$$energy" 'BEGIN { exit !(t != "" && e != "" && t <= 0.5 && e <= 0.5) }' \
	  || { echo "FAIL trapezoid-model: error to float64 trap $$trap energy $$energy LSB"; exit 1; }; \
	flat=$$(for dir in $(TRAPEZOID_VECTORS_DIR) $(TRAPEZOID_VECTORS_REDUCED_DIR); do \
	  sed -n '$(trapezoid_flat_fields)' $$dir/summary.txt; done); \
	awk -v f="$$flat" 'BEGIN { n = split(f, v, /[ \n]+/); if (n != 6) exit 1; \
	  for (i = 1; i <= n; i++) if (v[i] == "none" || v[i] > 1) exit 1 }' \
	  || { echo "FAIL trapezoid-model: exp_matched flat top / tail '$$flat' (target 1 LSB)"; \
	       exit 1; }; \
	echo "PASS trapezoid-model: $(words $(TRAPEZOID_VECTOR_CASES)) cases at both parameter sets;" \
	  "trapezoid latency 4 in every output, energy event peak_delay + 4 in every event;" \
	  "largest error to the float64 convolution trap $$trap, energy $$energy LSB (target 1);" \
	  "exp_matched flat-top span, deviation from A, tail (default, reduced):" $$flat "LSB (target 1)"
