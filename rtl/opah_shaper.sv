// opah_shaper: sixth-order IIR pulse shaper, the cascade top.
// Input stage, SECTIONS direct-form-I biquads, output stage and trigger discriminator on one sample slot
// chain; serial coefficient loader beside it. Wiring and the status flags only.
module opah_shaper #(
    parameter int DATA_W = opah_pkg::DATA_W_DEFAULT,
    parameter int COEF_W = opah_pkg::COEF_W_DEFAULT,
    parameter int COEF_FRAC = opah_pkg::COEF_FRAC_DEFAULT,
    parameter int SECTIONS = opah_pkg::SECTIONS_DEFAULT,
    parameter int GUARD_W = opah_pkg::GUARD_W_DEFAULT
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // ADC side, registered by the input stage
    input  logic signed [  DATA_W-1:0] adc_data,
    input  logic                       adc_valid,
    input  logic                       adc_ovr,
    // serial coefficient loader
    input  logic                       coef_load,
    input  logic                       coef_data,
    input  logic                       coef_commit,
    output logic                       coef_sdo,
    output logic                       coef_busy,
    output logic                       coef_error,
    // discriminator settings, static, registered in the discriminator
    input  logic signed [  DATA_W-1:0] trig_threshold,
    input  logic        [  DATA_W-1:0] trig_hysteresis,
    input  logic                       trig_negative,
    // control and status
    input  logic                       flush,
    input  logic                       status_clear,
    output logic        [SECTIONS-1:0] sat_sticky,
    // filtered sample, LATENCY clocks after its adc_valid
    output logic signed [  DATA_W-1:0] out_data,
    output logic                       out_valid,
    output logic                       out_ovr,
    output logic                       out_sat,
    output logic                       trig_pulse
);

  localparam int SAMPLE_W = DATA_W + GUARD_W;

  typedef struct packed {
    logic                       valid;
    logic                       swap;
    logic                       ovr;
    logic                       sat;
    logic signed [SAMPLE_W-1:0] data;
  } slot_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] b0;
    logic signed [COEF_W-1:0] b1;
    logic signed [COEF_W-1:0] b2;
    logic signed [COEF_W-1:0] a1;
    logic signed [COEF_W-1:0] a2;
  } coef_set_t;

  logic                       reset_all_rst_n;
  logic                       loader_input_swap_s0;
  coef_set_t   [SECTIONS-1:0] loader_section_shadow;
  // cascade_slot[k] enters section k (stage s(k+1)); cascade_slot[SECTIONS] enters the output stage.
  slot_t                      cascade_slot           [SECTIONS+1];
  logic        [SECTIONS-1:0] section_status_sat_set;
  logic signed [  DATA_W-1:0] output_disc_sample_s4;
  logic                       output_disc_valid_s4;

  opah_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(reset_all_rst_n)
  );

  opah_coef_loader #(
      .COEF_W    (COEF_W),
      .COEF_FRAC (COEF_FRAC),
      .SECTIONS  (SECTIONS),
      .coef_set_t(coef_set_t)
  ) u_coef_loader (
      .clk                  (clk),
      .rst_n                (reset_all_rst_n),
      .coef_load            (coef_load),
      .coef_data            (coef_data),
      .coef_commit          (coef_commit),
      .status_clear         (status_clear),
      .coef_sdo             (coef_sdo),
      .coef_busy            (coef_busy),
      .coef_error           (coef_error),
      .loader_input_swap_s0 (loader_input_swap_s0),
      .loader_section_shadow(loader_section_shadow)
  );

  opah_input_stage #(
      .DATA_W (DATA_W),
      .GUARD_W(GUARD_W),
      .slot_t (slot_t)
  ) u_input_stage (
      .clk                  (clk),
      .rst_n                (reset_all_rst_n),
      .flush                (flush),
      .adc_data             (adc_data),
      .adc_valid            (adc_valid),
      .adc_ovr              (adc_ovr),
      .loader_input_swap_s0 (loader_input_swap_s0),
      .input_section_slot_s1(cascade_slot[0])
  );

  for (genvar section = 0; section < SECTIONS; section++) begin : g_section
    opah_biquad #(
        .DATA_W      (DATA_W),
        .COEF_W      (COEF_W),
        .COEF_FRAC   (COEF_FRAC),
        .GUARD_W     (GUARD_W),
        // section 0 sees the ADC integer sample; later sections the full internal sample
        .INPUT_FRAC_W((section == 0) ? 0 : GUARD_W),
        .slot_t      (slot_t),
        .coef_set_t  (coef_set_t)
    ) u_biquad (
        .clk                   (clk),
        .rst_n                 (reset_all_rst_n),
        .flush                 (flush),
        .shadow_coef           (loader_section_shadow[section]),
        .section_in_slot_s0    (cascade_slot[section]),
        .section_out_slot_s1   (cascade_slot[section+1]),
        .section_status_sat_set(section_status_sat_set[section])
    );
  end

  opah_output_stage #(
      .DATA_W (DATA_W),
      .GUARD_W(GUARD_W),
      .slot_t (slot_t)
  ) u_output_stage (
      .clk                   (clk),
      .rst_n                 (reset_all_rst_n),
      .flush                 (flush),
      .section_output_slot_s4(cascade_slot[SECTIONS]),
      .output_disc_sample_s4 (output_disc_sample_s4),
      .output_disc_valid_s4  (output_disc_valid_s4),
      .out_data              (out_data),
      .out_valid             (out_valid),
      .out_ovr               (out_ovr),
      .out_sat               (out_sat)
  );

  opah_trigger_disc #(
      .DATA_W(DATA_W)
  ) u_trigger_disc (
      .clk                  (clk),
      .rst_n                (reset_all_rst_n),
      .flush                (flush),
      .output_disc_sample_s4(output_disc_sample_s4),
      .output_disc_valid_s4 (output_disc_valid_s4),
      .trig_threshold       (trig_threshold),
      .trig_hysteresis      (trig_hysteresis),
      .trig_negative        (trig_negative),
      .trig_pulse           (trig_pulse)
  );

  opah_sticky #(
      .WIDTH(SECTIONS)
  ) u_sat_sticky (
      .clk         (clk),
      .rst_n       (reset_all_rst_n),
      .sticky_set  (section_status_sat_set),
      .sticky_clear(status_clear),
      .sticky_flags(sat_sticky)
  );

endmodule
