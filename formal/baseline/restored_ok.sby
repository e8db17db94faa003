# restored_ok of opah_baseline in pin terms: never high before 2^N admissions (out_admitted,
# counted by the harness) since the last reset, capture or shut-limit restart (the gate's restart
# read by name), N the harness's own capture of the pins; exactly out_valid with that count at 2^N
# or more; baseline_valid exactly that count at 2^N or more. abc pdr, complete. reduced: the
# Makefile's reduced set (DATA_W 8, AVG_LOG2_MAX 3, PRE_GUARD_MAX 3, HOLD_MAX 15, SHUT_LIMIT 32);
# tiny: DATA_W 4, AVG_LOG2_MAX 2, PRE_GUARD_MAX 1, HOLD_MAX 1, SHUT_LIMIT 2. wide: DATA_W 4,
# AVG_LOG2_MAX 4, PRE_GUARD_MAX 7, HOLD_MAX 3, SHUT_LIMIT 8 (G 0 .. 7, a ring of 16 samples). Each
# SHUT_LIMIT is the smallest legal one but the reduced set's. cover_tiny: the tiny set, every cover
# point reached within 24 steps (smtbmc yices), a restart among them.
[tasks]
reduced prove
tiny prove
wide prove
cover_tiny cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
reduced: read_slang --top restored_ok_harness -G DATA_W=8 -G AVG_LOG2_MAX=3 -G PRE_GUARD_MAX=3 -G HOLD_MAX=15 -G SHUT_LIMIT=32 -F rtl/opah_baseline.f restored_ok_harness.sv
tiny: read_slang --top restored_ok_harness -G DATA_W=4 -G AVG_LOG2_MAX=2 -G PRE_GUARD_MAX=1 -G HOLD_MAX=1 -G SHUT_LIMIT=2 -F rtl/opah_baseline.f restored_ok_harness.sv
wide: read_slang --top restored_ok_harness -G DATA_W=4 -G AVG_LOG2_MAX=4 -G PRE_GUARD_MAX=7 -G HOLD_MAX=3 -G SHUT_LIMIT=8 -F rtl/opah_baseline.f restored_ok_harness.sv
cover_tiny: read_slang --top restored_ok_harness -G DATA_W=4 -G AVG_LOG2_MAX=2 -G PRE_GUARD_MAX=1 -G HOLD_MAX=1 -G SHUT_LIMIT=2 -F rtl/opah_baseline.f restored_ok_harness.sv
prep -top restored_ok_harness

[files]
rtl rtl
formal/baseline/restored_ok_harness.sv
