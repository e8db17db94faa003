`verilator_config
// Lint waivers of the pile-up rejector's RTL for Verilator. Each waiver names the file and the
// constant it covers and carries its reason on the line above it.

// DECISION_LAT states the constant L of the decision latency for the benches, checkers and
// proofs; the RTL builds that depth from its units and does not read the constant.
lint_off -rule UNUSEDPARAM -file "*/opah_pileup_pkg.sv" -match "*DECISION_LAT*"
