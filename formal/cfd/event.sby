# One time event per cfd_trig, FINE_W clocks after it, in order, with the stamp and gap of its
# crossing (stamps from the harness's own time base), the time outputs held between events and 0
# in reset, on opah_cfd at the specification's reduced set (DATA_W 8, DELAY_MAX 4, FRACTION_W 4,
# FINE_W 4, WINDOW_MAX 15, MISSED_W 4) with TIME_W 48, or 8 where said.
# reduced: k-induction (smtbmc yices) with lemmas on the time base, the event unit's last stamp
# and c(n-1), depth 14 (the base case reaches the first time event after reset).
# fine: as reduced, and time_fine equals the quotient of its own crossing's pair (smtbmc bitwuzla).
# time8_pdr: abc pdr, no lemmas, TIME_W 8 (at TIME_W 48 abc pdr did not finish in 600 s).
# cover: the cases reached.
[tasks]
reduced prove
fine prove
time8_pdr prove
cover cover

[options]
prove: mode prove
cover: mode cover
reduced: depth 14
fine: depth 14
cover: depth 20
timeout 600

[engines]
reduced: smtbmc yices
fine: smtbmc bitwuzla
time8_pdr: abc pdr
cover: smtbmc yices

[script]
reduced: read_slang --top event_harness -G DATA_W=8 -G DELAY_MAX=4 -G FRACTION_W=4 -G FINE_W=4 -G WINDOW_MAX=15 -G MISSED_W=4 -G TIME_W=48 -G CHECK_FINE=0 -F rtl/opah_cfd.f event_harness.sv
fine: read_slang --top event_harness -G DATA_W=8 -G DELAY_MAX=4 -G FRACTION_W=4 -G FINE_W=4 -G WINDOW_MAX=15 -G MISSED_W=4 -G TIME_W=48 -F rtl/opah_cfd.f event_harness.sv
time8_pdr: read_slang --top event_harness -G DATA_W=8 -G DELAY_MAX=4 -G FRACTION_W=4 -G FINE_W=4 -G WINDOW_MAX=15 -G MISSED_W=4 -G TIME_W=8 -G LEMMAS=0 -G CHECK_FINE=0 -F rtl/opah_cfd.f event_harness.sv
cover: read_slang --top event_harness -G DATA_W=8 -G DELAY_MAX=4 -G FRACTION_W=4 -G FINE_W=4 -G WINDOW_MAX=15 -G MISSED_W=4 -G TIME_W=48 -G CHECK_FINE=0 -F rtl/opah_cfd.f event_harness.sv
prep -top event_harness

[files]
rtl rtl
formal/cfd/event_harness.sv
