# The constant-fraction discriminator's lists for make coverage (tests/coverage.mk): its benches,
# runs, cover points and exclusions. The top bench compiles the whole RTL; the divider, delay
# register and arming benches compile only their units and run without toggle coverage.
cfd_COV_UNIT_BENCHES := test-cfd-divider test-cfd-delay test-cfd-arming
cfd_COV_RTL_BENCHES := test-cfd-top

# Every test plan point has its cover property in a bound checker: no cover module of its own.
cfd_COV_PLAN_SRC :=

# One data file per bench run; each must exist after the runs, and every bench must have one.
# Each unit bench runs its parameter sets in one run.
cfd_COV_RUN_GROUPS := cfd_divider_ cfd_delay_ cfd_arming_ cfd_top_ cfd_top_reduced_
cfd_COV_RUNS = $(CFD_DIVIDER_COV_RUN) $(CFD_DELAY_COV_RUN) $(CFD_ARMING_COV_RUN) \
  $(addprefix cfd_top_,$(CFD_VECTOR_CASES)) $(addprefix cfd_top_reduced_,$(CFD_VECTOR_CASES))
# The top bench at the default parameters, the set the flop list is elaborated at.
cfd_COV_TOGGLE_RUNS = $(addprefix cfd_top_,$(CFD_VECTOR_CASES))

cfd_COV_EXCLUSIONS := tests/cfd/coverage_exclusions.txt

# The test plan's cover points (doc/cfd.rst, Verification plan): name, scope, cover property.
# Scope "any": hit in at least one instance that a bench binds the property to. The default and
# reduced top builds share instance names, so their counts add up.
cfd_COV_PLAN_POINTS := \
  arm:any:c_arm \
  rearm_after_hysteresis:any:c_rearm \
  cross_negative:any:c_cross_negative \
  cross_zero:any:c_cross_zero \
  cross_first_sample:any:c_cross_first \
  cross_last_sample:any:c_cross_last \
  missed:any:c_missed \
  missed_count_saturated:any:c_missed_saturated \
  close_crossings:any:c_close_crossings \
  cross_after_gap:any:c_cross_gap \
  gap_while_armed:any:c_gap_armed \
  flush_wait:any:c_flush_wait \
  flush_ready:any:c_flush_ready \
  flush_armed:any:c_flush_armed \
  flush_division_in_flight:any:c_flush_division \
  reset_division_in_flight:any:c_reset_division \
  time_clear_between_crossing_samples:any:c_time_clear_crossing \
  clear_race_config_error:any:c_clear_race_config_error \
  clear_race_cfd_missed:any:c_clear_race_cfd_missed \
  clear_race_missed_count:any:c_clear_race_missed_count \
  delay_one:any:c_delay_min \
  delay_max:any:c_delay_max \
  window_one:any:c_window_min \
  window_max:any:c_window_max \
  clamp_delay_low:any:c_clamp_delay_low \
  clamp_delay_high:any:c_clamp_delay_high \
  clamp_window_low:any:c_clamp_window_low \
  clamp_window_high:any:c_clamp_window_high \
  positive_polarity:any:c_positive \
  negative_polarity:any:c_negative \
  negation_saturated:any:c_negation_saturated \
  c_largest:any:c_c_largest \
  c_smallest:any:c_c_smallest
