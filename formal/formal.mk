# Placeholder until the proofs land: it fails, as a check that cannot run must.
formal:
	@echo "formal: proofs not written yet" >&2; exit 1
