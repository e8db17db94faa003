// opah_plan_cover_binds: binds the test plan's cover modules into every loader, discriminator and
// sticky bank; compiled only into the coverage builds of the benches.
bind opah_coef_loader opah_loader_cover #(
    .COEF_W  (COEF_W),
    .SECTIONS(SECTIONS)
) u_loader_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .coef_load  (coef_load),
    .coef_commit(coef_commit),
    .coef_busy  (coef_busy),
    .bit_count_q(bit_count_q),
    .frame_bad_q(frame_bad_q)
);

bind opah_trigger_disc opah_disc_cover #(
    .DATA_W(DATA_W)
) u_disc_cover (
    .clk                  (clk),
    .rst_n                (rst_n),
    .flush                (flush),
    .output_disc_sample_s4(output_disc_sample_s4),
    .output_disc_valid_s4 (output_disc_valid_s4),
    .trig_pulse           (trig_pulse),
    .armed_q              (armed_q),
    .threshold_q          (threshold_q),
    .negative_q           (negative_q)
);

bind opah_sticky opah_sticky_cover #(
    .WIDTH(WIDTH)
) u_sticky_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .sticky_set  (sticky_set),
    .sticky_clear(sticky_clear)
);
