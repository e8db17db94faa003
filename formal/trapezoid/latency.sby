# Fixed latency of opah_trapezoid in pin terms, with the reset and flush exceptions; energy_valid
# only with trap_valid; the held outputs hold; every output is 0 in reset and the three cycles
# after; the sticky flags from the pins. k-induction, depth 8. reduced: the Makefile's reduced set
# (DATA_W 8, RISE_MAX 8, FLAT_MAX 8, DECAY_W 12, DECAY_FRAC 4, ENERGY_W 12, PEAK_MAX 31); tiny:
# DATA_W 4, RISE_MAX 1, FLAT_MAX 0, DECAY_W 1, DECAY_FRAC 0, ENERGY_W 2, PEAK_MAX 0 (delay lines
# of depth 2).
[tasks]
reduced
tiny

[options]
mode prove
depth 8
timeout 300

[engines]
smtbmc yices

[script]
reduced: read_slang --top latency_harness -G DATA_W=8 -G RISE_MAX=8 -G FLAT_MAX=8 -G DECAY_W=12 -G DECAY_FRAC=4 -G ENERGY_W=12 -G PEAK_MAX=31 -F rtl/opah_trapezoid.f latency_harness.sv
tiny: read_slang --top latency_harness -G DATA_W=4 -G RISE_MAX=1 -G FLAT_MAX=0 -G DECAY_W=1 -G DECAY_FRAC=0 -G ENERGY_W=2 -G PEAK_MAX=0 -F rtl/opah_trapezoid.f latency_harness.sv
prep -top latency_harness

[files]
rtl rtl
formal/trapezoid/latency_harness.sv
