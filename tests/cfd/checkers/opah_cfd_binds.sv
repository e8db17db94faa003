// opah_cfd_binds: binds the constant-fraction discriminator's checkers by module: the top's into
// every opah_cfd (it reads internal nets by name), the arming unit's and the divider's into every
// instance of their units.
bind opah_cfd opah_cfd_checker #(
    .DATA_W    (DATA_W),
    .DELAY_MAX (DELAY_MAX),
    .FRACTION_W(FRACTION_W),
    .FINE_W    (FINE_W),
    .WINDOW_MAX(WINDOW_MAX),
    .MISSED_W  (MISSED_W),
    .TIME_W    (TIME_W)
) u_cfd_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .reset_all_rst_n(reset_all_rst_n),
    .in_valid       (in_valid),
    .flush          (flush),
    .time_clear     (time_clear),
    .cfd_trig       (cfd_trig),
    .time_valid     (time_valid),
    .time_coarse    (time_coarse),
    .time_fine      (time_fine),
    .time_gap       (time_gap),
    .cfd_missed     (cfd_missed),
    .missed_count   (missed_count),
    .config_error   (config_error),
    .time_now       (time_input_stamp_s0),
    .flush_s1       (input_all_slot_s1.flush),
    .clear_s1       (input_all_slot_s1.clear),
    .valid_s2       (input_all_slot_s2.valid),
    .flush_s2       (input_all_slot_s2.flush),
    .clear_s2       (input_all_slot_s2.clear),
    .data_s2        (input_all_slot_s2.data),
    .stamp_s2       (input_all_slot_s2.stamp),
    .delay_zero_s1  (u_settings.settings_delay_zero_s1),
    .delay_over_s1  (u_settings.settings_delay_over_s1),
    .window_zero_s1 (u_settings.settings_window_zero_s1),
    .window_over_s1 (u_settings.settings_window_over_s1),
    .config_error_s1(settings_status_error_s1),
    .delay_tap      (settings_delay_tap),
    .fraction       (settings_signal_fraction),
    .negative       (settings_signal_negative),
    .threshold      (settings_arming_threshold),
    .level          (settings_arming_level),
    .window         (settings_arming_window),
    .delay_entries  (u_delay.delay_entries_q),
    .sample_s2      (signal_all_sample_s2),
    .c_s2           (signal_arming_c_s2),
    .crossing_s2    (arming_all_crossing_s2),
    .missed_s2      (arming_status_missed_s2)
);

bind opah_cfd_arming opah_cfd_arming_checker #(
    .DATA_W    (DATA_W),
    .FRACTION_W(FRACTION_W),
    .WINDOW_MAX(WINDOW_MAX)
) u_arming_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid_s2    (input_arming_valid_s2),
    .flush_s2    (input_arming_flush_s2),
    .sample_s2   (signal_all_sample_s2),
    .c_s2        (signal_arming_c_s2),
    .threshold   (settings_arming_threshold),
    .level       (settings_arming_level),
    .window      (settings_arming_window),
    .crossing_s2 (arming_all_crossing_s2),
    .divider_a_s2(arming_divider_a_s2),
    .exact_s2    (arming_event_exact_s2),
    .missed_s2   (arming_status_missed_s2),
    .cfd_trig    (cfd_trig),
    .state_q     (arming_state_q),
    .count_q     (arming_count_q),
    .c_prev_q    (arming_c_prev_q)
);

bind opah_cfd_divider opah_cfd_divider_checker #(
    .C_W   (C_W),
    .FINE_W(FINE_W)
) u_divider_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (arming_divider_start_s2),
    .a             (arming_divider_a_s2),
    .c_now         (signal_divider_c_s2),
    .quotient_valid(divider_quotient_valid),
    .quotient      (divider_quotient)
);
