opah_baseline_pkg.sv
opah_reset_sync.sv
opah_sticky.sv
opah_ram_flop_array.sv
opah_ram_sky130_tiles.sv
opah_ram_1r1w.sv
opah_baseline_input_stage.sv
opah_baseline_settings.sv
opah_baseline_gate.sv
opah_baseline_guard.sv
opah_baseline_window.sv
opah_baseline_restore.sv
opah_baseline.sv
