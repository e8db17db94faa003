# The six counters: accepted + piled up + vetoed = trig_count in every cycle while no counter is at
# all ones; no counter wraps (its next value is its value, one more, or 0 or 1 after a clear; all
# ones stays until a clear); each counts exactly its clocks (real_time every registered clock,
# live_time those not dead, the trigger counters the decisions on the pins), a clear acting three
# clocks after its pins clock with a count of the same edge winning. On opah_pileup; the
# properties read the pins only (pileup_harness.sv). See README.md.
# reduced: the specification's reduced set (WINDOW_MAX 15, HOLDOFF_MAX 15, COUNT_W 6, TIME_W 48),
# k-induction (smtbmc bitwuzla) with lemmas that read the block's registers by name.
# odd: WINDOW_MAX 5 (a line of 6, no power of two), HOLDOFF_MAX 3, COUNT_W 4, TIME_W 48, as reduced.
# small_pdr: WINDOW_MAX 3, HOLDOFF_MAX 3, COUNT_W 3, TIME_W 4, abc pdr, no lemmas.
[tasks]
reduced prove
odd prove
small_pdr prove

[options]
mode prove
reduced: depth 14
odd: depth 14
timeout 600

[engines]
reduced: smtbmc bitwuzla
odd: smtbmc bitwuzla
small_pdr: abc pdr

[script]
reduced: read_slang --top pileup_harness -G WINDOW_MAX=15 -G HOLDOFF_MAX=15 -G COUNT_W=6 -G TIME_W=48 -G CHECK_DECISION=0 -F rtl/opah_pileup.f pileup_harness.sv
small_pdr: read_slang --top pileup_harness -G WINDOW_MAX=3 -G HOLDOFF_MAX=3 -G COUNT_W=3 -G TIME_W=4 -G CHECK_DECISION=0 -G LEMMAS=0 -F rtl/opah_pileup.f pileup_harness.sv
odd: read_slang --top pileup_harness -G WINDOW_MAX=5 -G HOLDOFF_MAX=3 -G COUNT_W=4 -G TIME_W=48 -G CHECK_DECISION=0 -F rtl/opah_pileup.f pileup_harness.sv
prep -top pileup_harness

[files]
rtl rtl
formal/pileup/pileup_harness.sv
