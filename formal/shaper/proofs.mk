# The shaper's proofs, <sby file>.<task> under formal/shaper/; formal-slow ones take minutes each.
shaper_FORMAL_PROOFS := latency.sections3 latency.sections1 \
  swap_biquad.section0 swap_biquad.later swap_shaper.sections3 swap_shaper.sections1 \
  saturation.clamp_section0 saturation.clamp_later saturation.range_section0 saturation.range_later \
  trigger_disc trigger_shaper \
  loader_commit.sections1 loader_commit.sections3 loader_commit.default1 loader_commit.default3 \
  loader_commit.cover_sections1 loader_commit.cover_sections3 \
  disc_arming.default disc_arming.small disc_arming.ports disc_arming.cover \
  arith.contract_4x4 arith.contract_4x6 arith.contract_5x6 arith.contract_6x6 arith.contract_7x7 \
  arith.mac_4x4
shaper_FORMAL_SLOW_PROOFS := saturation.range_default_section0 saturation.range_default_later \
  saturation.exact_section0 saturation.exact_later arith.contract_8x8
