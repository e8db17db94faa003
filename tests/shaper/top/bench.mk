# test-top: the top-level bench of opah_shaper on the reference model's cases, every checker bound,
# one build per parameter set, one line per case; measures latency, throughput and accuracy
# against the specification and the requirements and fails above them.
TOP_BUILD ?= $(BUILD)/top
TOP_TB_DIR := tests/shaper/top
# The RTL folder compiled; a copy with a planted fault can be put in its place (with its own TOP_BUILD).
TOP_RTL_DIR ?= rtl
TOP_RTL_SRC = $(addprefix $(TOP_RTL_DIR)/,$(shell cat $(RTL_F)))
TOP_TB_SRC := $(TOP_TB_DIR)/tb_opah_shaper_pkg.sv $(TOP_TB_DIR)/tb_opah_shaper_if.sv \
  $(TOP_TB_DIR)/tb_opah_shaper.sv
# Every checker of the block and its bind: the top's, each section's, the control units'.
TOP_CHECKERS := $(addprefix tests/shaper/checkers/,opah_shaper_checker.sv opah_shaper_bind.sv \
  opah_biquad_checker.sv opah_biquad_bind.sv opah_coef_loader_checker.sv \
  opah_trigger_disc_checker.sv opah_input_stage_checker.sv opah_output_stage_checker.sv \
  opah_reset_sync_checker.sv opah_control_binds.sv)
TOP_VFLAGS = $(BENCH_VFLAGS) --timescale 1ns/1ps --top-module tb_opah_shaper -o Vtb_opah_shaper \
  $(RTL_VLT) $(TOP_RTL_SRC) $(TOP_CHECKERS) $(TOP_TB_SRC)
TOP_BIN := $(TOP_BUILD)/default/Vtb_opah_shaper
TOP_BIN_REDUCED := $(TOP_BUILD)/reduced/Vtb_opah_shaper
# Vectors from the reference model (tests/shaper/model/bench.mk), at the default and the reduced set.
TOP_VECTORS := $(BUILD)/vectors
TOP_VECTORS_REDUCED := $(BUILD)/vectors_reduced
TOP_CASES := tone impulse_near_circle step_saturation swap_toggle random bad_frames throughput \
  coef_extremes
# The accuracy cases: filters with poles near DC, each an ADC stream held valid every clock.
TOP_CASES += rc6_tau5us butterworth_50k_dc tone_butterworth_20k rc6_tau20us
# Cases whose 2 LSB accuracy is a known missed target (README known issues): reported, not failed,
# while above 2 LSB; a failure once within it (the case must then leave this list).
TOP_ACCURACY_KNOWN_MISSED := rc6_tau20us
# Reset pulses inside a cycle: the model's one-cycle resets, played as pulses (+reset_pulses).
TOP_CASES += reset_pulse
TOP_REDUCED_CASES := random swap_toggle step_saturation bad_frames
TOP_SEED := 7
# The throughput case holds adc_valid high for at least this many cycles.
TOP_THROUGHPUT_MIN := 2000
TOP_RUN_TIMEOUT := 120

$(TOP_BIN): $(TOP_RTL_SRC) $(RTL_VLT) $(TOP_CHECKERS) $(TOP_TB_SRC)
	@$(call require,$(VERILATOR))
	@mkdir -p $(@D)
	$(VERILATOR) $(TOP_VFLAGS) -Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

$(TOP_BIN_REDUCED): $(TOP_RTL_SRC) $(RTL_VLT) $(TOP_CHECKERS) $(TOP_TB_SRC)
	@$(call require,$(VERILATOR))
	@mkdir -p $(@D)
	$(VERILATOR) $(TOP_VFLAGS) $(addprefix -G,$(REDUCED_GENERICS)) -Mdir $(@D) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# Runs one case: $(1) binary, $(2) vector folder, $(3) case, $(4) run folder, $(5) label.
define top_run_case
vec=$(2)/$(3).vec; log=$(4)/$(3).log; extra=""; \
if [ "$(3)" = throughput ]; then extra="+throughput_min=$(TOP_THROUGHPUT_MIN)"; fi; \
if [ "$(3)" = reset_pulse ]; then extra="+reset_pulses"; fi; \
if [ ! -f $$vec ]; then echo "FAIL $(5)/$(3): $$vec missing"; fail=1; \
elif timeout $(TOP_RUN_TIMEOUT) $(1) $(BENCH_RUNFLAGS) +verilator+seed+$(TOP_SEED) +vec=$$vec \
    $(call bench_cov_file,$(5)_$(3)) \
    +out=$(4)/$(3).out +case=$(3) $$extra > $$log 2>&1 && grep -q "^PASS top/$(3):" $$log; then \
  sed -n 's|^PASS top/|PASS $(5)/|p' $$log; \
else tail -n 15 $$log; echo "FAIL $(5)/$(3): see $$log"; fail=1; fi
endef

# Overall latency figures from the per-case PASS lines; fails when no trigger was measured.
define top_latency_summary
sed -n 's/.*latency to out_valid \([0-9]*\)\.\.\([0-9]*\), to trig_pulse \([0-9]*\)\.\.\([0-9]*\) over \([0-9]*\) pulses.*/\1 \2 \3 \4 \5/p' \
  $(1) | awk 'BEGIN { lo = 1e9; hi = -1; tlo = 1e9; thi = -1; pulses = 0 } \
  { if ($$1 < lo) lo = $$1; if ($$2 > hi) hi = $$2; \
    if ($$5 > 0) { if ($$3 < tlo) tlo = $$3; if ($$4 > thi) thi = $$4; pulses += $$5 } } \
  END { if (hi < 0 || pulses == 0) { print "no latency or no trigger measured"; exit 1 } \
        printf "%d..%d clocks to out_valid, %d..%d to trig_pulse (%d pulses)", lo, hi, tlo, thi, pulses }'
endef

.PHONY: test-top
test-top: $(TOP_BIN) $(TOP_BIN_REDUCED) $(TOP_VECTORS)/stamp $(TOP_VECTORS_REDUCED)/stamp
	@mkdir -p $(TOP_BUILD)/runs $(TOP_BUILD)/runs-reduced
	@rm -f $(TOP_BUILD)/runs/* $(TOP_BUILD)/runs-reduced/*
	@fail=0; \
	for case in $(TOP_CASES); do \
	  $(call top_run_case,$(TOP_BIN),$(TOP_VECTORS),$$case,$(TOP_BUILD)/runs,top); \
	done; \
	for case in $(TOP_REDUCED_CASES); do \
	  $(call top_run_case,$(TOP_BIN_REDUCED),$(TOP_VECTORS_REDUCED),$$case,$(TOP_BUILD)/runs-reduced,top-reduced); \
	done; \
	$(PYTHON) $(TOP_TB_DIR)/accuracy.py --vectors $(TOP_VECTORS) --outputs $(TOP_BUILD)/runs \
	  --known-missed "$(TOP_ACCURACY_KNOWN_MISSED)" $(TOP_CASES) > $(TOP_BUILD)/accuracy.log \
	  || fail=1; \
	cat $(TOP_BUILD)/accuracy.log; \
	cat $(TOP_BUILD)/runs/*.log | awk '/^COVER /{ seen = 1; hits[$$3] += $$4 } \
	  END { if (!seen) { print "FAIL top: no cover counts, opah_shaper_checker not bound"; exit 1 } \
	        for (point in hits) if (hits[point] == 0) { print "FAIL top: cover " point " never hit"; bad = 1 } \
	        exit bad }' || fail=1; \
	latency=$$($(call top_latency_summary,$(TOP_BUILD)/runs/*.log)) || { echo "FAIL top: $$latency"; fail=1; }; \
	throughput=$$(sed -n 's/^PASS top\/throughput: .*throughput \(.*samples\/clock\)/\1/p' \
	  $(TOP_BUILD)/runs/throughput.log); \
	[ -n "$$throughput" ] || { echo "FAIL top: throughput not measured"; fail=1; }; \
	accuracy=$$(sed -n 's/^ACCURACY largest |error| \([0-9.]* LSB\).*/\1/p' $(TOP_BUILD)/accuracy.log); \
	known=$$(sed -n 's/^ACCURACY .*; known missed, not counted: \(.*\) (README known issues).*/\1/p' \
	  $(TOP_BUILD)/accuracy.log); \
	[ -z "$$known" ] || known="; known missed target $$known (README known issues)"; \
	[ $$fail -eq 0 ] || { echo "test-top: failed" >&2; exit 1; }; \
	echo "PASS top: $(words $(TOP_CASES)) cases and $(words $(TOP_REDUCED_CASES)) at the reduced set;" \
	  "latency $$latency (spec 5, requirement <= 6);" \
	  "throughput $$throughput (requirement 1);" \
	  "accuracy $$accuracy largest vs float64 sosfilt (requirement <= 2 LSB)$$known"
