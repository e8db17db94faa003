# Every event read has exactly the words its header announces, on opah_readout, pins only.
# ring8: BUF_SAMPLES 8, MAX_EVENT 4, PRE_MAX 1, POST_MAX 2, DESC_DEPTH 2, DATA_W 2, TIME_W 33;
# abc pdr without the lemmas.
# ring16: BUF_SAMPLES 16, MAX_EVENT 8, PRE_MAX 3, POST_MAX 4, DESC_DEPTH 4, DATA_W 2, TIME_W 33;
# k-induction with the harness's lemmas. ring16_pdr: the same, abc pdr, no lemmas.
# reduced: the specification's reduced set (DATA_W 8, BUF_SAMPLES 64, PRE_MAX 7, POST_MAX 15,
# MAX_EVENT 32, DESC_DEPTH 4, COUNT_W 4), TIME_W 48; as ring16.
# cover8: the ring8 parameters, the cover statements reached.
[tasks]
ring8 prove
ring16 prove
ring16_pdr prove
reduced prove
cover8 cover

[options]
prove: mode prove
ring16: depth 1
reduced: depth 1
cover8: mode cover
cover8: depth 30
timeout 600
ring16_pdr: timeout 1100

[engines]
ring8: abc pdr
ring16_pdr: abc pdr
ring16: smtbmc bitwuzla
reduced: smtbmc bitwuzla
cover8: smtbmc yices

[script]
ring8: read_slang --top word_count_harness -G BUF_SAMPLES=8 -G MAX_EVENT=4 -G PRE_MAX=1 -G POST_MAX=2 -G DESC_DEPTH=2 -G DATA_W=2 -G TIME_W=33 -G LEMMAS=0 -F rtl/opah_readout.f word_count_harness.sv
cover8: read_slang --top word_count_harness -G BUF_SAMPLES=8 -G MAX_EVENT=4 -G PRE_MAX=1 -G POST_MAX=2 -G DESC_DEPTH=2 -G DATA_W=2 -G TIME_W=33 -G LEMMAS=0 -F rtl/opah_readout.f word_count_harness.sv
ring16: read_slang --top word_count_harness -G BUF_SAMPLES=16 -G MAX_EVENT=8 -G PRE_MAX=3 -G POST_MAX=4 -G DESC_DEPTH=4 -G DATA_W=2 -G TIME_W=33 -F rtl/opah_readout.f word_count_harness.sv
ring16_pdr: read_slang --top word_count_harness -G BUF_SAMPLES=16 -G MAX_EVENT=8 -G PRE_MAX=3 -G POST_MAX=4 -G DESC_DEPTH=4 -G DATA_W=2 -G TIME_W=33 -G LEMMAS=0 -F rtl/opah_readout.f word_count_harness.sv
reduced: read_slang --top word_count_harness -G DATA_W=8 -G BUF_SAMPLES=64 -G PRE_MAX=7 -G POST_MAX=15 -G MAX_EVENT=32 -G DESC_DEPTH=4 -G COUNT_W=4 -G TIME_W=48 -F rtl/opah_readout.f word_count_harness.sv
prep -top word_count_harness

[files]
rtl rtl
formal/readout/word_count_harness.sv
