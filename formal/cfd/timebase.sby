# The time base counts by one and clears only on time_clear or reset, on opah_timebase alone.
# w48: TIME_W 48, k-induction at depth 4 (the property is 1-inductive: it speaks of the last
# clock's value; the depth lets the base case reach a clear and a count after reset).
# w4: TIME_W 4, abc pdr. cover_w4: TIME_W 4, a clear and a wrap from all ones to 0 are reached.
[tasks]
w48 prove
w4 prove
cover_w4 cover

[options]
prove: mode prove
cover: mode cover
w48: depth 4
cover: depth 24
timeout 300

[engines]
w48: smtbmc yices
w4: abc pdr
cover: smtbmc yices

[script]
w48: read_slang --top timebase_harness -G TIME_W=48 -F rtl/opah_cfd.f timebase_harness.sv
w4: read_slang --top timebase_harness -G TIME_W=4 -F rtl/opah_cfd.f timebase_harness.sv
cover_w4: read_slang --top timebase_harness -G TIME_W=4 -F rtl/opah_cfd.f timebase_harness.sv
prep -top timebase_harness

[files]
rtl rtl
formal/cfd/timebase_harness.sv
