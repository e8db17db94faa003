`verilator_config
// Lint waivers of the readout block's RTL for Verilator. Each waiver names the file and line range
// it covers and carries its reason on the line above it.

// COUNT_W_DEFAULT is used only as opah_readout's default for COUNT_W; the lint run at the reduced
// parameters overrides that default, so Verilator sees the package constant unused there.
lint_off -rule UNUSEDPARAM -file "*/opah_readout_pkg.sv" -match "*COUNT_W_DEFAULT*"
