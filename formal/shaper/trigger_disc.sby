# The trigger is one clock and silent during reset, on opah_trigger_disc at the default DATA_W 16.
[options]
mode prove
depth 4
timeout 240

[engines]
smtbmc yices

[script]
read_slang --top trigger_disc_harness -G DATA_W=16 -F rtl/opah_shaper.f trigger_disc_harness.sv
prep -top trigger_disc_harness

[files]
rtl rtl
formal/shaper/trigger_disc_harness.sv
