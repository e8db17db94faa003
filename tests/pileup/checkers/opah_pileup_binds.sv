// opah_pileup_binds: binds the pile-up rejector's checkers by module: the history checker into
// every opah_pileup (it reads internal nets by name), the unit checkers into every instance of
// their units, and the RAM wrapper's checker into every opah_ram_1r1w.
bind opah_pileup opah_pileup_history_checker #(
    .WINDOW_MAX(WINDOW_MAX)
) u_history_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .reset_all_rst_n(reset_all_rst_n),
    .flush          (flush),
    .status_clear_s1(input_all_slot_s1.status_clear),
    .error_s1       (settings_status_error_s1),
    .pre            (settings_inspect_pre),
    .post           (settings_all_post),
    .live_s2        (input_all_slot_s2.live),
    .restart_s2     (input_all_slot_s2.restart),
    .trig_s2        (input_all_slot_s2.trig),
    .tclear_s2      (input_all_slot_s2.tclear),
    .dead_s2        (inspect_line_record_s2.dead)
);

// The top's checker reads the pins only: the proofs' properties as concurrent SVA.
bind opah_pileup opah_pileup_checker #(
    .WINDOW_MAX (WINDOW_MAX),
    .HOLDOFF_MAX(HOLDOFF_MAX),
    .COUNT_W    (COUNT_W),
    .TIME_W     (TIME_W)
) u_pileup_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_trig        (in_trig),
    .veto           (veto),
    .flush          (flush),
    .counters_clear (counters_clear),
    .time_clear     (time_clear),
    .pre_window     (pre_window),
    .post_window    (post_window),
    .veto_holdoff   (veto_holdoff),
    .decision_valid (decision_valid),
    .decision_pileup(decision_pileup),
    .decision_vetoed(decision_vetoed),
    .decision_stamp (decision_stamp),
    .real_time      (real_time),
    .live_time      (live_time),
    .trig_count     (trig_count),
    .accepted_count (accepted_count),
    .pileup_count   (pileup_count),
    .vetoed_count   (vetoed_count),
    .config_error   (config_error)
);

bind opah_pileup_settings opah_pileup_settings_checker #(
    .WINDOW_MAX (WINDOW_MAX),
    .HOLDOFF_MAX(HOLDOFF_MAX)
) u_settings_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .capture_s1     (input_settings_capture_s1),
    .pre_window     (pre_window),
    .post_window    (post_window),
    .veto_holdoff   (veto_holdoff),
    .pre            (settings_inspect_pre),
    .post           (settings_all_post),
    .holdoff        (settings_inspect_holdoff),
    .error_s1       (settings_status_error_s1),
    .pre_pins_s1    (settings_pre_pins_s1),
    .post_pins_s1   (settings_post_pins_s1),
    .holdoff_pins_s1(settings_holdoff_pins_s1)
);

bind opah_pileup_inspect opah_pileup_inspect_checker #(
    .WINDOW_MAX (WINDOW_MAX),
    .HOLDOFF_MAX(HOLDOFF_MAX)
) u_inspect_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .live_s2   (input_inspect_live_s2),
    .restart_s2(input_inspect_restart_s2),
    .trig_s2   (input_inspect_trig_s2),
    .veto_s2   (input_inspect_veto_s2),
    .tclear_s2 (input_inspect_tclear_s2),
    .pre       (settings_inspect_pre),
    .post      (settings_all_post),
    .holdoff   (settings_inspect_holdoff),
    .write_s2  (inspect_line_write_s2),
    .record_s2 (inspect_line_record_s2),
    .post_s2   (inspect_decide_post_s2),
    .alive_s2  (inspect_counters_alive_s2),
    .age_q     (inspect_age_q),
    .holdoff_q (inspect_holdoff_q)
);

bind opah_pileup_line opah_pileup_line_checker #(
    .WINDOW_MAX(WINDOW_MAX)
) u_line_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .write_s2    (inspect_line_write_s2),
    .record_s2   (inspect_line_record_s2),
    .post        (settings_all_post),
    .record_s3   (line_decide_record_s3),
    .write_addr_q(line_write_addr_q),
    .read_en_s2  (line_read_en_s2),
    .read_addr_s2(line_read_addr_s2)
);

bind opah_pileup_decide opah_pileup_decide_checker #(
    .WINDOW_MAX(WINDOW_MAX),
    .TIME_W    (TIME_W)
) u_decide_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .record_s3      (line_decide_record_s3),
    .post_s2        (inspect_decide_post_s2),
    .restart_s2     (input_decide_restart_s2),
    .stamp_s2       (input_decide_stamp_s2),
    .post           (settings_all_post),
    .decision_valid (decision_valid),
    .decision_pileup(decision_pileup),
    .decision_vetoed(decision_vetoed),
    .decision_stamp (decision_stamp),
    .valid_s3       (decide_counters_valid_s3),
    .pileup_s3      (decide_counters_pileup_s3),
    .vetoed_s3      (decide_counters_vetoed_s3),
    .post_s3        (decide_post_s3),
    .started_q      (decide_started_q),
    .blank_q        (decide_blank_q),
    .count_q        (decide_stamp_q)
);

bind opah_pileup_counters opah_pileup_counters_checker #(
    .COUNT_W(COUNT_W)
) u_counters_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear_s2      (input_counters_clear_s2),
    .live_s2       (input_counters_live_s2),
    .alive_s2      (inspect_counters_alive_s2),
    .valid_s3      (decide_counters_valid_s3),
    .pileup_s3     (decide_counters_pileup_s3),
    .vetoed_s3     (decide_counters_vetoed_s3),
    .real_time     (real_time),
    .live_time     (live_time),
    .trig_count    (trig_count),
    .accepted_count(accepted_count),
    .pileup_count  (pileup_count),
    .vetoed_count  (vetoed_count)
);

bind opah_ram_1r1w opah_ram_1r1w_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_1r1w_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
);
