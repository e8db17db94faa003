# One decision per trigger of the history, POST + 4 clocks after its pins clock, in order, none for
# a trigger that a flush or a reset drops; piled up exactly when a trigger of the history lies in
# its windows, vetoed exactly when its clock was dead; the stamp T of its pins clock; flags and
# stamp held between decisions; every output 0 in reset. On opah_pileup; the properties read the
# pins only (pileup_harness.sv keeps its own line of the pins clocks). See README.md.
# reduced: the specification's reduced set (WINDOW_MAX 15, HOLDOFF_MAX 15, COUNT_W 6, TIME_W 48),
# k-induction (smtbmc bitwuzla) with lemmas that read the block's registers by name.
# odd: WINDOW_MAX 5 (a line of 6, no power of two), HOLDOFF_MAX 3, COUNT_W 4, TIME_W 48, as reduced.
# small_pdr: WINDOW_MAX 3, HOLDOFF_MAX 3, COUNT_W 3, TIME_W 4, abc pdr, no lemmas.
# cover: the reduced set but COUNT_W 3 (so a counter saturates within the depth), the cases
# reached.
[tasks]
reduced prove
odd prove
small_pdr prove
cover cover

[options]
prove: mode prove
cover: mode cover
reduced: depth 14
odd: depth 14
cover: depth 30
timeout 600

[engines]
reduced: smtbmc bitwuzla
odd: smtbmc bitwuzla
small_pdr: abc pdr
cover: smtbmc yices

[script]
reduced: read_slang --top pileup_harness -G WINDOW_MAX=15 -G HOLDOFF_MAX=15 -G COUNT_W=6 -G TIME_W=48 -G CHECK_COUNTERS=0 -F rtl/opah_pileup.f pileup_harness.sv
small_pdr: read_slang --top pileup_harness -G WINDOW_MAX=3 -G HOLDOFF_MAX=3 -G COUNT_W=3 -G TIME_W=4 -G CHECK_COUNTERS=0 -G LEMMAS=0 -F rtl/opah_pileup.f pileup_harness.sv
cover: read_slang --top pileup_harness -G WINDOW_MAX=15 -G HOLDOFF_MAX=15 -G COUNT_W=3 -G TIME_W=48 -G LEMMAS=0 -F rtl/opah_pileup.f pileup_harness.sv
odd: read_slang --top pileup_harness -G WINDOW_MAX=5 -G HOLDOFF_MAX=3 -G COUNT_W=4 -G TIME_W=48 -G CHECK_COUNTERS=0 -F rtl/opah_pileup.f pileup_harness.sv
prep -top pileup_harness

[files]
rtl rtl
formal/pileup/pileup_harness.sv
