# Placeholder until the arith bench lands: it fails, as a check that cannot run must.
test-arith:
	@echo "test-arith: bench not written yet" >&2; exit 1
