# Saturation never wraps, on opah_biquad as section 0 (integer input) and as a later section.
# clamp_*: round and clamp of the section's own accumulator, at the default widths. range_*: the
# pre-term register stays within three products, so the closing sum cannot wrap ACC_W (reduced widths;
# range_default_* at the default widths). exact_*: the closing sum with exact `*` products at the
# smallest legal coefficient (COEF_W 4, COEF_FRAC 2). range_default_* and exact_* are slow: formal-slow.
[tasks]
clamp_section0
clamp_later
range_section0
range_later
range_default_section0
range_default_later
exact_section0
exact_later

[options]
mode prove
depth 2
timeout 400
exact_section0: timeout 900
exact_later: timeout 900

[engines]
smtbmc bitwuzla

[script]
clamp_section0: read_slang --top saturation_harness -G DATA_W=16 -G COEF_W=27 -G COEF_FRAC=24 -G GUARD_W=17 -G INPUT_FRAC_W=0 -G EXACT=0 -G RANGE=0 -F rtl/opah_shaper.f saturation_harness.sv
clamp_later: read_slang --top saturation_harness -G DATA_W=16 -G COEF_W=27 -G COEF_FRAC=24 -G GUARD_W=17 -G INPUT_FRAC_W=17 -G EXACT=0 -G RANGE=0 -F rtl/opah_shaper.f saturation_harness.sv
range_section0: read_slang --top saturation_harness -G DATA_W=4 -G COEF_W=6 -G COEF_FRAC=3 -G GUARD_W=1 -G INPUT_FRAC_W=0 -G EXACT=0 -G RANGE=1 -F rtl/opah_shaper.f saturation_harness.sv
range_later: read_slang --top saturation_harness -G DATA_W=4 -G COEF_W=6 -G COEF_FRAC=3 -G GUARD_W=1 -G INPUT_FRAC_W=1 -G EXACT=0 -G RANGE=1 -F rtl/opah_shaper.f saturation_harness.sv
range_default_section0: read_slang --top saturation_harness -G DATA_W=16 -G COEF_W=27 -G COEF_FRAC=24 -G GUARD_W=17 -G INPUT_FRAC_W=0 -G EXACT=0 -G RANGE=1 -F rtl/opah_shaper.f saturation_harness.sv
range_default_later: read_slang --top saturation_harness -G DATA_W=16 -G COEF_W=27 -G COEF_FRAC=24 -G GUARD_W=17 -G INPUT_FRAC_W=17 -G EXACT=0 -G RANGE=1 -F rtl/opah_shaper.f saturation_harness.sv
exact_section0: read_slang --top saturation_harness -G DATA_W=4 -G COEF_W=4 -G COEF_FRAC=2 -G GUARD_W=1 -G INPUT_FRAC_W=0 -G EXACT=1 -G RANGE=1 -F rtl/opah_shaper.f saturation_harness.sv
exact_later: read_slang --top saturation_harness -G DATA_W=4 -G COEF_W=4 -G COEF_FRAC=2 -G GUARD_W=1 -G INPUT_FRAC_W=1 -G EXACT=1 -G RANGE=1 -F rtl/opah_shaper.f saturation_harness.sv
prep -top saturation_harness

[files]
rtl rtl
formal/shaper/saturation_harness.sv
