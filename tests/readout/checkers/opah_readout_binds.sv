// opah_readout_binds: binds the readout block's checkers by module: the top's and the writer's into
// every opah_readout (they read internal nets by name), the descriptor FIFO's and the sequencer's
// into every instance of their units. The RAM wrapper's checker has its own bind file.
bind opah_readout opah_readout_checker #(
    .DATA_W   (DATA_W),
    .MAX_EVENT(MAX_EVENT),
    .COUNT_W  (COUNT_W),
    .TIME_W   (TIME_W),
    .PRE_MAX  (PRE_MAX),
    .POST_MAX (POST_MAX)
) u_readout_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .reset_all_rst_n   (reset_all_rst_n),
    .out_data          (out_data),
    .out_valid         (out_valid),
    .out_ready         (out_ready),
    .out_last          (out_last),
    .overflow          (overflow),
    .config_error      (config_error),
    .trig_orphan       (trig_orphan),
    .events_stored     (events_stored),
    .events_dropped    (events_dropped),
    .slot_valid_s1     (input_all_slot_s1.valid),
    .slot_trig_s1      (input_all_slot_s1.trig),
    .flush_s1          (input_all_flush_s1),
    .status_clear_s1   (input_status_clear_s1),
    .orphan_s1         (input_status_orphan_s1),
    .write_s1          (writer_window_write_s1),
    .fills_ring_s1     (writer_window_fills_ring_s1),
    .pre_len           (writer_window_pre_len),
    .setting_pre       (settings_all_pre),
    .setting_post      (settings_all_post),
    .fifo_full         (fifo_full),
    .fifo_empty        (fifo_empty),
    .window_open       (u_window.window_open_q),
    .window_opening    (u_window.window_opening),
    .window_cut        (u_window.window_cut),
    .window_end_reached(u_window.window_end_reached),
    .drop_s1           (window_status_drop_s1),
    .push_s1           (window_fifo_push_s1),
    .push_trig_count   (window_fifo_desc_s1.trig_count),
    .protect_valid     (seq_writer_protect_valid),
    .config_error_s1   (settings_status_error_s1),
    .pre_over_s1       (u_settings.settings_pre_over_s1),
    .post_over_s1      (u_settings.settings_post_over_s1)
);

bind opah_readout opah_readout_writer_checker #(
    .BUF_SAMPLES(BUF_SAMPLES),
    .PRE_MAX    (PRE_MAX),
    .DESC_DEPTH (DESC_DEPTH)
) u_writer_checker (
    .clk           (clk),
    .rst_n         (reset_all_rst_n),
    .wr_ptr_q      (u_writer.writer_wr_ptr_q),
    .slot_valid_s1 (input_all_slot_s1.valid),
    .write_s1      (writer_window_write_s1),
    .flush_s1      (input_all_flush_s1),
    .ram_wr_en     (writer_ram_wr_en),
    .ram_wr_addr   (writer_ram_wr_addr),
    .setting_pre   (settings_all_pre),
    .window_opening(u_window.window_opening),
    .open_start    (writer_window_pre_start),
    .push          (window_fifo_push_s1),
    .push_start    (window_fifo_desc_s1.start),
    .pop           (seq_fifo_pop),
    .fifo_empty    (fifo_empty),
    .head_start    (fifo_head_desc.start),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_last      (out_last)
);

bind opah_readout_desc_fifo opah_readout_desc_fifo_checker #(
    .DESC_DEPTH(DESC_DEPTH),
    .desc_t    (desc_t)
) u_desc_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .push     (push),
    .push_desc(push_desc),
    .pop      (pop),
    .head_desc(head_desc),
    .empty    (empty),
    .full     (full),
    .count    (count)
);

bind opah_readout_sequencer opah_readout_sequencer_checker #(
    .BUF_SAMPLES(BUF_SAMPLES),
    .desc_t     (desc_t)
) u_sequencer_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .input_seq_flush_s1      (input_seq_flush_s1),
    .fifo_empty              (fifo_empty),
    .fifo_head_desc          (fifo_head_desc),
    .seq_fifo_pop            (seq_fifo_pop),
    .seq_writer_protect_valid(seq_writer_protect_valid),
    .seq_writer_protect_start(seq_writer_protect_start),
    .out_valid               (out_valid),
    .out_last                (out_last),
    .out_ready               (out_ready),
    .issue                   (issue),
    .queue_tail_valid_q      (queue_tail_valid_q),
    .read_bypass             (read_bypass)
);
