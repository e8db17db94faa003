// opah_trapezoid_scale_checker: bound to every opah_trapezoid_scale. The registered output is the
// clamp of the exactly rounded shift, v = floor((S + 2^(T-1)) / 2^T) with T = FRAC + shift, never a
// wrapped value; the flag is high exactly when v is out of range; both hold without a load. Cover
// points: a rounding at an exact half of each sign, both saturations, shift 0 and SHIFT_MAX, and
// abs(S) above 2^(WORD_W-2).
module opah_trapezoid_scale_checker #(
    parameter int WORD_W  = 50,
    parameter int OUT_W   = 16,
    parameter int FRAC    = 8,
    parameter int SHIFT_W = 6
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      scale_load,
    input logic signed [ WORD_W-1:0] scale_word,
    input logic        [SHIFT_W-1:0] scale_shift,
    input logic signed [  OUT_W-1:0] scale_out_data,
    input logic                      scale_out_sat
);

  // The block's largest shift for an s word of this width.
  localparam int SHIFT_MAX = WORD_W - FRAC - 1;
  localparam longint OUT_MAX = (longint'(1) <<< (OUT_W - 1)) - 1;
  localparam longint OUT_MIN = -(longint'(1) <<< (OUT_W - 1));
  // 64-bit arithmetic holds S + 2^(T-1) for every T up to this; beyond it every v is 0.
  localparam int T_EXACT_MAX = 62;

  if (WORD_W > 60) begin : g_width_check
    $error("opah_trapezoid_scale_checker: WORD_W above 60 bits is not checked in 64 bits");
  end

  int                      total_shift;
  longint                  word_value;
  longint                  quotient;
  longint                  remainder;
  longint                  out_expected;
  logic                    sat_expected;
  logic signed [OUT_W-1:0] out_expected_bits;

  assign total_shift = FRAC + int'(scale_shift);
  assign word_value  = longint'(scale_word);
  always_comb begin
    if (total_shift == 0) begin
      quotient = word_value;
    end else if (total_shift > T_EXACT_MAX) begin
      quotient = 0;
    end else begin
      quotient = (word_value + (longint'(1) <<< (total_shift - 1))) >>> total_shift;
    end
    if (quotient > OUT_MAX) out_expected = OUT_MAX;
    else if (quotient < OUT_MIN) out_expected = OUT_MIN;
    else out_expected = quotient;
    sat_expected = quotient > OUT_MAX || quotient < OUT_MIN;
    remainder = (total_shift == 0 || total_shift > T_EXACT_MAX) ? 0 :
        word_value & ((longint'(1) <<< total_shift) - 1);
  end
  assign out_expected_bits = OUT_W'(out_expected);

  // A saturated output is the range end on v's side, an unsaturated one v itself: never wrapped.
  a_scale_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) scale_load |=> scale_out_data == $past(
      out_expected_bits
  ))
  else
    $error(
        "scale: output %0d, the clamped rounded value is %0d",
        scale_out_data,
        $past(
            out_expected_bits
        )
    );

  a_scale_sat_exact :
  assert property (@(posedge clk) disable iff (!rst_n) scale_load |=> scale_out_sat == $past(
      sat_expected
  ))
  else $error("scale: saturation flag %b, v out of range %b", scale_out_sat, $past(sat_expected));

  a_scale_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !scale_load |=> $stable(
      scale_out_data
  ) && $stable(
      scale_out_sat
  ))
  else $error("scale: output changed without a load");

  // ---------------------------------------------------------------------------------------------
  // Cover points of the test plan.

  typedef enum int {
    COVER_ROUND_HALF_POS,
    COVER_ROUND_HALF_NEG,
    COVER_SAT_HIGH,
    COVER_SAT_LOW,
    COVER_SHIFT_ZERO,
    COVER_SHIFT_MAX,
    COVER_S_TOP_BITS,
    COVER_COUNT
  } cover_point_e;

  logic                   exact_half;
  logic                   top_bits;
  logic [COVER_COUNT-1:0] cover_now;
  assign exact_half = total_shift >= 1 && total_shift <= T_EXACT_MAX
      && remainder == (longint'(1) <<< (total_shift - 1));
  assign top_bits = word_value > (longint'(1) <<< (WORD_W - 2))
      || word_value < -(longint'(1) <<< (WORD_W - 2));
  assign cover_now[COVER_ROUND_HALF_POS] = scale_load && exact_half && word_value > 0;
  assign cover_now[COVER_ROUND_HALF_NEG] = scale_load && exact_half && word_value < 0;
  assign cover_now[COVER_SAT_HIGH] = scale_load && quotient > OUT_MAX;
  assign cover_now[COVER_SAT_LOW] = scale_load && quotient < OUT_MIN;
  assign cover_now[COVER_SHIFT_ZERO] = scale_load && scale_shift == '0;
  assign cover_now[COVER_SHIFT_MAX] = scale_load && int'(scale_shift) == SHIFT_MAX;
  assign cover_now[COVER_S_TOP_BITS] = scale_load && top_bits;

  int unsigned cover_hits[COVER_COUNT];
  initial cover_hits = '{default: 0};
  always @(posedge clk) begin
    if (rst_n) begin
      for (int point = 0; point < COVER_COUNT; point++) begin
        if (cover_now[point]) cover_hits[point] <= cover_hits[point] + 1;
      end
    end
  end

  c_round_half_pos :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_ROUND_HALF_POS]);
  c_round_half_neg :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_ROUND_HALF_NEG]);
  c_sat_high :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_SAT_HIGH]);
  c_sat_low :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_SAT_LOW]);
  c_shift_zero :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_SHIFT_ZERO]);
  c_shift_max :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_SHIFT_MAX]);
  c_s_top_bits :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_S_TOP_BITS]);

  final begin
    cover_point_e point;
    string scope;
    string name;
    // The checker instance's path; cover names as the cover properties', c_<point>.
    scope = $sformatf("%m");
    point = point.first();
    for (int index = 0; index < COVER_COUNT; index++) begin
      name = point.name();
      $display("COVER %s c_%s %0d", scope, name.substr(6, name.len() - 1).tolower(),
               cover_hits[index]);
      point = point.next();
    end
  end

endmodule
