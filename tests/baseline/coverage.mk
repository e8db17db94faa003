# The baseline restorer's lists for make coverage (tests/coverage.mk): its benches, runs, cover
# points and exclusions. The top bench compiles the whole RTL; the gate, admission line and window
# benches compile only their units and run without toggle coverage.
baseline_COV_UNIT_BENCHES := test-baseline-gate test-baseline-guard test-baseline-window
baseline_COV_RTL_BENCHES := test-baseline-top

# Every test plan point has its cover property in a bound checker: no cover module of its own.
baseline_COV_PLAN_SRC :=

# One data file per bench run; each must exist after the runs, and every bench must have one.
baseline_COV_RUN_GROUPS := baseline_gate_ baseline_guard_ baseline_window_ baseline_top_ \
  baseline_top_reduced_
baseline_COV_RUNS = $(call cov_config_runs,baseline_gate,$(BASELINE_GATE_CONFIGS)) \
  $(call cov_config_runs,baseline_guard,$(BASELINE_GUARD_CONFIGS)) \
  $(call cov_config_runs,baseline_window,$(BASELINE_WINDOW_CONFIGS)) \
  $(addprefix baseline_top_,$(BASELINE_VECTOR_CASES)) \
  $(addprefix baseline_top_reduced_,$(BASELINE_VECTOR_CASES))
# The top bench at the default parameters, the set the flop list is elaborated at.
baseline_COV_TOGGLE_RUNS = $(addprefix baseline_top_,$(BASELINE_VECTOR_CASES))

baseline_COV_EXCLUSIONS := tests/baseline/coverage_exclusions.txt

# The test plan's cover points (doc/baseline.rst, Verification plan): name, scope, cover property.
# Scope "any": hit in at least one instance that a bench binds the property to. The default and
# reduced top builds share instance names, so their counts add up. The top checker carries the
# points seen at the pins, the gate, admission line and window checkers the others.
baseline_COV_PLAN_POINTS := \
  cp_clamp_avg_log2:any:c_clamp_avg_log2 \
  cp_clamp_gate_hold:any:c_clamp_gate_hold \
  cp_clamp_pre_guard:any:c_clamp_pre_guard \
  cp_n_zero:any:c_n_zero \
  cp_n_one:any:c_n_one \
  cp_n_max:any:c_n_max \
  cp_ring_wrap:any:c_ring_wrap \
  cp_fill_complete:any:c_fill_complete \
  cp_leave_odd_after_gap:any:c_leave_odd_after_gap \
  cp_admit_back_to_back:any:c_admit_back_to_back \
  cp_guard_zero:any:c_guard_zero \
  cp_guard_max:any:c_guard_max \
  cp_withdraw_line:any:c_withdraw_line \
  cp_withdraw_in_gap:any:c_withdraw_in_gap \
  cp_self_gate:any:c_self_gate \
  cp_self_gate_equal:any:c_self_gate_equal \
  cp_retrigger:any:c_retrigger \
  cp_hold_max:any:c_hold_max \
  cp_shut_restart:any:c_shut_restart \
  cp_shut_clear_admit:any:c_shut_clear_admit \
  cp_shut_trigger_holds:any:c_shut_trigger_holds \
  cp_shut_gap:any:c_shut_gap \
  cp_shut_in_trig_hold:any:c_shut_in_trig_hold \
  cp_shut_held_in_t:any:c_shut_held_in_t \
  cp_sat_high:any:c_sat_high \
  cp_sat_low:any:c_sat_low \
  cp_round_half_pos:any:c_round_half_pos \
  cp_round_half_neg:any:c_round_half_neg \
  cp_sum_extreme:any:c_sum_extreme \
  cp_flush_full:any:c_flush_full \
  cp_flush_in_line:any:c_flush_in_line \
  cp_flush_held:any:c_flush_held \
  cp_clear_race_sat:any:c_clear_race_sat \
  cp_clear_race_config:any:c_clear_race_config
