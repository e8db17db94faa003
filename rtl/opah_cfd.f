opah_pkg.sv
opah_cfd_pkg.sv
opah_reset_sync.sv
opah_sticky.sv
opah_sat_counter.sv
opah_timebase.sv
opah_booth_pp.sv
opah_csa_3to2.sv
opah_csa_tree.sv
opah_cfd_input_stage.sv
opah_cfd_settings.sv
opah_cfd_delay.sv
opah_cfd_signal.sv
opah_cfd_arming.sv
opah_cfd_divider.sv
opah_cfd_event.sv
opah_cfd.sv
