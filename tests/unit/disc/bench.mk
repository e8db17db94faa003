# Placeholder until the disc bench lands: it fails, as a check that cannot run must.
test-disc:
	@echo "test-disc: bench not written yet" >&2; exit 1
