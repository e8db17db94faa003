// opah_biquad_bind: binds opah_biquad_checker into every opah_biquad instance, at its parameters.
bind opah_biquad opah_biquad_checker #(
    .DATA_W      (DATA_W),
    .COEF_W      (COEF_W),
    .COEF_FRAC   (COEF_FRAC),
    .GUARD_W     (GUARD_W),
    .INPUT_FRAC_W(INPUT_FRAC_W)
) u_biquad_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .flush                 (flush),
    .shadow_coef           (shadow_coef),
    .section_in_slot_s0    (section_in_slot_s0),
    .section_out_slot_s1   (section_out_slot_s1),
    .section_status_sat_set(section_status_sat_set),
    .active_coef_q         (active_coef_q),
    .state_x1_q            (state_x1_q),
    .state_x2_q            (state_x2_q),
    .state_y1_q            (state_y1_q),
    .state_y2_q            (state_y2_q),
    .state_pre_term_q      (state_pre_term_q)
);
