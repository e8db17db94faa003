opah_pileup_pkg.sv
opah_reset_sync.sv
opah_sticky.sv
opah_sat_counter.sv
opah_timebase.sv
opah_ram_flop_array.sv
opah_ram_sky130_tiles.sv
opah_ram_1r1w.sv
opah_pileup_input_stage.sv
opah_pileup_settings.sv
opah_pileup_inspect.sv
opah_pileup_line.sv
opah_pileup_decide.sv
opah_pileup_counters.sv
opah_pileup.sv
