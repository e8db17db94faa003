# Every section swaps between the same two input samples, on opah_shaper at reduced widths.
[tasks]
sections3
sections1

[options]
mode prove
depth 10
timeout 240

[engines]
smtbmc yices

[script]
sections3: read_slang --top swap_shaper_harness -G SECTIONS=3 -F rtl/opah_shaper.f swap_shaper_harness.sv
sections1: read_slang --top swap_shaper_harness -G SECTIONS=1 -F rtl/opah_shaper.f swap_shaper_harness.sv
prep -top swap_shaper_harness

[files]
rtl rtl
formal/shaper/swap_shaper_harness.sv
