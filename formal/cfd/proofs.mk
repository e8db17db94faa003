# The constant-fraction discriminator's proofs, as <sby file>.<task> under formal/cfd/ (see its
# README.md); formal-slow ones take minutes each.
cfd_FORMAL_PROOFS := trig.reduced trig.reduced_pdr trig.cover \
  event.reduced event.fine event.time8_pdr event.cover \
  divider.c13f4 divider.c13f4_div divider.staged_c13f4 divider.staged_c13f10 divider.staged_c25f10 \
  timebase.w48 timebase.w4 timebase.cover_w4
cfd_FORMAL_SLOW_PROOFS :=
