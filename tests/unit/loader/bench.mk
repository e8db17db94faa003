# Placeholder until the loader bench lands: it fails, as a check that cannot run must.
test-loader:
	@echo "test-loader: bench not written yet" >&2; exit 1
