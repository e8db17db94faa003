`verilator_config
// Lint waivers of the constant-fraction discriminator's RTL for Verilator. Each waiver names the
// file and line range it covers and carries its reason on the line above it.

// The block takes only booth_sign_const from the shaper's package; its other constants are the
// shaper's.
lint_off -rule UNUSEDPARAM -file "*/opah_pkg.sv" -match "*COEF_FRAC_DEFAULT*"
lint_off -rule UNUSEDPARAM -file "*/opah_pkg.sv" -match "*SECTIONS_DEFAULT*"
// TRIG_LATENCY states the crossing-to-cfd_trig latency for the benches, checkers and proofs; the
// RTL builds that depth from its units and does not read the constant.
lint_off -rule UNUSEDPARAM -file "*/opah_cfd_pkg.sv" -match "*TRIG_LATENCY*"
// MISSED_W_DEFAULT is used only as opah_cfd's default for MISSED_W; the lint run at the reduced
// parameters overrides that default, so Verilator sees the package constant unused there.
lint_off -rule UNUSEDPARAM -file "*/opah_cfd_pkg.sv" -match "*MISSED_W_DEFAULT*"
