# Running sum of opah_baseline_window: in every clock S is the plain sum of the last min(K, 2^N)
# samples admitted since the last restart (a flush or the gate's restart, both free inputs) that
# the harness keeps, b = S 2^(A-N) and full = K >= 2^N; the RAM (a flop array at these sizes)
# never reads the address written in the same clock. k-induction (smtbmc bitwuzla), depth 5
# (a4: 2), with the harness's helper invariants (LEMMAS 1), read by name from the window and its
# flop array. reduced: DATA_W 8, AVG_LOG2_MAX 3 (the Makefile's reduced set: a
# ring of 8 samples in 4 words of 16 bits); a4: DATA_W 8, AVG_LOG2_MAX 4 (16 samples, 8 words);
# a2: DATA_W 4, AVG_LOG2_MAX 2 (N = 2 the largest: the first read at the fill's start); a1:
# DATA_W 4, AVG_LOG2_MAX 1 (the history registers alone).
[tasks]
reduced
a4
a2
a1

[options]
mode prove
~a4: depth 5
a4: depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
reduced: read_slang --top running_sum_harness -G DATA_W=8 -G AVG_LOG2_MAX=3 -G LEMMAS=1 -F rtl/opah_baseline.f running_sum_harness.sv
a4: read_slang --top running_sum_harness -G DATA_W=8 -G AVG_LOG2_MAX=4 -G LEMMAS=1 -F rtl/opah_baseline.f running_sum_harness.sv
a2: read_slang --top running_sum_harness -G DATA_W=4 -G AVG_LOG2_MAX=2 -G LEMMAS=1 -F rtl/opah_baseline.f running_sum_harness.sv
a1: read_slang --top running_sum_harness -G DATA_W=4 -G AVG_LOG2_MAX=1 -G LEMMAS=1 -F rtl/opah_baseline.f running_sum_harness.sv
prep -top running_sum_harness

[files]
rtl rtl
formal/baseline/running_sum_harness.sv
