# The baseline restorer's proofs, as <sby file>.<task> under formal/baseline/ (see its README.md).
baseline_FORMAL_PROOFS := \
  saturation.reduced saturation.default saturation.tiny saturation.wide_frac \
  running_sum.reduced running_sum.a2 running_sum.a1 \
  latency.reduced latency.tiny latency.wide latency.cover_tiny \
  restored_ok.reduced restored_ok.tiny restored_ok.wide restored_ok.cover_tiny \
  shut_bound.reduced shut_bound.limit5 shut_bound.small \
  shut_bound.cover_reduced shut_bound.cover_limit5 shut_bound.cover_small
baseline_FORMAL_SLOW_PROOFS := running_sum.a4
