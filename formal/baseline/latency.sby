# Fixed latency of opah_baseline in pin terms: out_valid G + 3 clocks after in_valid, with the
# reset and flush exceptions and G from the harness's own capture of the pins; out_trig with its
# sample; the flags only with out_valid; the held outputs hold; every output 0 in reset and the
# three cycles after; the sticky flags from the pins. abc pdr, complete. reduced: the Makefile's
# reduced set (DATA_W 8, AVG_LOG2_MAX 3, PRE_GUARD_MAX 3, HOLD_MAX 15, SHUT_LIMIT 32); tiny:
# DATA_W 4, AVG_LOG2_MAX 2, PRE_GUARD_MAX 1, HOLD_MAX 1, SHUT_LIMIT 2. wide: DATA_W 4,
# AVG_LOG2_MAX 4, PRE_GUARD_MAX 7, HOLD_MAX 3, SHUT_LIMIT 8 (G 0 .. 7, a ring of 16 samples). Each
# SHUT_LIMIT is the smallest legal one but the reduced set's. cover_tiny: the tiny set, every cover
# point reached within 24 steps (smtbmc yices), an output after a shut-limit restart among them.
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
reduced: read_slang --top latency_harness -G DATA_W=8 -G AVG_LOG2_MAX=3 -G PRE_GUARD_MAX=3 -G HOLD_MAX=15 -G SHUT_LIMIT=32 -F rtl/opah_baseline.f latency_harness.sv
tiny: read_slang --top latency_harness -G DATA_W=4 -G AVG_LOG2_MAX=2 -G PRE_GUARD_MAX=1 -G HOLD_MAX=1 -G SHUT_LIMIT=2 -F rtl/opah_baseline.f latency_harness.sv
wide: read_slang --top latency_harness -G DATA_W=4 -G AVG_LOG2_MAX=4 -G PRE_GUARD_MAX=7 -G HOLD_MAX=3 -G SHUT_LIMIT=8 -F rtl/opah_baseline.f latency_harness.sv
cover_tiny: read_slang --top latency_harness -G DATA_W=4 -G AVG_LOG2_MAX=2 -G PRE_GUARD_MAX=1 -G HOLD_MAX=1 -G SHUT_LIMIT=2 -F rtl/opah_baseline.f latency_harness.sv
prep -top latency_harness

[files]
rtl rtl
formal/baseline/latency_harness.sv
