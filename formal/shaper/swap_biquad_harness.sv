// swap_biquad_harness: formal harness on opah_biquad: a coefficient set never changes mid-sample.
// The active set changes only at a marker edge, taking the shadow slice whole. The closing
// multiplies take the active b0 and a1; the b1, b2, a2 that made the pre-term register are the
// active set's (its epoch). ARITH adds: the pre-term register and each sample equal exact `*` sums
// of that one set.
module swap_biquad_harness #(
    parameter int DATA_W = 4,
    parameter int COEF_W = 6,
    parameter int COEF_FRAC = 3,
    parameter int GUARD_W = 1,
    parameter int INPUT_FRAC_W = 0,
    parameter bit ARITH = 1'b0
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
  localparam logic signed [COEF_W-1:0] COEF_ONE = COEF_W'(1) <<< COEF_FRAC;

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

  localparam coef_set_t PASSTHROUGH = '{b0: COEF_ONE, b1: '0, b2: '0, a1: '0, a2: '0};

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

  // The section's state, read by name.
  coef_set_t                  active;
  logic signed [    IN_W-1:0] state_x1;
  logic signed [    IN_W-1:0] state_x2;
  logic signed [SAMPLE_W-1:0] state_y1;
  logic signed [SAMPLE_W-1:0] state_y2;
  logic signed [   ACC_W-1:0] state_pre_term;
  logic signed [    IN_W-1:0] sample_x;

  assign active = u_biquad.active_coef_q;
  assign state_x1 = u_biquad.state_x1_q;
  assign state_x2 = u_biquad.state_x2_q;
  assign state_y1 = u_biquad.state_y1_q;
  assign state_y2 = u_biquad.state_y2_q;
  assign state_pre_term = u_biquad.state_pre_term_q;
  // section 0 takes only the integer bits of the slot; the input stage puts zeros below them
  assign sample_x = in_data[SAMPLE_W-1-:IN_W];

  // Reference arithmetic, exact at WIDE_W bits.
  function automatic logic signed [WIDE_W-1:0] product(input logic signed [COEF_W-1:0] coef,
                                                       input logic signed [SAMPLE_W-1:0] sample);
    return WIDE_W'(coef) * WIDE_W'(sample);
  endfunction

  function automatic logic signed [WIDE_W-1:0] round_clamp(input logic signed [WIDE_W-1:0] sum);
    logic signed [WIDE_W-1:0] rounded;
    rounded = (sum + ROUND_HALF) >>> COEF_FRAC;
    if (rounded > Y_MAX) return Y_MAX;
    if (rounded < Y_MIN) return Y_MIN;
    return rounded;
  endfunction

  logic signed [WIDE_W-1:0] pre_term_of_active;
  logic signed [WIDE_W-1:0] direct_form_sum;
  logic signed [WIDE_W-1:0] y_expected;

  // the pre-term the next sample will see, from the active set and the current state
  assign pre_term_of_active = ((product(
      active.b1, SAMPLE_W'(state_x1)
  ) + product(
      active.b2, SAMPLE_W'(state_x2)
  )) <<< ALIGN_W) - product(
      active.a2, state_y2
  );
  // the whole direct-form-I sum of this sample, every coefficient from the active set
  assign direct_form_sum = ((product(
      active.b0, SAMPLE_W'(sample_x)
  ) + product(
      active.b1, SAMPLE_W'(state_x1)
  ) + product(
      active.b2, SAMPLE_W'(state_x2)
  )) <<< ALIGN_W) - product(
      active.a1, state_y1
  ) - product(
      active.a2, state_y2
  );
  assign y_expected = round_clamp(direct_form_sum);

  // History registers, one clock back. Initial values hold in the first step only, which is in
  // reset.
  logic                       started_q = 1'b0;
  logic                       rst_n_d1_q = 1'b0;
  logic                       valid_d1_q = 1'b0;
  logic                       swap_d1_q = 1'b0;
  logic                       flush_d1_q = 1'b0;
  coef_set_t                  active_d1_q = '0;
  coef_set_t                  shadow_d1_q = '0;
  logic signed [    IN_W-1:0] sample_x_d1_q = '0;
  logic signed [    IN_W-1:0] state_x1_d1_q = '0;
  logic signed [    IN_W-1:0] state_x2_d1_q = '0;
  logic signed [SAMPLE_W-1:0] state_y1_d1_q = '0;
  logic signed [SAMPLE_W-1:0] state_y2_d1_q = '0;
  logic signed [   ACC_W-1:0] state_pre_term_d1_q = '0;
  logic signed [  WIDE_W-1:0] y_expected_d1_q = '0;
  logic signed [   ACC_W-1:0] pre_term_s0_d1_q = '0;
  logic                       edge_ran;

  always_ff @(posedge clk) begin
    started_q           <= 1'b1;
    rst_n_d1_q          <= rst_n;
    valid_d1_q          <= in_valid;
    swap_d1_q           <= in_swap;
    flush_d1_q          <= flush;
    active_d1_q         <= active;
    shadow_d1_q         <= shadow_coef;
    sample_x_d1_q       <= sample_x;
    state_x1_d1_q       <= state_x1;
    state_x2_d1_q       <= state_x2;
    state_y1_d1_q       <= state_y1;
    state_y2_d1_q       <= state_y2;
    state_pre_term_d1_q <= state_pre_term;
    y_expected_d1_q     <= y_expected;
    // the pre-term adder's output, the value the spec loads into the register
    pre_term_s0_d1_q    <= u_biquad.pre_term_s0;
  end

  // the last edge was taken out of reset and no reset holds now
  assign edge_ran = rst_n && rst_n_d1_q;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end


  // Operands of the five multiplies, read at the Booth instances' ports.
  typedef struct packed {
    logic signed [COEF_W-1:0] b1;
    logic signed [COEF_W-1:0] b2;
    logic signed [COEF_W-1:0] a2;
  } pre_coefs_t;

  pre_coefs_t pre_term_coefs;
  pre_coefs_t active_pre_coefs;
  pre_coefs_t selected_pre_coefs;
  logic       pre_term_load;

  assign pre_term_coefs = '{
          b1: u_biquad.u_pre_b1_pp.booth_mplier,
          b2: u_biquad.u_pre_b2_pp.booth_mplier,
          a2: u_biquad.u_pre_a2_pp.booth_mplier
      };
  assign active_pre_coefs = '{b1: active.b1, b2: active.b2, a2: active.a2};
  assign selected_pre_coefs = '{
          b1: in_swap ? shadow_coef.b1 : active.b1,
          b2: in_swap ? shadow_coef.b2 : active.b2,
          a2: in_swap ? shadow_coef.a2 : active.a2
      };
  // the spec's pre-term load: a valid, unflushed sample, or a marker in an empty slot
  assign pre_term_load = (in_valid || in_swap) && !flush;

  // The epoch of the pre-term register: the b1, b2, a2 that computed it. After reset or flush it is
  // 0, which belongs to every set.
  logic       epoch_known_q = 1'b0;
  pre_coefs_t epoch_coefs_q = '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      epoch_known_q <= 1'b0;
    end else if (pre_term_load) begin
      epoch_known_q <= 1'b1;
      epoch_coefs_q <= pre_term_coefs;
    end
  end

  always_comb begin
    if (rst_n) begin
      // the closing sum takes the active b0 and a1, also in a marker cycle
      a_close_b0 :
      assert (u_biquad.u_close_b0_pp.booth_mplier == active.b0
                           && u_biquad.u_close_b0_pp.booth_mcand == sample_x
                           && !u_biquad.u_close_b0_pp.booth_negate);
      a_close_a1 :
      assert (u_biquad.u_close_a1_pp.booth_mplier == active.a1
                           && u_biquad.u_close_a1_pp.booth_mcand == state_y1
                           && u_biquad.u_close_a1_pp.booth_negate);
      if (pre_term_load) begin
        // the pre-term takes the set that is active after this edge: the shadow one at a marker
        a_pre_coefs : assert (pre_term_coefs == selected_pre_coefs);
        a_pre_operands :
        assert (u_biquad.u_pre_b1_pp.booth_mcand == (in_valid ? sample_x : state_x1)
                                 && u_biquad.u_pre_b2_pp.booth_mcand
                                 == (in_valid ? state_x1 : state_x2)
                                 && u_biquad.u_pre_a2_pp.booth_mcand
                                 == (in_valid ? state_y1 : state_y2)
                                 && !u_biquad.u_pre_b1_pp.booth_negate
                                 && !u_biquad.u_pre_b2_pp.booth_negate
                                 && u_biquad.u_pre_a2_pp.booth_negate);
      end
      // one epoch: the set that made the pre-term register is the active one
      if (epoch_known_q) begin
        a_pre_term_epoch : assert (epoch_coefs_q == active_pre_coefs);
      end else begin
        a_pre_term_cleared : assert (state_pre_term == '0);
      end
    end
  end

  if (ARITH) begin : g_arith
    always_comb begin
      // the pre-term register is the pre-term of the active set and the current state
      a_pre_term_of_active : assert (WIDE_W'(state_pre_term) == pre_term_of_active);
      if (edge_ran && valid_d1_q && !flush_d1_q) begin
        // one sample, one set: the direct-form-I sum of the set active when it entered
        a_sample_one_set : assert (WIDE_W'(state_y1) == y_expected_d1_q);
      end
    end
  end

  always_comb begin
    if (!rst_n) begin
      a_reset_set : assert (active == PASSTHROUGH);
      a_reset_state : assert (state_pre_term == '0 && state_y1 == '0 && state_y2 == '0);
    end
    if (edge_ran) begin
      // the active set changes only at a marker edge, and then takes the shadow slice whole
      if (swap_d1_q) begin
        a_swap_loads_shadow : assert (active == shadow_d1_q);
      end else begin
        a_set_held : assert (active == active_d1_q);
      end
      a_out_valid : assert (section_out_slot_s1.valid == (valid_d1_q && !flush_d1_q));
      a_out_swap : assert (section_out_slot_s1.swap == swap_d1_q);
      a_out_data_is_y1 : assert (section_out_slot_s1.data == state_y1);
      if (flush_d1_q) begin
        a_flush_clears :
        assert (state_x1 == '0 && state_x2 == '0 && state_y1 == '0
                                 && state_y2 == '0 && state_pre_term == '0);
      end else if (valid_d1_q) begin
        a_pre_term_load : assert (state_pre_term == pre_term_s0_d1_q);
        a_shift :
        assert (state_x1 == sample_x_d1_q && state_x2 == state_x1_d1_q
                          && state_y2 == state_y1_d1_q);
      end else begin
        // an empty slot holds the filter state; only a passing marker recomputes the pre-term
        a_hold :
        assert (state_x1 == state_x1_d1_q && state_x2 == state_x2_d1_q
                         && state_y1 == state_y1_d1_q && state_y2 == state_y2_d1_q);
        if (!swap_d1_q) begin
          a_pre_term_hold : assert (state_pre_term == state_pre_term_d1_q);
        end else begin
          a_pre_term_reload : assert (state_pre_term == pre_term_s0_d1_q);
        end
      end
    end
  end

endmodule
