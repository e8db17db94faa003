// opah_trapezoid_scale: output scaling of an s word: arithmetic right shift by T = FRAC + shift
// with round half up, out = clamp(floor((S + 2^(T-1)) / 2^T)) to OUT_W bits, and the saturation
// flag. Registers both with scale_load; they hold otherwise.
module opah_trapezoid_scale #(
    parameter  int WORD_W  = opah_trapezoid_pkg::S_W_DEFAULT,
    parameter  int OUT_W   = opah_trapezoid_pkg::DATA_W_DEFAULT,
    parameter  int FRAC    = opah_trapezoid_pkg::DECAY_FRAC_DEFAULT,
    parameter  int SHIFT_W = opah_trapezoid_pkg::SHIFT_W_DEFAULT,
    localparam int T_W     = opah_trapezoid_pkg::total_shift_w(SHIFT_W, FRAC)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      scale_load,
    input  logic signed [ WORD_W-1:0] scale_word,
    input  logic        [SHIFT_W-1:0] scale_shift,
    output logic signed [  OUT_W-1:0] scale_out_data,
    output logic                      scale_out_sat
);

  // The shifted word, one bit wider so the range checks below never need an empty slice.
  localparam int Q_W = WORD_W + 1;
  localparam logic signed [OUT_W-1:0] OUT_MAX = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam logic signed [OUT_W-1:0] OUT_MIN = {1'b1, {(OUT_W - 1) {1'b0}}};

  if (OUT_W < 2 || OUT_W > WORD_W) begin : g_width_check
    $error("opah_trapezoid_scale: OUT_W must be 2 to WORD_W");
  end

  logic        [  T_W-1:0] scale_total_shift;
  logic signed [ WORD_W:0] scale_doubled;
  logic signed [ WORD_W:0] scale_shifted;
  logic                    scale_round_bit;
  logic signed [  Q_W-1:0] scale_quotient;
  logic        [OUT_W-1:0] scale_rounded_low;
  logic                    scale_high_zeros;
  logic                    scale_high_ones;
  logic                    scale_top_ones;
  logic                    scale_round_carry;
  logic signed [OUT_W-1:0] scale_data_next;
  logic                    scale_sat_next;

  // The fraction bits of s are always rounded away on top of the shift of whole bits.
  assign scale_total_shift = T_W'(scale_shift) + T_W'(FRAC);

  // Shifting 2S by T leaves floor(S / 2^T) above bit 0 and bit T-1 of S, the rounding bit, in bit
  // 0 (0 for T = 0). With S = q 2^T + r, floor((S + 2^(T-1)) / 2^T) = q + (r >= 2^(T-1)) = q + that
  // bit, so the rounding add is an increment. A shift beyond the word gives q = 0 or -1 with the
  // rounding bit equal to the sign: 0 either way, as the formula gives.
  assign scale_doubled = {scale_word, 1'b0};
  assign scale_shifted = scale_doubled >>> scale_total_shift;
  assign scale_round_bit = scale_shifted[0];
  assign scale_quotient = {scale_shifted[WORD_W], scale_shifted[WORD_W:1]};

  // Only the low OUT_W bits are incremented; the range checks on q run beside the increment.
  assign scale_rounded_low = scale_quotient[OUT_W-1:0] + OUT_W'(scale_round_bit);
  // q is in the output range exactly when its bits from OUT_W-1 up all equal its sign.
  assign scale_high_zeros = ~|scale_quotient[Q_W-1:OUT_W-1];
  assign scale_high_ones = &scale_quotient[Q_W-1:OUT_W-1];
  // Bits OUT_W up all ones: q in [-2^OUT_W, -1], where MIN - 1 lies.
  assign scale_top_ones = &scale_quotient[Q_W-1:OUT_W];
  // The increment carried into bit OUT_W-1: the low bits were 01..1 and the rounding bit was set.
  assign scale_round_carry = ~scale_quotient[OUT_W-1] & scale_rounded_low[OUT_W-1];

  // q in [0, MAX]: only MAX rounded up saturates. q in [MIN, -1]: q + 1 <= 0, never. q above
  // MAX: saturated high. q below MIN: the result is MIN, saturated unless q = MIN - 1 rounded up.
  always_comb begin
    if (scale_high_zeros) begin
      scale_sat_next  = scale_round_carry;
      scale_data_next = scale_round_carry ? OUT_MAX : scale_rounded_low;
    end else if (scale_high_ones) begin
      scale_sat_next  = 1'b0;
      scale_data_next = scale_rounded_low;
    end else if (!scale_quotient[Q_W-1]) begin
      scale_sat_next  = 1'b1;
      scale_data_next = OUT_MAX;
    end else begin
      scale_sat_next  = ~(scale_top_ones & scale_round_carry);
      scale_data_next = OUT_MIN;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_out_data <= '0;
      scale_out_sat  <= 1'b0;
    end else if (scale_load) begin
      scale_out_data <= scale_data_next;
      scale_out_sat  <= scale_sat_next;
    end
  end

endmodule
