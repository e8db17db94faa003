# Readout reference model: its own checks (test-readout-model) and the top-level vectors with a
# summary per case (readout-vectors), at the default and the reduced parameter set.
READOUT_MODEL_DIR := tests/readout/model
READOUT_MODEL_SRC := $(wildcard $(READOUT_MODEL_DIR)/*.py) $(wildcard tests/readout/cases/*.py)
READOUT_MODEL_PYTHON := PYTHONDONTWRITEBYTECODE=1 $(PYTHON)

# Every case is written at both parameter sets; the top bench plays both builds.
READOUT_VECTOR_CASES := isolated retrigger shared_pre after_reset ready_random ready_toggle \
  ready_stall space_boundary fifo_full flush reset_mid reset_pulse settings orphan valid_gaps \
  time_clear status_race random random_stress throughput latency bypass ring_full_odd long_stream
READOUT_VECTORS_DIR := $(BUILD)/readout/vectors
READOUT_VECTORS_REDUCED_DIR := $(BUILD)/readout/vectors_reduced

.PHONY: test-readout-model readout-vectors

readout-vectors: $(READOUT_VECTORS_DIR)/stamp $(READOUT_VECTORS_REDUCED_DIR)/stamp

# Each case is checked against the sample-level reading of the specification while it is
# written; summary.txt collects the per-case SUMMARY lines.
$(READOUT_VECTORS_DIR)/stamp: $(READOUT_MODEL_SRC)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(READOUT_MODEL_PYTHON) $(READOUT_MODEL_DIR)/gen_vectors.py $(@D) \
	  --cases $(READOUT_VECTOR_CASES) > $(@D)/summary.txt || { cat $(@D)/summary.txt; exit 1; }
	@touch $@

$(READOUT_VECTORS_REDUCED_DIR)/stamp: $(READOUT_MODEL_SRC)
	@rm -rf $(@D) && mkdir -p $(@D)
	$(READOUT_MODEL_PYTHON) $(READOUT_MODEL_DIR)/gen_vectors.py $(@D) --reduced \
	  --cases $(READOUT_VECTOR_CASES) > $(@D)/summary.txt || { cat $(@D)/summary.txt; exit 1; }
	@touch $@

# Fields of the SUMMARY lines of one folder: $(1) folder, $(2) field.
readout_summary_field = sed -n 's/^SUMMARY .* $(2)=\([^ ]*\).*/\1/p' $(1)/summary.txt

test-readout-model: $(READOUT_VECTORS_DIR)/stamp $(READOUT_VECTORS_REDUCED_DIR)/stamp
	@mkdir -p $(BUILD)/readout/model
	$(READOUT_MODEL_PYTHON) $(READOUT_MODEL_DIR)/check_model.py \
	  | tee $(BUILD)/readout/model/check_model.log
	@for dir in $(READOUT_VECTORS_DIR) $(READOUT_VECTORS_REDUCED_DIR); do \
	  cases=$$(grep -c '^SUMMARY ' $$dir/summary.txt); \
	  [ "$$cases" -eq $(words $(READOUT_VECTOR_CASES)) ] \
	    || { echo "FAIL readout-model: $$cases summaries in $$dir"; exit 1; }; \
	  tail -n 1 $$dir/summary.txt; \
	done
	@offsets=$$( { $(call readout_summary_field,$(READOUT_VECTORS_DIR),latency_minus_post); \
	  $(call readout_summary_field,$(READOUT_VECTORS_REDUCED_DIR),latency_minus_post); } \
	  | sort -u); \
	[ "$$offsets" = "4..4" ] || { echo "FAIL readout-model: latency - POST $$offsets"; exit 1; }; \
	rate=$$(sed -n 's/^SUMMARY throughput .* rate_even=\([^ ]*\).*/\1/p' \
	  $(READOUT_VECTORS_DIR)/summary.txt); \
	[ -n "$$rate" ] || { echo "FAIL readout-model: throughput rate not measured"; exit 1; }; \
	echo "PASS readout-model: $(words $(READOUT_VECTOR_CASES)) cases at both parameter sets;" \
	  "latency trigger to header POST + 4 in every measured event;" \
	  "throughput case $$rate samples/clock on the sample words (even lengths)"
