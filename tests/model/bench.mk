# Placeholder until the model bench lands: it fails, as a check that cannot run must.
test-model:
	@echo "test-model: bench not written yet" >&2; exit 1
