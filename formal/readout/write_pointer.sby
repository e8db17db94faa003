# The write pointer never enters an unread event, on opah_readout at a small ring.
# ring8: BUF_SAMPLES 8, MAX_EVENT 4, PRE_MAX 1, POST_MAX 2, DESC_DEPTH 2, DATA_W 2, TIME_W 33;
# k-induction with the harness's lemmas (1-inductive).
# ring16: BUF_SAMPLES 16, MAX_EVENT 8, PRE_MAX 3, POST_MAX 4, DESC_DEPTH 4, otherwise as ring8.
# ring8_pdr: the ring8 parameters, abc pdr without the lemmas.
[tasks]
ring8 prove
ring16 prove
ring8_pdr prove
cover8 cover

[options]
prove: mode prove
cover8: mode cover
cover8: depth 24
ring8: depth 1
ring16: depth 1
timeout 600
ring8_pdr: timeout 1100

[engines]
cover8: smtbmc yices
ring8: smtbmc bitwuzla
ring16: smtbmc bitwuzla
ring8_pdr: abc pdr

[script]
ring8: read_slang --top write_pointer_harness -G BUF_SAMPLES=8 -G MAX_EVENT=4 -G PRE_MAX=1 -G POST_MAX=2 -G DESC_DEPTH=2 -G DATA_W=2 -G TIME_W=33 -F rtl/opah_readout.f write_pointer_harness.sv
cover8: read_slang --top write_pointer_harness -G BUF_SAMPLES=8 -G MAX_EVENT=4 -G PRE_MAX=1 -G POST_MAX=2 -G DESC_DEPTH=2 -G DATA_W=2 -G TIME_W=33 -G LEMMAS=0 -F rtl/opah_readout.f write_pointer_harness.sv
ring16: read_slang --top write_pointer_harness -G BUF_SAMPLES=16 -G MAX_EVENT=8 -G PRE_MAX=3 -G POST_MAX=4 -G DESC_DEPTH=4 -G DATA_W=2 -G TIME_W=33 -F rtl/opah_readout.f write_pointer_harness.sv
ring8_pdr: read_slang --top write_pointer_harness -G BUF_SAMPLES=8 -G MAX_EVENT=4 -G PRE_MAX=1 -G POST_MAX=2 -G DESC_DEPTH=2 -G DATA_W=2 -G TIME_W=33 -G LEMMAS=0 -F rtl/opah_readout.f write_pointer_harness.sv
prep -top write_pointer_harness

[files]
rtl rtl
formal/readout/write_pointer_harness.sv
