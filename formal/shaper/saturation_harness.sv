// saturation_harness: formal harness on opah_biquad: the round-and-clamp path never wraps. Each
// outgoing sample is clamp(round(sum)): inside the range the rounded sum, outside it the range end
// on the side of the sum's sign; the clamp reaches the slot's sat and the status pulse. EXACT: the
// sum is b0 x + P - a1 y1 with exact `*` products; else the sum is the section's own accumulator.
module saturation_harness #(
    parameter int DATA_W = 4,
    parameter int COEF_W = 6,
    parameter int COEF_FRAC = 3,
    parameter int GUARD_W = 1,
    parameter int INPUT_FRAC_W = 0,
    parameter bit EXACT = 1'b1,
    parameter bit RANGE = 1'b1
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          flush,
    input logic [opah_pkg::WORDS_PER_SECTION*COEF_W-1:0] shadow_bits,
    input logic                                          in_valid,
    input logic                                          in_swap,
    input logic                                          in_ovr,
    input logic                                          in_sat,
    input logic [                    DATA_W+GUARD_W-1:0] in_data
);

  localparam int SAMPLE_W = DATA_W + GUARD_W;
  localparam int IN_W = DATA_W + INPUT_FRAC_W;
  localparam int ACC_W = opah_pkg::acc_width(COEF_W, SAMPLE_W);
  // products of a narrow section-0 input are aligned to the internal format by this many zeros
  localparam int ALIGN_W = GUARD_W - INPUT_FRAC_W;
  localparam int WIDE_W = ACC_W + 4;
  localparam logic signed [WIDE_W-1:0] ROUND_HALF = WIDE_W'(1) <<< (COEF_FRAC - 1);
  localparam logic signed [WIDE_W-1:0] Y_MIN = -(WIDE_W'(1) <<< (SAMPLE_W - 1));
  localparam logic signed [WIDE_W-1:0] Y_MAX = ((WIDE_W'(1) <<< (DATA_W - 1)) - 1) <<< GUARD_W;
  // a pre-term is three products of in-range operands, each at most 2^(COEF_W+SAMPLE_W-2) in
  // magnitude
  localparam logic signed [WIDE_W-1:0] PRE_TERM_BOUND = WIDE_W'(3) <<< (COEF_W + SAMPLE_W - 2);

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

  slot_t     section_in_slot_s0;
  slot_t     section_out_slot_s1;
  coef_set_t shadow_coef;
  logic      section_status_sat_set;

  assign section_in_slot_s0 = '{
          valid: in_valid,
          swap: in_swap,
          ovr: in_ovr,
          sat: in_sat,
          data: in_data
      };
  assign shadow_coef = shadow_bits;

  opah_biquad #(
      .DATA_W      (DATA_W),
      .COEF_W      (COEF_W),
      .COEF_FRAC   (COEF_FRAC),
      .GUARD_W     (GUARD_W),
      .INPUT_FRAC_W(INPUT_FRAC_W),
      .slot_t      (slot_t),
      .coef_set_t  (coef_set_t)
  ) u_biquad (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .flush                 (flush),
      .shadow_coef           (shadow_coef),
      .section_in_slot_s0    (section_in_slot_s0),
      .section_out_slot_s1   (section_out_slot_s1),
      .section_status_sat_set(section_status_sat_set)
  );

  coef_set_t                  active;
  logic signed [SAMPLE_W-1:0] state_y1;
  logic signed [   ACC_W-1:0] state_pre_term;
  logic signed [    IN_W-1:0] sample_x;

  assign active = u_biquad.active_coef_q;
  assign state_y1 = u_biquad.state_y1_q;
  assign state_pre_term = u_biquad.state_pre_term_q;
  // section 0 takes only the integer bits of the slot; the input stage puts zeros below them
  assign sample_x = in_data[SAMPLE_W-1-:IN_W];

  logic signed [WIDE_W-1:0] closing_sum;
  logic signed [WIDE_W-1:0] rounded;
  logic signed [WIDE_W-1:0] y_expected;
  logic                     clamp_expected;

  if (EXACT) begin : g_exact
    // the closing sum with exact products: the active b0 and a1, and the pre-term register as it is
    assign closing_sum = ((WIDE_W'(active.b0) * WIDE_W'(sample_x)) <<< ALIGN_W)
        + WIDE_W'(state_pre_term) - WIDE_W'(active.a1) * WIDE_W'(state_y1);
  end else begin : g_accumulator
    // the section's own accumulator, which holds the sum with the rounding constant already added
    assign closing_sum = WIDE_W'($signed(u_biquad.close_acc_s0)) - ROUND_HALF;
  end
  assign rounded = (closing_sum + ROUND_HALF) >>> COEF_FRAC;
  assign clamp_expected = (rounded > Y_MAX) || (rounded < Y_MIN);
  always_comb begin
    if (rounded > Y_MAX) y_expected = Y_MAX;
    else if (rounded < Y_MIN) y_expected = Y_MIN;
    else y_expected = rounded;
  end

  // History registers, one clock back. Initial values hold in the first step only, which is in
  // reset.
  logic                     started_q = 1'b0;
  logic                     rst_n_d1_q = 1'b0;
  logic                     sample_in_d1_q = 1'b0;
  logic                     ovr_d1_q = 1'b0;
  logic                     sat_d1_q = 1'b0;
  logic                     clamp_expected_d1_q = 1'b0;
  logic signed [WIDE_W-1:0] y_expected_d1_q = '0;
  logic signed [WIDE_W-1:0] rounded_d1_q = '0;
  logic                     edge_ran;

  always_ff @(posedge clk) begin
    started_q           <= 1'b1;
    rst_n_d1_q          <= rst_n;
    // a sample enters the section at this edge
    sample_in_d1_q      <= in_valid && !flush;
    ovr_d1_q            <= in_ovr;
    sat_d1_q            <= in_sat;
    clamp_expected_d1_q <= clamp_expected;
    y_expected_d1_q     <= y_expected;
    rounded_d1_q        <= rounded;
  end

  assign edge_ran = rst_n && rst_n_d1_q;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  if (RANGE) begin : g_range
    always_comb begin
      // the pre-term register stays within three products' range, so the closing sum cannot wrap
      a_pre_term_range :
      assert (WIDE_W'(state_pre_term) <= PRE_TERM_BOUND
                                 && WIDE_W'(state_pre_term) >= -PRE_TERM_BOUND);
    end
  end

  always_comb begin
    // the status pulse: a valid, unflushed sample whose rounded sum is outside the range
    if (rst_n) begin
      a_sat_pulse : assert (section_status_sat_set == (in_valid && !flush && clamp_expected));
    end
    if (edge_ran && sample_in_d1_q) begin
      a_round_clamp : assert (WIDE_W'(state_y1) == y_expected_d1_q);
      a_out_data : assert (WIDE_W'(section_out_slot_s1.data) == y_expected_d1_q);
      // stated on its own for the reader: out of range means the range end on the sum's side
      if (rounded_d1_q > Y_MAX) begin
        a_clamp_high : assert (WIDE_W'(state_y1) == Y_MAX);
      end
      if (rounded_d1_q < Y_MIN) begin
        a_clamp_low : assert (WIDE_W'(state_y1) == Y_MIN);
      end
      a_out_sat : assert (section_out_slot_s1.sat == (sat_d1_q || clamp_expected_d1_q));
      a_out_ovr : assert (section_out_slot_s1.ovr == ovr_d1_q);
    end
  end

endmodule
