# out_valid, out_data and out_last hold until the word is taken, on opah_readout, pins only.
# ring8: BUF_SAMPLES 8, MAX_EVENT 4, PRE_MAX 1, POST_MAX 2, DESC_DEPTH 2, DATA_W 2, TIME_W 33;
# abc pdr.
# reduced: the specification's reduced set (DATA_W 8, BUF_SAMPLES 64, PRE_MAX 7, POST_MAX 15,
# MAX_EVENT 32, DESC_DEPTH 4, COUNT_W 4), TIME_W 48; k-induction (the property is 1-inductive
# on the output queue's registers).
[tasks]
ring8
reduced

[options]
mode prove
reduced: depth 3
timeout 600

[engines]
ring8: abc pdr
reduced: smtbmc yices

[script]
ring8: read_slang --top out_hold_harness -G BUF_SAMPLES=8 -G MAX_EVENT=4 -G PRE_MAX=1 -G POST_MAX=2 -G DESC_DEPTH=2 -G DATA_W=2 -G TIME_W=33 -F rtl/opah_readout.f out_hold_harness.sv
reduced: read_slang --top out_hold_harness -G DATA_W=8 -G BUF_SAMPLES=64 -G PRE_MAX=7 -G POST_MAX=15 -G MAX_EVENT=32 -G DESC_DEPTH=4 -G COUNT_W=4 -G TIME_W=48 -F rtl/opah_readout.f out_hold_harness.sv
prep -top out_hold_harness

[files]
rtl rtl
formal/readout/out_hold_harness.sv
