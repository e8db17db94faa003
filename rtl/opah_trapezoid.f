opah_pkg.sv
opah_trapezoid_pkg.sv
opah_reset_sync.sv
opah_sticky.sv
opah_booth_pp.sv
opah_csa_3to2.sv
opah_csa_tree.sv
opah_ram_flop_array.sv
opah_ram_sky130_tiles.sv
opah_ram_1r1w.sv
opah_trapezoid_input_stage.sv
opah_trapezoid_settings.sv
opah_trapezoid_delay_line.sv
opah_trapezoid_comb.sv
opah_trapezoid_pz_mult.sv
opah_trapezoid_accum.sv
opah_trapezoid_scale.sv
opah_trapezoid_peak.sv
opah_trapezoid.sv
