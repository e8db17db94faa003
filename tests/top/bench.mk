# Placeholder until the top bench lands: it fails, as a check that cannot run must.
test-top:
	@echo "test-top: bench not written yet" >&2; exit 1
