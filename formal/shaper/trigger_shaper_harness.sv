// trigger_shaper_harness: formal harness on opah_shaper: the trigger is one clock and silent in
// reset. trig_pulse is never high two clocks running and only with out_valid. Through reset and its
// release (the synchronizer's two edges, then the first capture) every output pin stays at its
// reset value 0.
module trigger_shaper_harness #(
    parameter int DATA_W = 4,
    parameter int COEF_W = 6,
    parameter int COEF_FRAC = 3,
    parameter int SECTIONS = 3,
    parameter int GUARD_W = 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic signed [DATA_W-1:0] adc_data,
    input logic                     adc_valid,
    input logic                     adc_ovr,
    input logic                     coef_load,
    input logic                     coef_data,
    input logic                     coef_commit,
    input logic signed [DATA_W-1:0] trig_threshold,
    input logic        [DATA_W-1:0] trig_hysteresis,
    input logic                     trig_negative,
    input logic                     flush,
    input logic                     status_clear
);

  // rst_n must have been high this many cycles, this one included, before an output can leave 0
  localparam int RELEASE_CYCLES = 4;

  logic                       coef_sdo;
  logic                       coef_busy;
  logic                       coef_error;
  logic        [SECTIONS-1:0] sat_sticky;
  logic signed [  DATA_W-1:0] out_data;
  logic                       out_valid;
  logic                       out_ovr;
  logic                       out_sat;
  logic                       trig_pulse;

  opah_shaper #(
      .DATA_W   (DATA_W),
      .COEF_W   (COEF_W),
      .COEF_FRAC(COEF_FRAC),
      .SECTIONS (SECTIONS),
      .GUARD_W  (GUARD_W)
  ) u_shaper (
      .clk            (clk),
      .rst_n          (rst_n),
      .adc_data       (adc_data),
      .adc_valid      (adc_valid),
      .adc_ovr        (adc_ovr),
      .coef_load      (coef_load),
      .coef_data      (coef_data),
      .coef_commit    (coef_commit),
      .coef_sdo       (coef_sdo),
      .coef_busy      (coef_busy),
      .coef_error     (coef_error),
      .trig_threshold (trig_threshold),
      .trig_hysteresis(trig_hysteresis),
      .trig_negative  (trig_negative),
      .flush          (flush),
      .status_clear   (status_clear),
      .sat_sticky     (sat_sticky),
      .out_data       (out_data),
      .out_valid      (out_valid),
      .out_ovr        (out_ovr),
      .out_sat        (out_sat),
      .trig_pulse     (trig_pulse)
  );

  // History registers. Initial values hold in the first step only, which is in reset.
  logic                      started_q = 1'b0;
  logic                      pulse_d1_q = 1'b0;
  logic [RELEASE_CYCLES-2:0] rst_n_hist_q = '0;
  logic                      released;

  always_ff @(posedge clk) begin
    started_q    <= 1'b1;
    pulse_d1_q   <= trig_pulse;
    rst_n_hist_q <= {rst_n_hist_q[RELEASE_CYCLES-3:0], rst_n};
  end

  // rst_n high in this cycle and the three before: the synchronizer has released and one edge has
  // run
  assign released = rst_n && (&rst_n_hist_q);

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    if (trig_pulse) begin
      a_not_two_running : assert (!pulse_d1_q);
      a_with_out_valid : assert (out_valid);
      a_not_in_reset : assert (released);
    end
    if (!released) begin
      a_outputs_reset :
      assert (!trig_pulse && !out_valid && out_data == '0 && !out_ovr
                                && !out_sat && sat_sticky == '0 && !coef_busy && !coef_error
                                && !coef_sdo);
    end
  end

endmodule
