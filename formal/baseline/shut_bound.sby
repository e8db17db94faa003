# Shut limit of opah_baseline_gate, from its inputs and outputs alone: the harness's count of the
# self-gating slots (its own exact comparison abs(x 2^A - b) > T 2^A with the window full) with no
# trigger and outside a trigger's hold (its own trigger-hold count) since the last admission, flush,
# reset or restart never exceeds SHUT_LIMIT; gate_window_restart_s1 exactly at the SHUT_LIMIT-th;
# after a restart the next sample is admitted unless it has a trigger or a flush acts. Every input
# free (T and H in every clock, H at most HOLD_MAX) but for the window's side of a restart: not
# full until a sample arrives. abc pdr, complete. reduced: DATA_W 8, AVG_LOG2_MAX 3, HOLD_MAX 15,
# SHUT_LIMIT 32 (the Makefile's reduced set); limit5: the same with SHUT_LIMIT 5, below HOLD_MAX
# and not a power of two (the restart comes before the 3-bit counter wraps); small: DATA_W 4,
# AVG_LOG2_MAX 1, HOLD_MAX 1, SHUT_LIMIT 2 (the gate's lowest limit). cover_<task>: every cover
# point of the harness reached within the depth given (smtbmc yices).
[tasks]
reduced prove
limit5 prove
small prove
cover_reduced cover
cover_limit5 cover
cover_small cover

[options]
prove: mode prove
cover: mode cover
cover_reduced: depth 56
cover_limit5: depth 28
cover_small: depth 12
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
reduced: read_slang --top shut_bound_harness -G DATA_W=8 -G AVG_LOG2_MAX=3 -G HOLD_MAX=15 -G SHUT_LIMIT=32 -F rtl/opah_baseline.f shut_bound_harness.sv
cover_reduced: read_slang --top shut_bound_harness -G DATA_W=8 -G AVG_LOG2_MAX=3 -G HOLD_MAX=15 -G SHUT_LIMIT=32 -F rtl/opah_baseline.f shut_bound_harness.sv
limit5: read_slang --top shut_bound_harness -G DATA_W=8 -G AVG_LOG2_MAX=3 -G HOLD_MAX=15 -G SHUT_LIMIT=5 -F rtl/opah_baseline.f shut_bound_harness.sv
cover_limit5: read_slang --top shut_bound_harness -G DATA_W=8 -G AVG_LOG2_MAX=3 -G HOLD_MAX=15 -G SHUT_LIMIT=5 -F rtl/opah_baseline.f shut_bound_harness.sv
small: read_slang --top shut_bound_harness -G DATA_W=4 -G AVG_LOG2_MAX=1 -G HOLD_MAX=1 -G SHUT_LIMIT=2 -F rtl/opah_baseline.f shut_bound_harness.sv
cover_small: read_slang --top shut_bound_harness -G DATA_W=4 -G AVG_LOG2_MAX=1 -G HOLD_MAX=1 -G SHUT_LIMIT=2 -F rtl/opah_baseline.f shut_bound_harness.sv
prep -top shut_bound_harness

[files]
rtl rtl
formal/baseline/shut_bound_harness.sv
