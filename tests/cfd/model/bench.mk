# CFD reference model: its own checks (test-cfd-model) and the top-level vectors with a reference
# and a summary per case (cfd-vectors), at the default and the reduced parameter set.
CFD_MODEL_DIR := tests/cfd/model
CFD_MODEL_SRC := $(wildcard $(CFD_MODEL_DIR)/*.py) $(wildcard tests/cfd/cases/*.py)
CFD_MODEL_PYTHON := PYTHONDONTWRITEBYTECODE=1 $(PYTHON)

# Every case is written at both parameter sets; the top bench plays both builds.
CFD_VECTOR_CASES := example walk_positive walk_negative close_crossings zero_crossing missed \
  window full_scale noise valid_gaps flush reset_mid reset_pulse time_clear settings status_race \
  random random_stress
# The walk cases, whose walk target (the specification's 0.05 sample) applies at the defaults.
CFD_WALK_CASES := walk_positive walk_negative
CFD_WALK_MAX := 0.05
CFD_VECTORS_DIR := $(BUILD)/cfd/vectors
CFD_VECTORS_REDUCED_DIR := $(BUILD)/cfd/vectors_reduced

.PHONY: test-cfd-model cfd-vectors

cfd-vectors: $(CFD_VECTORS_DIR)/stamp $(CFD_VECTORS_REDUCED_DIR)/stamp

# Each case is checked against the sample-level reading of the specification while it is
# written; summary.txt collects the per-case SUMMARY lines. The reduced vectors are written only
# when the model's reduced set is the Makefile's cfd_REDUCED.
$(CFD_VECTORS_DIR)/stamp: $(CFD_MODEL_SRC)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(CFD_MODEL_PYTHON) $(CFD_MODEL_DIR)/gen_vectors.py $(@D) --cases $(CFD_VECTOR_CASES) \
	  > $(@D)/summary.txt || { cat $(@D)/summary.txt; exit 1; }
	@touch $@

$(CFD_VECTORS_REDUCED_DIR)/stamp: $(CFD_MODEL_SRC) Makefile
	@rm -rf $(@D) && mkdir -p $(@D)
	@[ -n "$(cfd_REDUCED)" ] || { echo "error: cfd_REDUCED is not set" >&2; exit 1; }
	$(CFD_MODEL_PYTHON) $(CFD_MODEL_DIR)/gen_vectors.py $(@D) --reduced \
	  --generics "$(cfd_REDUCED)" --cases $(CFD_VECTOR_CASES) \
	  > $(@D)/summary.txt || { cat $(@D)/summary.txt; exit 1; }
	@touch $@

# Fields of the SUMMARY lines of one folder: $(1) folder, $(2) field.
cfd_summary_field = sed -n 's/^SUMMARY .* $(2)=\([^ ]*\).*/\1/p' $(1)/summary.txt

# The model's figures: one summary per case in each folder; cfd_trig 3 clocks after the crossing
# sample and the time event FINE_W clocks after cfd_trig in every case that has one (10 and 4);
# every event within 1 LSB of the float64 interpolation; the walk at the defaults within the
# target in both polarities.
test-cfd-model: $(CFD_VECTORS_DIR)/stamp $(CFD_VECTORS_REDUCED_DIR)/stamp
	@mkdir -p $(BUILD)/cfd/model
	$(CFD_MODEL_PYTHON) $(CFD_MODEL_DIR)/check_model.py | tee $(BUILD)/cfd/model/check_model.log
	@for dir in $(CFD_VECTORS_DIR) $(CFD_VECTORS_REDUCED_DIR); do \
	  cases=$$(grep -c '^SUMMARY ' $$dir/summary.txt); \
	  [ "$$cases" -eq $(words $(CFD_VECTOR_CASES)) ] \
	    || { echo "FAIL cfd-model: $$cases summaries in $$dir"; exit 1; }; \
	  tail -n 1 $$dir/summary.txt; \
	done
	@check_set() { \
	  trig=$$($(call cfd_summary_field,$$1,trig_latency) | grep -v '^none$$' | sort -u); \
	  time=$$($(call cfd_summary_field,$$1,time_latency) | grep -v '^none$$' | sort -u); \
	  [ "$$trig" = "3..3" ] || { echo "FAIL cfd-model: cfd_trig latency $$trig in $$1"; exit 1; }; \
	  [ "$$time" = "$$2..$$2" ] || { echo "FAIL cfd-model: time latency $$time in $$1"; exit 1; }; \
	  worst=$$($(call cfd_summary_field,$$1,fine_err_max) | grep -v '^none$$' | sort -g | tail -n 1); \
	  [ -n "$$worst" ] && awk -v e="$$worst" 'BEGIN { exit !(e < 1.0) }' \
	    || { echo "FAIL cfd-model: fine error $$worst LSB in $$1"; exit 1; }; \
	  echo "cfd-model $$1: cfd_trig latency $$trig, time latency $$time, fine error at most" \
	    "$$worst LSB"; \
	}; \
	check_set $(CFD_VECTORS_DIR) 10; check_set $(CFD_VECTORS_REDUCED_DIR) 4; \
	walks=""; \
	for case in $(CFD_WALK_CASES); do \
	  walk=$$(sed -n 's/^SUMMARY '"$$case"' .* walk=\([^ ]*\).*/\1/p' \
	    $(CFD_VECTORS_DIR)/summary.txt); \
	  [ -n "$$walk" ] && [ "$$walk" != none ] \
	    && awk -v w="$$walk" 'BEGIN { exit !(w <= $(CFD_WALK_MAX)) }' \
	    || { echo "FAIL cfd-model: walk $$walk sample in $$case (target $(CFD_WALK_MAX))"; exit 1; }; \
	  walks="$$walks $$case $$walk"; \
	done; \
	echo "PASS cfd-model: $(words $(CFD_VECTOR_CASES)) cases at both parameter sets;" \
	  "cfd_trig 3 clocks after the crossing sample, time event FINE_W clocks after cfd_trig;" \
	  "fine time within 1 LSB of the float64 interpolation; walk (sample, target" \
	  "$(CFD_WALK_MAX)):$$walks"
