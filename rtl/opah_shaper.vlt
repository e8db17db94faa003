`verilator_config
// Verilator lint waivers for the RTL. Each waiver names the file and line range it covers and
// carries its reason on the line above it. None are needed so far.
