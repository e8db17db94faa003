# Energy events of opah_trapezoid in pin terms: one per captured trigger, with the trap_valid of
# the sample peak_delay valid samples later, none else; its pile-up flag. abc pdr, complete.
# reduced: the Makefile's reduced set (DATA_W 8, RISE_MAX 8, FLAT_MAX 8, DECAY_W 12,
# DECAY_FRAC 4, ENERGY_W 12, PEAK_MAX 31); small: as reduced with PEAK_MAX 5 (a pin value above
# the maximum that is not a power of two less one); tiny: DATA_W 4, RISE_MAX 1, FLAT_MAX 0,
# DECAY_W 1, DECAY_FRAC 0, ENERGY_W 2, PEAK_MAX 2. cover_small: the small set, every cover point
# reached within 24 steps (smtbmc).
[tasks]
reduced proof
small proof
tiny proof
cover_small cover

[options]
proof: mode prove
cover: mode cover
cover: depth 24
timeout 300

[engines]
proof: abc pdr
cover: smtbmc yices

[script]
reduced: read_slang --top energy_harness -G DATA_W=8 -G RISE_MAX=8 -G FLAT_MAX=8 -G DECAY_W=12 -G DECAY_FRAC=4 -G ENERGY_W=12 -G PEAK_MAX=31 -F rtl/opah_trapezoid.f energy_harness.sv
small: read_slang --top energy_harness -G DATA_W=8 -G RISE_MAX=8 -G FLAT_MAX=8 -G DECAY_W=12 -G DECAY_FRAC=4 -G ENERGY_W=12 -G PEAK_MAX=5 -F rtl/opah_trapezoid.f energy_harness.sv
tiny: read_slang --top energy_harness -G DATA_W=4 -G RISE_MAX=1 -G FLAT_MAX=0 -G DECAY_W=1 -G DECAY_FRAC=0 -G ENERGY_W=2 -G PEAK_MAX=2 -F rtl/opah_trapezoid.f energy_harness.sv
cover_small: read_slang --top energy_harness -G DATA_W=8 -G RISE_MAX=8 -G FLAT_MAX=8 -G DECAY_W=12 -G DECAY_FRAC=4 -G ENERGY_W=12 -G PEAK_MAX=5 -F rtl/opah_trapezoid.f energy_harness.sv
prep -top energy_harness

[files]
rtl rtl
formal/trapezoid/energy_harness.sv
