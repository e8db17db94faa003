# The shaper's lists for make coverage (tests/coverage.mk): its benches, runs, cover points and
# exclusions. The arithmetic and biquad benches compile only their units and run without the
# cover modules; the others compile the whole RTL.
shaper_COV_UNIT_BENCHES := test-arith test-biquad
shaper_COV_RTL_BENCHES := test-loader test-disc test-stages test-top

# The test plan's cover points that no bound checker has, bound into the whole-RTL benches.
shaper_COV_PLAN_SRC := $(addprefix tests/shaper/checkers/,opah_loader_cover.sv opah_disc_cover.sv \
  opah_sticky_cover.sv opah_plan_cover_binds.sv)

# One data file per bench run; each must exist after the runs, and every bench must have one.
shaper_COV_RUN_GROUPS := arith biquad_ loader_ disc_ stages_ top_ top-reduced_
shaper_COV_RUNS = arith $(addprefix biquad_,$(BIQUAD_FORMS)) \
  $(call cov_config_runs,loader,$(LOADER_CONFIGS)) $(call cov_config_runs,disc,$(DISC_CONFIGS)) \
  $(call cov_config_runs,stages,$(STAGES_CONFIGS)) $(addprefix top_,$(TOP_CASES)) \
  $(addprefix top-reduced_,$(TOP_REDUCED_CASES))
# The top bench at the default parameters, the set the flop list is elaborated at.
shaper_COV_TOGGLE_RUNS = $(addprefix top_,$(TOP_CASES))

shaper_COV_EXCLUSIONS := tests/shaper/coverage_exclusions.txt

# The test plan's cover points (doc/shaper.rst, Verification plan): name, scope, cover property.
# Scope "each": the property must be hit in every instance that any bench binds it to (every
# section of every cascade and every unit bench); "any": in at least one instance.
shaper_COV_PLAN_POINTS := \
  swap_on_valid_slot:each:c_swap_on_valid \
  swap_on_empty_slot:each:c_swap_on_empty \
  clamp_high:each:c_clamp_high \
  clamp_low:each:c_clamp_low \
  load_refused:any:c_load_refused \
  commit_refused:any:c_commit_refused \
  commit_count_zero:any:c_commit_count_zero \
  commit_count_one_short:any:c_commit_count_one_short \
  commit_count_one_long:any:c_commit_count_one_long \
  commit_count_far_too_many:any:c_commit_far_too_many \
  commit_frame_marked_bad:any:c_commit_marked_bad \
  trigger_fired:any:c_trigger_fired \
  trigger_rearmed:any:c_trigger_rearmed \
  trigger_suppressed_disarmed:any:c_trigger_suppressed \
  flush_with_swap_in_flight:any:c_flush_swap \
  status_clear_racing_set:each:c_clear_races_set
