`verilator_config
// Lint waivers of the RTL for Verilator. Each waiver names the file and line range it covers and
// carries its reason on the line above it. None are needed so far.
