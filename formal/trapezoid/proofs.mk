# The trapezoidal filter's proofs, as <sby file>.<task> under formal/trapezoid/ (see its README.md);
# the formal-slow one takes minutes.
trapezoid_FORMAL_PROOFS := latency.reduced latency.tiny \
  energy.reduced energy.small energy.tiny energy.cover_small \
  scale.trap_reduced scale.energy_reduced scale.energy_widest scale.trap_tiny scale.energy_tiny \
  scale.trap_default scale.energy_default \
  delay_pointer.d4 delay_pointer.d3 delay_pointer.d2 delay_pointer.d1 delay_pointer.d8 \
  delay_pointer.d8_wide delay_pointer.d16 delay_pointer.pointer_d16 \
  delay_pointer.induct_d4 delay_pointer.induct_d16_wide \
  delay_pointer.cover_d4 delay_pointer.cover_d3
trapezoid_FORMAL_SLOW_PROOFS := delay_pointer.d16_wide
