# The trigger is one clock, with out_valid and silent through reset, on opah_shaper at reduced widths.
[options]
mode prove
depth 10
timeout 240

[engines]
smtbmc yices

[script]
read_slang --top trigger_shaper_harness -G SECTIONS=3 -F rtl/opah_shaper.f trigger_shaper_harness.sv
prep -top trigger_shaper_harness

[files]
rtl rtl
formal/shaper/trigger_shaper_harness.sv
