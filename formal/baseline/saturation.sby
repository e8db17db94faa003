# Restored output of opah_baseline_restore: for every x, every S_W-bit baseline word and full flag,
# out_data the clamped round-half-up of x - b (x itself before the window is full), out_sat exactly
# when clamped, against 64-bit arithmetic in the harness; the other output registers as the
# specification's table. k-induction, depth 3. reduced: DATA_W 8, AVG_LOG2_MAX 3 (the Makefile's
# reduced set); default: DATA_W 16, AVG_LOG2_MAX 10; tiny: DATA_W 4, AVG_LOG2_MAX 1 (the rounding
# constant 2^0); wide_frac: DATA_W 4, AVG_LOG2_MAX 12 (the most fraction bits).
[tasks]
reduced
default
tiny
wide_frac

[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
reduced: read_slang --top saturation_harness -G DATA_W=8 -G AVG_LOG2_MAX=3 -F rtl/opah_baseline.f saturation_harness.sv
default: read_slang --top saturation_harness -G DATA_W=16 -G AVG_LOG2_MAX=10 -F rtl/opah_baseline.f saturation_harness.sv
tiny: read_slang --top saturation_harness -G DATA_W=4 -G AVG_LOG2_MAX=1 -F rtl/opah_baseline.f saturation_harness.sv
wide_frac: read_slang --top saturation_harness -G DATA_W=4 -G AVG_LOG2_MAX=12 -F rtl/opah_baseline.f saturation_harness.sv
prep -top saturation_harness

[files]
rtl rtl
formal/baseline/saturation_harness.sv
