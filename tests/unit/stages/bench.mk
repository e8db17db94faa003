# Placeholder until the stages bench lands: it fails, as a check that cannot run must.
test-stages:
	@echo "test-stages: bench not written yet" >&2; exit 1
