# The pile-up rejector's proofs, as <sby file>.<task> under formal/pileup/ (see its README.md);
# formal-slow ones take minutes each.
pileup_FORMAL_PROOFS := decision.reduced decision.odd decision.small_pdr decision.cover \
  counters.reduced counters.odd counters.small_pdr
pileup_FORMAL_SLOW_PROOFS :=
