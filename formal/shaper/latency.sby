# Fixed latency on opah_shaper at reduced widths (the datapath does not bear on valid), SECTIONS 3 and 1.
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
sections3: read_slang --top latency_harness -G SECTIONS=3 -F rtl/opah_shaper.f latency_harness.sv
sections1: read_slang --top latency_harness -G SECTIONS=1 -F rtl/opah_shaper.f latency_harness.sv
prep -top latency_harness

[files]
rtl rtl
formal/shaper/latency_harness.sv
