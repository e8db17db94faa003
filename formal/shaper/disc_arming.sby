# When the discriminator fires and when it arms, on opah_trigger_disc.
# default, small: DATA_W 16 and 4, k-induction, the unit's armed flop read by name; depth 8, so
# that the base case reaches a re-arm and a pulse.
# ports: DATA_W 16, trig_pulse only against the harness's own armed flag, abc pdr.
# cover: DATA_W 4, a pulse, a re-arm, a re-arm level below the range, the saturated negation firing.
[tasks]
default prove
small prove
ports prove
cover cover

[options]
prove: mode prove
cover: mode cover
default: depth 8
small: depth 8
cover: depth 12
timeout 600

[engines]
default: smtbmc yices
small: smtbmc yices
ports: abc pdr
cover: smtbmc yices

[script]
default: read_slang --top disc_arming_harness -G DATA_W=16 -F rtl/opah_shaper.f disc_arming_harness.sv
small: read_slang --top disc_arming_harness -G DATA_W=4 -F rtl/opah_shaper.f disc_arming_harness.sv
ports: read_slang --top disc_arming_harness -G DATA_W=16 -G READ_ARMED=0 -F rtl/opah_shaper.f disc_arming_harness.sv
cover: read_slang --top disc_arming_harness -G DATA_W=4 -F rtl/opah_shaper.f disc_arming_harness.sv
prep -top disc_arming_harness

[files]
rtl rtl
formal/shaper/disc_arming_harness.sv
