# The shaper's proofs, <sby file>.<task> under formal/shaper/; formal-slow ones take minutes each.
shaper_FORMAL_PROOFS := latency.sections3 latency.sections1 \
  swap_biquad.section0 swap_biquad.later swap_shaper.sections3 swap_shaper.sections1 \
  saturation.clamp_section0 saturation.clamp_later saturation.range_section0 saturation.range_later \
  trigger_disc trigger_shaper \
  arith.contract_4x4 arith.contract_4x6 arith.contract_5x6 arith.contract_6x6 arith.contract_7x7 \
  arith.mac_4x4
shaper_FORMAL_SLOW_PROOFS := saturation.range_default_section0 saturation.range_default_later \
  saturation.exact_section0 saturation.exact_later arith.contract_8x8
