# Placeholder until the flow settings land: it fails, as a check that cannot run must.
synth pnr:
	@echo "$@: flow settings not written yet" >&2; exit 1
