`verilator_config
// Lint waivers of the baseline restorer's RTL for Verilator. Each waiver names the file and the
// constant it covers and carries its reason on the line above it.

// LATENCY_EXTRA states the pipeline depth beyond the admission line for the benches, checkers and
// proofs; the RTL builds that depth from its units and does not read the constant.
lint_off -rule UNUSEDPARAM -file "*/opah_baseline_pkg.sv" -match "*LATENCY_EXTRA*"
