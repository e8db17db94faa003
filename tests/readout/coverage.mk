# The readout's lists for make coverage (tests/coverage.mk): its benches, runs, cover points and
# exclusions. The top bench compiles the whole RTL; the RAM, window, descriptor FIFO and sequencer
# benches compile only their units and run without toggle coverage.
readout_COV_UNIT_BENCHES := test-readout-ram test-readout-window test-readout-fifo \
  test-readout-sequencer
readout_COV_RTL_BENCHES := test-readout-top

# Every test plan point has its cover property in a bound checker: no cover module of its own.
readout_COV_PLAN_SRC :=

# One data file per bench run; each must exist after the runs, and every bench must have one.
readout_COV_RUN_GROUPS := readout_ram_ readout_window_ readout_fifo_ readout_sequencer_ \
  readout_top_ readout_top_reduced_
readout_COV_RUNS = $(call cov_config_runs,readout_ram,$(READOUT_RAM_CONFIGS)) \
  $(call cov_config_runs,readout_window,$(READOUT_WINDOW_CONFIGS)) \
  $(call cov_config_runs,readout_fifo,$(READOUT_FIFO_CONFIGS)) \
  $(call cov_config_runs,readout_sequencer,$(READOUT_SEQ_CONFIGS)) \
  $(addprefix readout_top_,$(READOUT_VECTOR_CASES)) \
  $(addprefix readout_top_reduced_,$(READOUT_VECTOR_CASES))
# The top bench at the default parameters, the set the flop list is elaborated at.
readout_COV_TOGGLE_RUNS = $(addprefix readout_top_,$(READOUT_VECTOR_CASES))

readout_COV_EXCLUSIONS := tests/readout/coverage_exclusions.txt

# The test plan's cover points (doc/readout.rst, Verification plan): name, scope, cover property.
# Scope "any": hit in at least one instance that a bench binds the property to; "each": in every
# one. The default and reduced top builds share instance names, so their counts add up (the
# trigger count saturates at the default set only).
readout_COV_PLAN_POINTS := \
  accept:any:c_accept \
  drop_fifo_full:any:c_drop_fifo_full \
  drop_space:any:c_drop_space \
  drop_lost_sample:any:c_drop_lost \
  retrigger:any:c_retrigger \
  max_event_cut:any:c_max_event_cut \
  ring_full_close:any:c_ring_full_close \
  short_after_reset:any:c_short_after_reset \
  short_after_flush:any:c_short_after_flush \
  short_after_gap:any:c_short_after_gap \
  trig_count_saturated:any:c_trig_count_saturated \
  post_zero:any:c_post_zero \
  start_even_length_even:any:c_start_even_length_even \
  start_even_length_odd:any:c_start_even_length_odd \
  start_odd_length_even:any:c_start_odd_length_even \
  start_odd_length_odd:any:c_start_odd_length_odd \
  bypass_read:any:c_bypass_read \
  header_after_last_issue:any:c_header_after_last_issue \
  queue_full:any:c_queue_full \
  release_with_second_event:any:c_release_with_second \
  flush_streaming:any:c_flush_streaming \
  flush_open:any:c_flush_open \
  flush_queued:any:c_flush_queued \
  clear_race_overflow:any:c_clear_race_overflow \
  clear_race_config_error:any:c_clear_race_config_error \
  clear_race_trig_orphan:any:c_clear_race_trig_orphan \
  clear_race_events_stored:any:c_clear_race_events_stored \
  clear_race_events_dropped:any:c_clear_race_events_dropped \
  events_stored_saturated:any:c_events_stored_saturated \
  events_dropped_saturated:any:c_events_dropped_saturated \
  pre_clamped:any:c_pre_clamped \
  post_clamped:any:c_post_clamped
