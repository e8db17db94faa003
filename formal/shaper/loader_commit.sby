# The loader's commit check, coef_error, coef_busy and shadow chain, on opah_coef_loader.
# sections1, sections3: COEF_W 6 (FRAME_BITS 30, 90), ports only, abc pdr.
# default1, default3: the default COEF_W 27 (FRAME_BITS 135, 405), k-induction with the harness's
# lemmas on the unit's counter and bad mark. cover_*: the stopped count and the other cases reached.
[tasks]
sections1 prove
sections3 prove
default1 prove
default3 prove
cover_sections1 cover
cover_sections3 cover

[options]
prove: mode prove
cover: mode cover
default1: depth 4
default3: depth 6
cover_sections1: depth 36
cover_sections3: depth 96
timeout 600

[engines]
sections1: abc pdr
sections3: abc pdr
default1: smtbmc yices
default3: smtbmc yices
cover: smtbmc yices

[script]
sections1: read_slang --top loader_commit_harness -G SECTIONS=1 -G COEF_W=6 -G COEF_FRAC=3 -F rtl/opah_shaper.f loader_commit_harness.sv
cover_sections1: read_slang --top loader_commit_harness -G SECTIONS=1 -G COEF_W=6 -G COEF_FRAC=3 -F rtl/opah_shaper.f loader_commit_harness.sv
sections3: read_slang --top loader_commit_harness -G SECTIONS=3 -G COEF_W=6 -G COEF_FRAC=3 -F rtl/opah_shaper.f loader_commit_harness.sv
cover_sections3: read_slang --top loader_commit_harness -G SECTIONS=3 -G COEF_W=6 -G COEF_FRAC=3 -F rtl/opah_shaper.f loader_commit_harness.sv
default1: read_slang --top loader_commit_harness -G SECTIONS=1 -G COEF_W=27 -G COEF_FRAC=24 -G LEMMAS=1 -F rtl/opah_shaper.f loader_commit_harness.sv
default3: read_slang --top loader_commit_harness -G SECTIONS=3 -G COEF_W=27 -G COEF_FRAC=24 -G LEMMAS=1 -F rtl/opah_shaper.f loader_commit_harness.sv
prep -top loader_commit_harness

[files]
rtl rtl
formal/shaper/loader_commit_harness.sv
