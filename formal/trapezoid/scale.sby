# Output scaling of opah_trapezoid_scale: clamped round-half-up for every S word and every value
# of the shift port (beyond SHIFT_MAX too), against 128-bit arithmetic. k-induction, depth 3.
# trap_reduced, energy_reduced: the reduced set's scales (S_W 25, FRAC 4, SHIFT_W 5, OUT_W 8 and
# 12); energy_widest: OUT_W 21 = S_W - DECAY_FRAC, the widest energy; trap_tiny, energy_tiny: the
# smallest set (S_W 6, FRAC 0, SHIFT_W 3, OUT_W 4 and 2): T = 0, no rounding constant;
# trap_default, energy_default: the default set (S_W 50, FRAC 8, SHIFT_W 6, OUT_W 16 and 24).
[tasks]
trap_reduced
energy_reduced
energy_widest
trap_tiny
energy_tiny
trap_default
energy_default

[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
trap_reduced: read_slang --top scale_harness -G WORD_W=25 -G OUT_W=8 -G FRAC=4 -G SHIFT_W=5 -F rtl/opah_trapezoid.f scale_harness.sv
energy_reduced: read_slang --top scale_harness -G WORD_W=25 -G OUT_W=12 -G FRAC=4 -G SHIFT_W=5 -F rtl/opah_trapezoid.f scale_harness.sv
energy_widest: read_slang --top scale_harness -G WORD_W=25 -G OUT_W=21 -G FRAC=4 -G SHIFT_W=5 -F rtl/opah_trapezoid.f scale_harness.sv
trap_tiny: read_slang --top scale_harness -G WORD_W=6 -G OUT_W=4 -G FRAC=0 -G SHIFT_W=3 -F rtl/opah_trapezoid.f scale_harness.sv
energy_tiny: read_slang --top scale_harness -G WORD_W=6 -G OUT_W=2 -G FRAC=0 -G SHIFT_W=3 -F rtl/opah_trapezoid.f scale_harness.sv
trap_default: read_slang --top scale_harness -G WORD_W=50 -G OUT_W=16 -G FRAC=8 -G SHIFT_W=6 -F rtl/opah_trapezoid.f scale_harness.sv
energy_default: read_slang --top scale_harness -G WORD_W=50 -G OUT_W=24 -G FRAC=8 -G SHIFT_W=6 -F rtl/opah_trapezoid.f scale_harness.sv
prep -top scale_harness

[files]
rtl rtl
formal/trapezoid/scale_harness.sv
