// opah_control_binds: binds the control-unit checkers to every instance of their units, by module.
// Compile it with the RTL and the checkers; each checker takes the unit's own width parameters.
bind opah_coef_loader opah_coef_loader_checker #(
    .COEF_W   (COEF_W),
    .COEF_FRAC(COEF_FRAC),
    .SECTIONS (SECTIONS)
) u_coef_loader_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .coef_load            (coef_load),
    .coef_data            (coef_data),
    .coef_commit          (coef_commit),
    .status_clear         (status_clear),
    .coef_sdo             (coef_sdo),
    .coef_busy            (coef_busy),
    .coef_error           (coef_error),
    .loader_input_swap_s0 (loader_input_swap_s0),
    .loader_section_shadow(loader_section_shadow),
    .shadow_chain_q       (shadow_chain_q),
    .bit_count_q          (bit_count_q),
    .frame_bad_q          (frame_bad_q)
);

bind opah_trigger_disc opah_trigger_disc_checker #(
    .DATA_W(DATA_W)
) u_trigger_disc_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .flush                (flush),
    .output_disc_sample_s4(output_disc_sample_s4),
    .output_disc_valid_s4 (output_disc_valid_s4),
    .trig_threshold       (trig_threshold),
    .trig_hysteresis      (trig_hysteresis),
    .trig_negative        (trig_negative),
    .trig_pulse           (trig_pulse),
    .armed_q              (armed_q),
    .threshold_q          (threshold_q),
    .hysteresis_q         (hysteresis_q),
    .negative_q           (negative_q)
);

bind opah_input_stage opah_input_stage_checker #(
    .DATA_W (DATA_W),
    .GUARD_W(GUARD_W)
) u_input_stage_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .flush                     (flush),
    .adc_data                  (adc_data),
    .adc_valid                 (adc_valid),
    .adc_ovr                   (adc_ovr),
    .loader_input_swap_s0      (loader_input_swap_s0),
    .input_section_slot_s1_bits(input_section_slot_s1)
);

bind opah_output_stage opah_output_stage_checker #(
    .DATA_W (DATA_W),
    .GUARD_W(GUARD_W)
) u_output_stage_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .flush                      (flush),
    .section_output_slot_s4_bits(section_output_slot_s4),
    .output_disc_sample_s4      (output_disc_sample_s4),
    .output_disc_valid_s4       (output_disc_valid_s4),
    .out_data                   (out_data),
    .out_valid                  (out_valid),
    .out_ovr                    (out_ovr),
    .out_sat                    (out_sat)
);

bind opah_reset_sync opah_reset_sync_checker u_reset_sync_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
);
