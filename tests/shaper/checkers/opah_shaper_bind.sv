// opah_shaper_bind: binds opah_shaper_checker into every opah_shaper.
bind opah_shaper opah_shaper_checker #(
    .DATA_W   (DATA_W),
    .COEF_W   (COEF_W),
    .COEF_FRAC(COEF_FRAC),
    .SECTIONS (SECTIONS),
    .GUARD_W  (GUARD_W),
    .slot_t   (slot_t)
) u_opah_shaper_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .adc_valid            (adc_valid),
    .adc_ovr              (adc_ovr),
    .coef_load            (coef_load),
    .coef_commit          (coef_commit),
    .coef_busy            (coef_busy),
    .coef_error           (coef_error),
    .coef_sdo             (coef_sdo),
    .flush                (flush),
    .sat_sticky           (sat_sticky),
    .out_data             (out_data),
    .out_valid            (out_valid),
    .out_ovr              (out_ovr),
    .out_sat              (out_sat),
    .trig_pulse           (trig_pulse),
    .loader_input_swap_s0 (loader_input_swap_s0),
    .loader_section_shadow(loader_section_shadow),
    .cascade_slot         (cascade_slot)
);
