opah_readout_pkg.sv
opah_reset_sync.sv
opah_sticky.sv
opah_sat_counter.sv
opah_timebase.sv
opah_ram_flop_array.sv
opah_ram_sky130_tiles.sv
opah_ram_1r1w.sv
opah_readout_input_stage.sv
opah_readout_settings.sv
opah_readout_writer.sv
opah_readout_window.sv
opah_readout_desc_fifo.sv
opah_readout_sequencer.sv
opah_readout.sv
