// opah_trapezoid_binds: binds the trapezoidal filter's checkers by module: the top's into every
// opah_trapezoid (pins only), the delay line's, the scale's and the peak capture's into every
// instance of their units. The RAM wrapper's checker has its own bind file.
bind opah_trapezoid opah_trapezoid_checker #(
    .DATA_W    (DATA_W),
    .RISE_MAX  (RISE_MAX),
    .FLAT_MAX  (FLAT_MAX),
    .DECAY_W   (DECAY_W),
    .DECAY_FRAC(DECAY_FRAC),
    .ENERGY_W  (ENERGY_W),
    .PEAK_MAX  (PEAK_MAX)
) u_trapezoid_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_data      (in_data),
    .in_valid     (in_valid),
    .in_trig      (in_trig),
    .flush        (flush),
    .status_clear (status_clear),
    .rise         (rise),
    .flat         (flat),
    .decay        (decay),
    .trap_shift   (trap_shift),
    .energy_shift (energy_shift),
    .peak_delay   (peak_delay),
    .trap_data    (trap_data),
    .trap_valid   (trap_valid),
    .trap_sat     (trap_sat),
    .energy_valid (energy_valid),
    .energy       (energy),
    .energy_sat   (energy_sat),
    .energy_pileup(energy_pileup),
    .config_error (config_error),
    .trig_orphan  (trig_orphan)
);

bind opah_trapezoid_delay_line opah_trapezoid_delay_line_checker #(
    .DELAY_MAX(DELAY_MAX),
    .WIDTH    (WIDTH),
    .DEPTH    (DEPTH)
) u_delay_line_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .line_restart(line_restart),
    .line_write  (line_write),
    .line_wr_data(line_wr_data),
    .line_delay  (line_delay),
    .line_partner(line_partner),
    .ram_wr_addr (line_wr_addr_q),
    .ram_rd_en   (line_rd_en),
    .ram_rd_addr (line_rd_addr)
);

bind opah_trapezoid_scale opah_trapezoid_scale_checker #(
    .WORD_W (WORD_W),
    .OUT_W  (OUT_W),
    .FRAC   (FRAC),
    .SHIFT_W(SHIFT_W)
) u_scale_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .scale_load    (scale_load),
    .scale_word    (scale_word),
    .scale_shift   (scale_shift),
    .scale_out_data(scale_out_data),
    .scale_out_sat (scale_out_sat)
);

bind opah_trapezoid_peak opah_trapezoid_peak_checker #(
    .PEAK_MAX(PEAK_MAX)
) u_peak_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .input_all_flush_s1 (input_all_flush_s1),
    .settings_peak_delay(settings_peak_delay),
    .mult_peak_valid_s3 (mult_peak_valid_s3),
    .mult_peak_trig_s3  (mult_peak_trig_s3),
    .peak_scale_load_s3 (peak_scale_load_s3),
    .peak_out_valid_s4  (peak_out_valid_s4),
    .peak_out_pileup_s4 (peak_out_pileup_s4)
);
