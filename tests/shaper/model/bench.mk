# Reference model: its own checks (test-model) and the top-level vectors the top bench plays.
MODEL_DIR := tests/shaper/model
MODEL_SRC := $(wildcard $(MODEL_DIR)/*.py) $(wildcard tests/shaper/cases/*.py)
MODEL_PYTHON := PYTHONDONTWRITEBYTECODE=1 $(PYTHON)

# Cases written at the default parameters, and those also written at the reduced set.
VECTOR_CASES := tone impulse_near_circle step_saturation swap_toggle random bad_frames throughput \
  coef_extremes
# The accuracy cases: filters with poles near DC, each an ADC stream held valid every clock.
VECTOR_CASES += rc6_tau5us butterworth_50k_dc tone_butterworth_20k rc6_tau20us
# Reset pulses inside a cycle: written as the model's one-cycle resets (the top bench plays them).
VECTOR_CASES += reset_pulse
VECTOR_REF_CASES := tone impulse_near_circle throughput rc6_tau5us butterworth_50k_dc \
  tone_butterworth_20k rc6_tau20us
VECTOR_CASES_REDUCED := step_saturation swap_toggle random bad_frames
VECTORS_DIR := $(BUILD)/vectors
VECTORS_REDUCED_DIR := $(BUILD)/vectors_reduced

.PHONY: test-model vectors

test-model:
	@mkdir -p $(BUILD)/model
	$(MODEL_PYTHON) $(MODEL_DIR)/check_model.py | tee $(BUILD)/model/check_model.log

vectors: $(VECTORS_DIR)/stamp $(VECTORS_REDUCED_DIR)/stamp

$(VECTORS_DIR)/stamp: $(MODEL_SRC)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(MODEL_PYTHON) $(MODEL_DIR)/gen_vectors.py $(@D) --cases $(VECTOR_CASES)
	@touch $@

$(VECTORS_REDUCED_DIR)/stamp: $(MODEL_SRC)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(MODEL_PYTHON) $(MODEL_DIR)/gen_vectors.py $(@D) --reduced \
	  --cases $(VECTOR_CASES_REDUCED)
	@touch $@
