# A coefficient set never changes mid-sample, on opah_biquad at reduced widths, as section 0 (integer
# input) and as a later section (internal-format input).
[tasks]
section0
later

[options]
mode prove
depth 3
timeout 240

[engines]
smtbmc yices

[script]
section0: read_slang --top swap_biquad_harness -G INPUT_FRAC_W=0 -G ARITH=0 -F rtl/opah_shaper.f swap_biquad_harness.sv
later: read_slang --top swap_biquad_harness -G INPUT_FRAC_W=1 -G ARITH=0 -F rtl/opah_shaper.f swap_biquad_harness.sv
prep -top swap_biquad_harness

[files]
rtl rtl
formal/shaper/swap_biquad_harness.sv
