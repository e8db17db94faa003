# Delay line of opah_trapezoid_delay_line, the RAM a flop array: write address = the harness's
# count of samples since the restart, every read at count + 1 - delay (mod DEPTH) exactly when the
# next partner is a RAM sample, never at the address written; the partner of each sample is the
# value written delay samples earlier, 0 before the fill. abc pdr, complete. d4: DELAY_MAX 4
# (DEPTH 4), WIDTH 2; d3: DELAY_MAX 3 (DEPTH 4, a largest delay below the depth); d2: DELAY_MAX 2
# (DEPTH 2); d1: DELAY_MAX 1 (DEPTH 2, the bypass alone); d8: DELAY_MAX 8 (DEPTH 8); d8_wide: as
# d8, WIDTH 8 (line 1 of the reduced set); d16: DELAY_MAX 16 (DEPTH 16), WIDTH 2; pointer_d16:
# DELAY_MAX 16, WIDTH 9 (line 2 of the reduced set), the pointer rules alone (PARTNER 0);
# d16_wide (slow): DELAY_MAX 16, WIDTH 9, pointers and partners.
# induct_d4, induct_d16_wide: as d4 and d16_wide, by k-induction (smtbmc yices, depth 12 and 2)
# with the harness's helper invariants (LEMMAS 1), read by name from the line and its flop array.
# cover_d4, cover_d3: every cover point reached within 16 steps (smtbmc).
[tasks]
d4 proof
d3 proof
d2 proof
d1 proof
d8 proof
pointer_d16 proof
d16 proof
d8_wide proof
d16_wide proof slow
induct_d4 induct
induct_d16_wide induct
cover_d4 cover
cover_d3 cover

[options]
proof: mode prove
induct: mode prove
induct_d4: depth 12
induct_d16_wide: depth 2
cover: mode cover
cover: depth 16
~slow: timeout 300
slow: timeout 1000

[engines]
proof: abc pdr
induct: smtbmc yices
cover: smtbmc yices

[script]
d4: read_slang --top delay_pointer_harness -G DELAY_MAX=4 -G WIDTH=2 -F rtl/opah_trapezoid.f delay_pointer_harness.sv
d3: read_slang --top delay_pointer_harness -G DELAY_MAX=3 -G WIDTH=2 -F rtl/opah_trapezoid.f delay_pointer_harness.sv
d2: read_slang --top delay_pointer_harness -G DELAY_MAX=2 -G WIDTH=2 -F rtl/opah_trapezoid.f delay_pointer_harness.sv
d1: read_slang --top delay_pointer_harness -G DELAY_MAX=1 -G WIDTH=2 -F rtl/opah_trapezoid.f delay_pointer_harness.sv
d8: read_slang --top delay_pointer_harness -G DELAY_MAX=8 -G WIDTH=2 -F rtl/opah_trapezoid.f delay_pointer_harness.sv
pointer_d16: read_slang --top delay_pointer_harness -G DELAY_MAX=16 -G WIDTH=9 -G PARTNER=0 -F rtl/opah_trapezoid.f delay_pointer_harness.sv
d16: read_slang --top delay_pointer_harness -G DELAY_MAX=16 -G WIDTH=2 -F rtl/opah_trapezoid.f delay_pointer_harness.sv
d16_wide: read_slang --top delay_pointer_harness -G DELAY_MAX=16 -G WIDTH=9 -F rtl/opah_trapezoid.f delay_pointer_harness.sv
d8_wide: read_slang --top delay_pointer_harness -G DELAY_MAX=8 -G WIDTH=8 -F rtl/opah_trapezoid.f delay_pointer_harness.sv
induct_d4: read_slang --top delay_pointer_harness -G DELAY_MAX=4 -G WIDTH=2 -G LEMMAS=1 -F rtl/opah_trapezoid.f delay_pointer_harness.sv
induct_d16_wide: read_slang --top delay_pointer_harness -G DELAY_MAX=16 -G WIDTH=9 -G LEMMAS=1 -F rtl/opah_trapezoid.f delay_pointer_harness.sv
cover_d4: read_slang --top delay_pointer_harness -G DELAY_MAX=4 -G WIDTH=2 -F rtl/opah_trapezoid.f delay_pointer_harness.sv
cover_d3: read_slang --top delay_pointer_harness -G DELAY_MAX=3 -G WIDTH=2 -F rtl/opah_trapezoid.f delay_pointer_harness.sv
prep -top delay_pointer_harness

[files]
rtl rtl
formal/trapezoid/delay_pointer_harness.sv
