// opah_baseline_binds: binds the baseline restorer's checkers by module: the top's into every
// opah_baseline, the gate's, the admission line's and the window's into every instance of their
// units. The RAM wrapper's checker has its own bind file.

bind opah_baseline opah_baseline_checker #(
    .DATA_W       (DATA_W),
    .AVG_LOG2_MAX (AVG_LOG2_MAX),
    .PRE_GUARD_MAX(PRE_GUARD_MAX),
    .HOLD_MAX     (HOLD_MAX)
) u_baseline_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_data       (in_data),
    .in_valid      (in_valid),
    .in_trig       (in_trig),
    .flush         (flush),
    .status_clear  (status_clear),
    .avg_log2      (avg_log2),
    .gate_threshold(gate_threshold),
    .gate_hold     (gate_hold),
    .pre_guard     (pre_guard),
    .out_data      (out_data),
    .out_valid     (out_valid),
    .out_sat       (out_sat),
    .out_trig      (out_trig),
    .out_admitted  (out_admitted),
    .restored_ok   (restored_ok),
    .baseline_valid(baseline_valid),
    .baseline_value(baseline_value),
    .sat_sticky    (sat_sticky),
    .config_error  (config_error),
    .restart_s1    (gate_window_restart_s1)
);

bind opah_baseline_gate opah_baseline_gate_checker #(
    .DATA_W      (DATA_W),
    .AVG_LOG2_MAX(AVG_LOG2_MAX),
    .HOLD_MAX    (HOLD_MAX),
    .SHUT_LIMIT  (SHUT_LIMIT)
) u_gate_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot_valid_s1  (input_gate_slot_s1.valid),
    .slot_trig_s1   (input_gate_slot_s1.trig),
    .slot_data_s1   (input_gate_slot_s1.data),
    .flush_s1       (input_all_flush_s1),
    .threshold      (settings_gate_threshold),
    .hold           (settings_gate_hold),
    .window_full    (window_gate_full),
    .window_baseline(window_gate_baseline),
    .withdraw_s1    (gate_guard_withdraw_s1),
    .admit_s1       (gate_guard_admit_s1),
    .restart_s1     (gate_window_restart_s1),
    .hold_q         (gate_hold_q),
    .trig_hold_q    (gate_trig_hold_q),
    .shut_count_q   (gate_shut_count_q)
);

bind opah_baseline_guard opah_baseline_guard_checker #(
    .DATA_W       (DATA_W),
    .PRE_GUARD_MAX(PRE_GUARD_MAX)
) u_guard_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .slot_valid_s1(input_guard_slot_s1.valid),
    .slot_trig_s1 (input_guard_slot_s1.trig),
    .slot_data_s1 (input_guard_slot_s1.data),
    .flush_s1     (input_all_flush_s1),
    .withdraw_s1  (gate_guard_withdraw_s1),
    .admit_s1     (gate_guard_admit_s1),
    .guard        (settings_guard_pre_guard),
    .s2_valid     (guard_all_slot_s2.valid),
    .s2_trig      (guard_all_slot_s2.trig),
    .s2_admit     (guard_all_slot_s2.admit),
    .s2_data      (guard_all_slot_s2.data),
    .line_valid_q (guard_valid_q),
    .line_admit_q (guard_admit_q)
);

bind opah_baseline_window opah_baseline_window_checker #(
    .DATA_W      (DATA_W),
    .AVG_LOG2_MAX(AVG_LOG2_MAX)
) u_window_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush_s1   (input_all_flush_s1),
    .restart_s1 (gate_window_restart_s1),
    .avg_log2   (settings_window_avg_log2),
    .admit_s2   (guard_window_admit_s2),
    .data_s2    (guard_window_data_s2),
    .full       (window_all_full),
    .sum        (window_all_sum),
    .baseline   (window_all_baseline),
    .ram_wr_en  (window_wr_en),
    .ram_wr_addr(window_wr_addr),
    .ram_wr_data(window_wr_data),
    .ram_rd_en  (window_rd_en),
    .ram_rd_addr(window_rd_addr)
);
