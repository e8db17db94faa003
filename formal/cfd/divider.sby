# The divider's quotient is the integer quotient, on opah_cfd_divider alone, for every legal pair
# (a > 0 >= c(n)) entering in any clock; also its fixed latency, the hold between divisions and
# reset. k-induction.
# c13f4: C_W 13, FINE_W 4 (the reduced set's widths), pins only; the reference is restoring
# division (compare, subtract) of the pair the harness kept; smtbmc bitwuzla, depth FINE_W + 3:
# every quotient the induction step sees entered within it, and the base case reaches the first
# quotient after reset.
# c13f4_div: as c13f4, the reference by Yosys's division operator `/`.
# staged_c13f4, staged_c13f10, staged_c25f10 (C_W 25, FINE_W 10: the defaults): the reference is
# the harness's own pipelined restoring division, stage by stage beside the block's, with lemmas
# that read the block's stage registers by name; smtbmc yices, depth 5 (the lemmas are
# 1-inductive; the base case reaches stage 2's register after reset).
[tasks]
c13f4
c13f4_div
staged_c13f4
staged_c13f10
staged_c25f10

[options]
mode prove
c13f4: depth 7
c13f4_div: depth 7
staged_c13f4: depth 5
staged_c13f10: depth 5
staged_c25f10: depth 5
timeout 600

[engines]
c13f4: smtbmc bitwuzla
c13f4_div: smtbmc bitwuzla
staged_c13f4: smtbmc yices
staged_c13f10: smtbmc yices
staged_c25f10: smtbmc yices

[script]
c13f4: read_slang --top divider_harness -G C_W=13 -G FINE_W=4 -F rtl/opah_cfd.f divider_harness.sv
c13f4_div: read_slang --top divider_harness -G C_W=13 -G FINE_W=4 -G USE_DIVIDE=1 -F rtl/opah_cfd.f divider_harness.sv
staged_c13f4: read_slang --top divider_harness -G C_W=13 -G FINE_W=4 -G STAGE_LEMMAS=1 -F rtl/opah_cfd.f divider_harness.sv
staged_c13f10: read_slang --top divider_harness -G C_W=13 -G FINE_W=10 -G STAGE_LEMMAS=1 -F rtl/opah_cfd.f divider_harness.sv
staged_c25f10: read_slang --top divider_harness -G C_W=25 -G FINE_W=10 -G STAGE_LEMMAS=1 -F rtl/opah_cfd.f divider_harness.sv
prep -top divider_harness

[files]
rtl rtl
formal/cfd/divider_harness.sv
