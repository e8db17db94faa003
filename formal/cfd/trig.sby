# cfd_trig never two clocks running, only after an ARMED evaluation of a valid sample, at its fixed
# latency from the pins, only after a sample below L and an arming sample since the last capture
# or crossing, and silent in reset, on opah_cfd at the specification's reduced set (DATA_W 8,
# DELAY_MAX 4, FRACTION_W 4, FINE_W 4, WINDOW_MAX 15, MISSED_W 4, TIME_W 48).
# reduced: k-induction with lemmas on the arming state, depth 10 (the base case reaches two
# crossings after reset); reduced_pdr: abc pdr, no lemmas; cover: the cases reached.
[tasks]
reduced prove
reduced_pdr prove
cover cover

[options]
prove: mode prove
cover: mode cover
reduced: depth 10
cover: depth 16
timeout 600

[engines]
reduced: smtbmc yices
reduced_pdr: abc pdr
cover: smtbmc yices

[script]
reduced: read_slang --top trig_harness -G DATA_W=8 -G DELAY_MAX=4 -G FRACTION_W=4 -G FINE_W=4 -G WINDOW_MAX=15 -G MISSED_W=4 -G TIME_W=48 -F rtl/opah_cfd.f trig_harness.sv
reduced_pdr: read_slang --top trig_harness -G DATA_W=8 -G DELAY_MAX=4 -G FRACTION_W=4 -G FINE_W=4 -G WINDOW_MAX=15 -G MISSED_W=4 -G TIME_W=48 -G LEMMAS=0 -F rtl/opah_cfd.f trig_harness.sv
cover: read_slang --top trig_harness -G DATA_W=8 -G DELAY_MAX=4 -G FRACTION_W=4 -G FINE_W=4 -G WINDOW_MAX=15 -G MISSED_W=4 -G TIME_W=48 -F rtl/opah_cfd.f trig_harness.sv
prep -top trig_harness

[files]
rtl rtl
formal/cfd/trig_harness.sv
