// latency_harness: formal harness on opah_shaper for the fixed latency of the sample slot chain.
// out_valid equals adc_valid delayed LATENCY clocks, with the spec's flush and reset exceptions;
// out_ovr tags each sample so none is lost, added or moved; out_data, out_ovr and out_sat hold on
// empty cycles.
module latency_harness #(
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

  localparam int LATENCY = opah_pkg::latency(SECTIONS);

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

  // Harness history registers. Their initial values hold in the first proof step only; the first
  // step is forced into reset, so the design's own state starts unconstrained and reset has to
  // clear it.
  logic                      started_q = 1'b0;
  logic                      rst_n_d1_q = 1'b0;
  logic                      rst_n_d2_q = 1'b0;
  logic        [LATENCY-1:0] expected_valid_q = '0;
  logic        [LATENCY-1:0] expected_ovr_q = '0;
  logic signed [ DATA_W-1:0] out_data_d1_q = '0;
  logic                      out_ovr_d1_q = 1'b0;
  logic                      out_sat_d1_q = 1'b0;
  logic                      capture_ok;

  // The reset synchronizer releases two edges after rst_n rises: an input in cycle c is captured
  // only when rst_n was high in cycles c-2, c-1 and c.
  assign capture_ok = rst_n && rst_n_d1_q && rst_n_d2_q;

  always_ff @(posedge clk) begin
    started_q     <= 1'b1;
    rst_n_d1_q    <= rst_n;
    rst_n_d2_q    <= rst_n_d1_q;
    out_data_d1_q <= out_data;
    out_ovr_d1_q  <= out_ovr;
    out_sat_d1_q  <= out_sat;
    if (!rst_n) begin
      expected_valid_q <= '0;
    end else begin
      // a flush at an edge removes every sample in flight, the one being captured included
      expected_valid_q[0] <= adc_valid && !flush && capture_ok;
      for (int stage = 1; stage < LATENCY; stage++) begin
        expected_valid_q[stage] <= expected_valid_q[stage-1] && !flush;
      end
    end
    expected_ovr_q[0] <= adc_ovr;
    for (int stage = 1; stage < LATENCY; stage++) begin
      expected_ovr_q[stage] <= expected_ovr_q[stage-1];
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    // exactly the captured, unflushed samples appear, LATENCY clocks later; none while in reset
    a_valid_latency : assert (out_valid == (expected_valid_q[LATENCY-1] && rst_n));
    // the flag travels with its sample: each output belongs to the sample LATENCY clocks earlier
    if (out_valid) begin
      a_ovr_tag : assert (out_ovr == expected_ovr_q[LATENCY-1]);
    end
    // outside reset, an empty cycle leaves the sample pins as they were
    if (rst_n && !out_valid) begin
      a_data_hold : assert (out_data == out_data_d1_q);
      a_ovr_hold : assert (out_ovr == out_ovr_d1_q);
      a_sat_hold : assert (out_sat == out_sat_d1_q);
    end
  end

endmodule
