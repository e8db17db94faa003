opah_pkg.sv
opah_reset_sync.sv
opah_sticky.sv
opah_input_stage.sv
opah_coef_loader.sv
opah_booth_pp.sv
opah_csa_3to2.sv
opah_csa_tree.sv
opah_biquad.sv
opah_output_stage.sv
opah_trigger_disc.sv
opah_shaper.sv
