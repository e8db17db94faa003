# The pile-up rejector's lists for make coverage (tests/coverage.mk): its benches, runs, cover
# points and exclusions. The top bench compiles the whole RTL; the record line and inspection
# benches compile only their units and run without toggle coverage.
pileup_COV_UNIT_BENCHES := test-pileup-line test-pileup-inspect
pileup_COV_RTL_BENCHES := test-pileup-top

# Every test plan point has its cover property in a bound checker: no cover module of its own.
pileup_COV_PLAN_SRC :=

# One data file per bench run; each must exist after the runs, and every bench must have one.
# Each unit bench runs its parameter sets in one run.
pileup_COV_RUN_GROUPS := pileup_line_ pileup_inspect_ pileup_top_ pileup_top_reduced_
pileup_COV_RUNS = $(PILEUP_LINE_COV_RUN) $(PILEUP_INSPECT_COV_RUN) \
  $(addprefix pileup_top_,$(PILEUP_VECTOR_CASES)) \
  $(addprefix pileup_top_reduced_,$(PILEUP_VECTOR_CASES))
# The top bench at the default parameters, the set the flop list is elaborated at.
pileup_COV_TOGGLE_RUNS = $(addprefix pileup_top_,$(PILEUP_VECTOR_CASES))

pileup_COV_EXCLUSIONS := tests/pileup/coverage_exclusions.txt

# The test plan's cover points (doc/pileup.rst, Verification plan): name, scope, cover property.
# Scope "any": hit in at least one instance that a bench binds the property to. The default and
# reduced top builds share instance names, so their counts add up (the counters saturate at the
# reduced set only).
pileup_COV_PLAN_POINTS := \
  accepted:any:c_accepted \
  pileup_pre_only:any:c_pileup_pre_only \
  pileup_post_only:any:c_pileup_post_only \
  pileup_both:any:c_pileup_both \
  vetoed_veto:any:c_vetoed_veto \
  vetoed_holdoff:any:c_vetoed_holdoff \
  vetoed_last_holdoff:any:c_vetoed_last_holdoff \
  vetoed_with_pileup:any:c_vetoed_with_pileup \
  neighbour_vetoed:any:c_neighbour_vetoed \
  decision_every_clock:any:c_decision_every_clock \
  pre_on_edge:any:c_pre_on_edge \
  pre_just_outside:any:c_pre_just_outside \
  post_on_edge:any:c_post_on_edge \
  post_just_outside:any:c_post_just_outside \
  post_zero_decision:any:c_post_zero_decision \
  post_max_decision:any:c_post_max_decision \
  pre_zero:any:c_pre_zero \
  pre_max:any:c_pre_max \
  holdoff_zero_veto:any:c_holdoff_zero_veto \
  holdoff_max:any:c_holdoff_max \
  veto_in_holdoff:any:c_veto_in_holdoff \
  flush_pending:any:c_flush_pending \
  flush_holdoff:any:c_flush_holdoff \
  flush_held:any:c_flush_held \
  flush_post_change:any:c_flush_post_change \
  reset_pending:any:c_reset_pending \
  time_clear_pending:any:c_time_clear_pending \
  counters_clear_decision:any:c_counters_clear_decision \
  counters_clear_dead:any:c_counters_clear_dead \
  status_clear_race:any:c_status_clear_race \
  clamp_pre:any:c_clamp_pre \
  clamp_post:any:c_clamp_post \
  clamp_holdoff:any:c_clamp_holdoff \
  sat_real_time:any:c_sat_real_time \
  sat_live_time:any:c_sat_live_time \
  sat_trig_count:any:c_sat_trig_count \
  sat_accepted:any:c_sat_accepted \
  sat_pileup:any:c_sat_pileup \
  sat_vetoed:any:c_sat_vetoed
