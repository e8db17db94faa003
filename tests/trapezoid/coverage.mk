# The trapezoidal filter's lists for make coverage (tests/coverage.mk): its benches, runs, cover
# points and exclusions. The top bench compiles the whole RTL; the delay line, multiply,
# accumulator, scaling and peak capture benches compile only their units and run without toggle
# coverage.
trapezoid_COV_UNIT_BENCHES := test-trapezoid-delay test-trapezoid-mult test-trapezoid-accum \
  test-trapezoid-scale test-trapezoid-peak
trapezoid_COV_RTL_BENCHES := test-trapezoid-top

# Every test plan point has its cover property in a bound checker: no cover module of its own.
trapezoid_COV_PLAN_SRC :=

# One data file per bench run; each must exist after the runs, and every bench must have one.
trapezoid_COV_RUN_GROUPS := trapezoid_delay_ trapezoid_mult_ trapezoid_accum_ trapezoid_scale_ \
  trapezoid_peak_ trapezoid_top_ trapezoid_top_reduced_
trapezoid_COV_RUNS = $(call cov_config_runs,trapezoid_delay,$(TRAPEZOID_DELAY_CONFIGS)) \
  $(call cov_config_runs,trapezoid_mult,$(TRAPEZOID_MULT_CONFIGS)) \
  $(call cov_config_runs,trapezoid_accum,$(TRAPEZOID_ACCUM_CONFIGS)) \
  $(call cov_config_runs,trapezoid_scale,$(TRAPEZOID_SCALE_CONFIGS)) \
  $(call cov_config_runs,trapezoid_peak,$(TRAPEZOID_PEAK_CONFIGS)) \
  $(addprefix trapezoid_top_,$(TRAPEZOID_VECTOR_CASES)) \
  $(addprefix trapezoid_top_reduced_,$(TRAPEZOID_VECTOR_CASES))
# The top bench at the default parameters, the set the flop list is elaborated at.
trapezoid_COV_TOGGLE_RUNS = $(addprefix trapezoid_top_,$(TRAPEZOID_VECTOR_CASES))

trapezoid_COV_EXCLUSIONS := tests/trapezoid/coverage_exclusions.txt

# The test plan's cover points (doc/trapezoid.rst, Verification plan): name, scope, cover
# property. Scope "each": hit in every instance that a bench binds the property to (both delay
# lines; both scaling instances, the trapezoid's and the energy's, each with its own shift);
# "any": in at least one. The default and reduced top builds share instance names, so their
# counts add up.
trapezoid_COV_PLAN_POINTS := \
  clamp_rise_zero:any:c_clamp_rise_zero \
  clamp_rise_over:any:c_clamp_rise_over \
  clamp_flat:any:c_clamp_flat \
  clamp_trap_shift:any:c_clamp_trap_shift \
  clamp_energy_shift:any:c_clamp_energy_shift \
  clamp_peak_delay:any:c_clamp_peak_delay \
  delay_one_each_line:each:c_delay_one \
  delay_depth_each_line:each:c_delay_depth \
  partner_zeroed_each_line:each:c_partner_zeroed \
  trap_sat_high:any:c_trap_sat_high \
  trap_sat_low:any:c_trap_sat_low \
  energy_sat_high:any:c_energy_sat_high \
  energy_sat_low:any:c_energy_sat_low \
  round_half_positive:each:c_round_half_pos \
  round_half_negative:each:c_round_half_neg \
  shift_zero:each:c_shift_zero \
  shift_max:each:c_shift_max \
  peak_delay_zero:any:c_peak_delay_zero \
  pileup:any:c_pileup \
  trig_on_energy_sample:any:c_trig_on_energy_sample \
  event_after_gap_pending:any:c_event_after_gap \
  flush_capture_pending:any:c_flush_pending \
  flush_energy_in_flight:any:c_flush_energy_in_flight \
  flush_held_two_clocks:any:c_flush_held \
  clear_race_config_error:any:c_clear_race_config_error \
  clear_race_trig_orphan:any:c_clear_race_trig_orphan \
  s_top_bits:each:c_s_top_bits
