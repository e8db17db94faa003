// scale_harness: formal harness on opah_trapezoid_scale: for every S word and every value of the
// shift port, the registered output is the clamp of round-half-up(S / 2^(FRAC + shift)), computed
// here in 128-bit arithmetic as floor((S + c) / 2^T), and the flag is set exactly when that value
// lies outside the output range: saturated, never wrapped. Both hold while scale_load is low.
module scale_harness #(
    parameter int WORD_W  = 25,
    parameter int OUT_W   = 8,
    parameter int FRAC    = 4,
    parameter int SHIFT_W = 5
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      scale_load,
    input logic signed [ WORD_W-1:0] scale_word,
    input logic        [SHIFT_W-1:0] scale_shift
);

  localparam int WIDE_W = 128;
  localparam logic signed [WIDE_W-1:0] OUT_MAX = (WIDE_W'(1) <<< (OUT_W - 1)) - WIDE_W'(1);
  localparam logic signed [WIDE_W-1:0] OUT_MIN = -(WIDE_W'(1) <<< (OUT_W - 1));

  logic signed [OUT_W-1:0] scale_out_data;
  logic                    scale_out_sat;

  opah_trapezoid_scale #(
      .WORD_W (WORD_W),
      .OUT_W  (OUT_W),
      .FRAC   (FRAC),
      .SHIFT_W(SHIFT_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .scale_load    (scale_load),
      .scale_word    (scale_word),
      .scale_shift   (scale_shift),
      .scale_out_data(scale_out_data),
      .scale_out_sat (scale_out_sat)
  );

  // The specification's formula, directly: T = FRAC + sh, c = 2^(T-1) (0 for T = 0),
  // v = floor((S + c) / 2^T), out = min(max(v, MIN), MAX), sat = v outside [MIN, MAX].
  logic        [       7:0] total_shift;
  logic signed [WIDE_W-1:0] rounding;
  logic signed [WIDE_W-1:0] quotient;
  logic signed [ OUT_W-1:0] expected_data;
  logic                     expected_sat;

  assign total_shift = 8'(scale_shift) + 8'(FRAC);
  assign rounding = (total_shift == 8'd0) ? '0 : (WIDE_W'(1) <<< (total_shift - 8'd1));
  assign quotient = (WIDE_W'(scale_word) + rounding) >>> total_shift;

  always_comb begin
    if (quotient > OUT_MAX) begin
      expected_data = OUT_MAX[OUT_W-1:0];
      expected_sat  = 1'b1;
    end else if (quotient < OUT_MIN) begin
      expected_data = OUT_MIN[OUT_W-1:0];
      expected_sat  = 1'b1;
    end else begin
      expected_data = quotient[OUT_W-1:0];
      expected_sat  = 1'b0;
    end
  end

  // The expected output register, 0 in reset, loaded with scale_load. The initial values hold in
  // the first proof step only, which is forced into reset.
  logic                    started_q = 1'b0;
  logic signed [OUT_W-1:0] expected_data_q = '0;
  logic                    expected_sat_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) begin
      expected_data_q <= '0;
      expected_sat_q  <= 1'b0;
    end else if (scale_load) begin
      expected_data_q <= expected_data;
      expected_sat_q  <= expected_sat;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    if (rst_n) begin
      // the clamped rounded value, loaded with scale_load and held otherwise
      a_scale_no_wrap : assert (scale_out_data == expected_data_q);
      // high exactly when v is out of range
      a_scale_sat_exact : assert (scale_out_sat == expected_sat_q);
    end else begin
      a_scale_reset : assert (scale_out_data == '0 && !scale_out_sat);
    end
  end

endmodule
