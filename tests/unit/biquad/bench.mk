# Placeholder until the biquad bench lands: it fails, as a check that cannot run must.
test-biquad:
	@echo "test-biquad: bench not written yet" >&2; exit 1
