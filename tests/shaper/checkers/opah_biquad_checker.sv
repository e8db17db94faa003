// opah_biquad_checker: concurrent SVA on one opah_biquad section, bound to every instance.
// Slot handshake, state hold, output range, coefficient swap, clamp direction, the closing sum and
// pre-term against `*` arithmetic, and the epoch of the set the pre-term register was formed with.
module opah_biquad_checker #(
    parameter  int DATA_W       = opah_pkg::DATA_W_DEFAULT,
    parameter  int COEF_W       = opah_pkg::COEF_W_DEFAULT,
    parameter  int COEF_FRAC    = opah_pkg::COEF_FRAC_DEFAULT,
    parameter  int GUARD_W      = opah_pkg::GUARD_W_DEFAULT,
    parameter  int INPUT_FRAC_W = opah_pkg::GUARD_W_DEFAULT,
    localparam int SAMPLE_W     = DATA_W + GUARD_W,
    localparam int X_W          = DATA_W + INPUT_FRAC_W,
    localparam int ACC_W        = COEF_W + SAMPLE_W + 2,
    // valid, swap, ovr, sat and the data field, in the slot struct's order
    localparam int SLOT_W       = SAMPLE_W + 4,
    localparam int COEF_SET_W   = 5 * COEF_W
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         flush,
    input logic        [COEF_SET_W-1:0] shadow_coef,
    input logic        [    SLOT_W-1:0] section_in_slot_s0,
    input logic        [    SLOT_W-1:0] section_out_slot_s1,
    input logic                         section_status_sat_set,
    input logic        [COEF_SET_W-1:0] active_coef_q,
    input logic signed [       X_W-1:0] state_x1_q,
    input logic signed [       X_W-1:0] state_x2_q,
    input logic signed [  SAMPLE_W-1:0] state_y1_q,
    input logic signed [  SAMPLE_W-1:0] state_y2_q,
    input logic signed [     ACC_W-1:0] state_pre_term_q
);

  // Zero fraction bits that align a narrow (section 0) input with the internal format.
  localparam int ALIGN_W = GUARD_W - INPUT_FRAC_W;
  // Wide enough for every exact product and sum of in-range operands, with margin.
  localparam int CHK_W = ACC_W + 4;
  localparam logic signed [CHK_W-1:0] Y_MIN = -(CHK_W'(1) <<< (SAMPLE_W - 1));
  localparam logic signed [CHK_W-1:0] Y_MAX = ((CHK_W'(1) <<< (DATA_W - 1)) - 1) <<< GUARD_W;
  localparam logic signed [CHK_W-1:0] ROUND_HALF = CHK_W'(1) <<< (COEF_FRAC - 1);
  localparam logic [COEF_W-1:0] COEF_ONE = COEF_W'(1) << COEF_FRAC;

  typedef struct packed {
    logic                       valid;
    logic                       swap;
    logic                       ovr;
    logic                       sat;
    logic signed [SAMPLE_W-1:0] data;
  } check_slot_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] b0;
    logic signed [COEF_W-1:0] b1;
    logic signed [COEF_W-1:0] b2;
    logic signed [COEF_W-1:0] a1;
    logic signed [COEF_W-1:0] a2;
  } check_coef_t;

  // The reset set: unity passthrough.
  localparam check_coef_t PASSTHROUGH_SET = '{b0: COEF_ONE, b1: '0, b2: '0, a1: '0, a2: '0};

  // The feedforward-delayed part of a set: b1, b2 and a2, all the pre-term uses.
  typedef struct packed {
    logic signed [COEF_W-1:0] b1;
    logic signed [COEF_W-1:0] b2;
    logic signed [COEF_W-1:0] a2;
  } check_pre_coef_t;

  check_slot_t in_slot;
  check_slot_t out_slot;
  check_coef_t active_set;
  check_coef_t shadow_set;
  check_pre_coef_t active_pre_set;
  check_pre_coef_t shadow_pre_set;
  check_pre_coef_t pre_set;

  assign in_slot    = check_slot_t'(section_in_slot_s0);
  assign out_slot   = check_slot_t'(section_out_slot_s1);
  assign active_set = check_coef_t'(active_coef_q);
  assign shadow_set = check_coef_t'(shadow_coef);
  assign active_pre_set = '{b1: active_set.b1, b2: active_set.b2, a2: active_set.a2};
  assign shadow_pre_set = '{b1: shadow_set.b1, b2: shadow_set.b2, a2: shadow_set.a2};
  // The pre-term of a swap cycle already uses the new (shadow) b1, b2, a2.
  assign pre_set = in_slot.swap ? shadow_pre_set : active_pre_set;

  // Operands at a common scale: samples in internal-format units, products in accumulator units.
  logic signed [  X_W-1:0] in_x_narrow;
  logic signed [CHK_W-1:0] in_x;
  logic signed [CHK_W-1:0] x1_value;
  logic signed [CHK_W-1:0] x2_value;
  logic signed [CHK_W-1:0] y1_value;
  logic signed [CHK_W-1:0] y2_value;
  logic signed [CHK_W-1:0] pre_term_value;

  assign in_x_narrow    = in_slot.data[SAMPLE_W-1:ALIGN_W];
  assign in_x           = CHK_W'(in_x_narrow) <<< ALIGN_W;
  assign x1_value       = CHK_W'(state_x1_q) <<< ALIGN_W;
  assign x2_value       = CHK_W'(state_x2_q) <<< ALIGN_W;
  assign y1_value       = CHK_W'(state_y1_q);
  assign y2_value       = CHK_W'(state_y2_q);
  assign pre_term_value = CHK_W'(state_pre_term_q);

  function automatic logic signed [CHK_W-1:0] wide_coef(input logic signed [COEF_W-1:0] coef);
    return CHK_W'(coef);
  endfunction

  // b1 * xa + b2 * xb - a2 * yb with the given set.
  function automatic logic signed [CHK_W-1:0] pre_term_of(
      input check_pre_coef_t coefs, input logic signed [CHK_W-1:0] xa,
      input logic signed [CHK_W-1:0] xb, input logic signed [CHK_W-1:0] yb);
    return wide_coef(coefs.b1) * xa + wide_coef(coefs.b2) * xb - wide_coef(coefs.a2) * yb;
  endfunction

  // Closing sum of this cycle, exact, then rounded half up and clamped.
  logic signed [CHK_W-1:0] closing_exact;
  logic signed [CHK_W-1:0] closing_rounded;
  logic                    clamp_high;
  logic                    clamp_low;
  logic                    clamped;
  logic signed [CHK_W-1:0] closing_expected;
  logic                    sample_taken;

  logic signed [CHK_W-1:0] b0_product;
  logic signed [CHK_W-1:0] a1_product;
  assign b0_product = wide_coef(active_set.b0) * in_x;
  assign a1_product = wide_coef(active_set.a1) * y1_value;
  assign closing_exact = b0_product + pre_term_value - a1_product;
  assign closing_rounded = (closing_exact + ROUND_HALF) >>> COEF_FRAC;
  assign clamp_high = closing_rounded > Y_MAX;
  assign clamp_low = closing_rounded < Y_MIN;
  assign clamped = clamp_high || clamp_low;
  assign closing_expected = clamp_high ? Y_MAX : (clamp_low ? Y_MIN : closing_rounded);
  assign sample_taken = in_slot.valid && !flush;

  // Pre-term operands of this cycle: (x, x1, y1) on a valid slot, (x1, x2, y2) on an empty swap.
  logic signed [CHK_W-1:0] pre_xa;
  logic signed [CHK_W-1:0] pre_xb;
  logic signed [CHK_W-1:0] pre_yb;
  logic signed [CHK_W-1:0] pre_term_expected;
  logic                    pre_term_written;

  assign pre_xa = in_slot.valid ? in_x : x1_value;
  assign pre_xb = in_slot.valid ? x1_value : x2_value;
  assign pre_yb = in_slot.valid ? y1_value : y2_value;
  assign pre_term_expected = pre_term_of(pre_set, pre_xa, pre_xb, pre_yb);
  assign pre_term_written = flush || in_slot.valid || in_slot.swap;

  // Assertions are armed once a reset has been seen: before it the state is random by design.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Epoch record: the b1, b2, a2 and operands the pre-term register was last formed with (zero
  // operands after reset or flush, where P is cleared), and an epoch bit. The active set's epoch
  // advances whenever the section's active register is seen to take a new value; the pre-term's
  // epoch advances when it is formed with a shadow set that differs from the active one. When a
  // sample takes P into its closing sum, both epochs must agree, the record must name the set
  // active then, and P must equal that set's pre-term of the recorded operands.
  check_coef_t                 active_last_q;
  logic                        epoch_base_q;
  logic                        epoch_active;
  check_pre_coef_t             epoch_pre_set_q;
  logic signed     [CHK_W-1:0] epoch_xa_q;
  logic signed     [CHK_W-1:0] epoch_xb_q;
  logic signed     [CHK_W-1:0] epoch_yb_q;
  logic                        epoch_pre_q;

  assign epoch_active = epoch_base_q ^ (active_set != active_last_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_last_q   <= PASSTHROUGH_SET;
      epoch_base_q    <= 1'b0;
      epoch_pre_set_q <= '0;
      epoch_xa_q      <= '0;
      epoch_xb_q      <= '0;
      epoch_yb_q      <= '0;
      epoch_pre_q     <= 1'b0;
    end else begin
      active_last_q <= active_set;
      epoch_base_q  <= epoch_active;
      if (pre_term_written) begin
        epoch_pre_set_q <= pre_set;
        epoch_pre_q <= (in_slot.swap && shadow_set != active_set) ? ~epoch_active : epoch_active;
        epoch_xa_q <= flush ? '0 : pre_xa;
        epoch_xb_q <= flush ? '0 : pre_xb;
        epoch_yb_q <= flush ? '0 : pre_yb;
      end
    end
  end

  logic epoch_set_matches;
  assign epoch_set_matches = epoch_pre_set_q == active_pre_set;

  logic signed [CHK_W-1:0] epoch_pre_term;
  assign epoch_pre_term = pre_term_of(active_pre_set, epoch_xa_q, epoch_xb_q, epoch_yb_q);

  // rst_n fell since the last rising edge. The section's flops reset at once, so a reset pulse that
  // starts and ends between two edges ends the checks in flight at the next edge, where rst_n
  // itself reads high again; a longer reset is low at that edge anyway.
  int unsigned rst_n_falls = 0;
  int unsigned rst_n_falls_at_edge = 0;
  logic        reset_since_edge;
  always @(negedge rst_n) rst_n_falls <= rst_n_falls + 1;
  always @(posedge clk) rst_n_falls_at_edge <= rst_n_falls;
  assign reset_since_edge = rst_n_falls != rst_n_falls_at_edge;

  logic checks_off;
  assign checks_off = !rst_n || reset_since_edge || !reset_seen;

  // Last cycle's values: what each register should have taken at the edge that starts this cycle.
  typedef struct packed {
    logic                       sample_taken;
    logic                       swap;
    logic                       clamped;
    logic                       sat;
    logic                       ovr;
    logic                       pre_term_written;
    logic                       hold;
    logic                       pre_term_hold;
    logic [COEF_SET_W-1:0]      shadow;
    logic [COEF_SET_W-1:0]      active;
    logic signed [CHK_W-1:0]    clamp_end;
    logic signed [CHK_W-1:0]    closing;
    logic signed [CHK_W-1:0]    pre_term;
    logic signed [X_W-1:0]      x;
    logic signed [X_W-1:0]      x1;
    logic signed [X_W-1:0]      x2;
    logic signed [SAMPLE_W-1:0] y1;
    logic signed [SAMPLE_W-1:0] y2;
    logic signed [ACC_W-1:0]    pre_term_state;
    logic                       out_ovr;
    logic                       out_sat;
  } check_last_t;

  check_last_t last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // the reset state: empty slot, nothing to compare, the passthrough set active
      last_q        <= '0;
      last_q.active <= PASSTHROUGH_SET;
    end else begin
      last_q.sample_taken     <= sample_taken;
      last_q.swap             <= in_slot.swap;
      last_q.clamped          <= clamped;
      last_q.sat              <= in_slot.sat || clamped;
      last_q.ovr              <= in_slot.ovr;
      last_q.pre_term_written <= pre_term_written && !flush;
      last_q.hold             <= !in_slot.valid && !flush;
      last_q.pre_term_hold    <= !in_slot.valid && !in_slot.swap && !flush;
      last_q.shadow           <= shadow_coef;
      last_q.active           <= active_coef_q;
      last_q.clamp_end        <= closing_exact < 0 ? Y_MIN : Y_MAX;
      last_q.closing          <= closing_expected;
      last_q.pre_term         <= pre_term_expected;
      last_q.x                <= in_x_narrow;
      last_q.x1               <= state_x1_q;
      last_q.x2               <= state_x2_q;
      last_q.y1               <= state_y1_q;
      last_q.y2               <= state_y2_q;
      last_q.pre_term_state   <= state_pre_term_q;
      last_q.out_ovr          <= out_slot.ovr;
      last_q.out_sat          <= out_slot.sat;
    end
  end

  logic state_unchanged;
  assign state_unchanged = state_x1_q == last_q.x1 && state_x2_q == last_q.x2 &&
      state_y1_q == last_q.y1 && state_y2_q == last_q.y2 && out_slot.data == last_q.y1 &&
      out_slot.ovr == last_q.out_ovr && out_slot.sat == last_q.out_sat;

  logic state_shifted;
  assign state_shifted = state_y2_q == last_q.y1 && state_x1_q == last_q.x &&
      state_x2_q == last_q.x1;

  logic output_in_range;
  assign output_in_range = CHK_W'(out_slot.data) >= Y_MIN && CHK_W'(out_slot.data) <= Y_MAX &&
      y1_value >= Y_MIN && y1_value <= Y_MAX && y2_value >= Y_MIN && y2_value <= Y_MAX;

  // Outgoing valid is the incoming valid with flush removed, one clock later; swap every clock.
  a_valid_follows :
  assert property (@(posedge clk) disable iff (checks_off) out_slot.valid == last_q.sample_taken)
  else $error("opah_biquad_checker: outgoing valid is not incoming valid & ~flush, one clock on");

  a_swap_follows :
  assert property (@(posedge clk) disable iff (checks_off) out_slot.swap == last_q.swap)
  else $error("opah_biquad_checker: outgoing swap is not the incoming swap, one clock on");

  // State and the outgoing sample hold on an empty slot; P also needs no swap.
  a_state_holds :
  assert property (@(posedge clk) disable iff (checks_off) last_q.hold |-> state_unchanged)
  else $error("opah_biquad_checker: state changed on an empty slot");

  a_pre_term_holds :
  assert property (@(posedge clk) disable iff (checks_off)
    last_q.pre_term_hold |-> state_pre_term_q == last_q.pre_term_state)
  else $error("opah_biquad_checker: pre-term changed on an empty slot without swap");

  // Saturation never wraps: the outgoing sample and the feedback state stay in [Y_MIN, Y_MAX].
  a_output_in_range :
  assert property (@(posedge clk) disable iff (checks_off) output_in_range)
  else $error("opah_biquad_checker: sample %0d outside [Y_MIN, Y_MAX]", out_slot.data);

  // The active set changes only at an edge whose incoming slot had swap, and then to the shadow.
  a_coef_holds :
  assert property (@(posedge clk) disable iff (checks_off)
    !last_q.swap |-> active_coef_q == last_q.active)
  else $error("opah_biquad_checker: active set changed without a swap");

  a_coef_swaps :
  assert property (@(posedge clk) disable iff (checks_off)
    last_q.swap |-> active_coef_q == last_q.shadow)
  else $error("opah_biquad_checker: active set is not the shadow after a swap");

  // A clamped sample is the range end on the side of the exact sum's sign.
  a_clamp_side :
  assert property (@(posedge clk) disable iff (checks_off)
    last_q.sample_taken && last_q.clamped |-> CHK_W'(out_slot.data) == last_q.clamp_end &&
        out_slot.sat)
  else
    $error(
        "opah_biquad_checker: clamped sample %0d is not the range end of its sign", out_slot.data
    );

  a_sat_set :
  assert property (@(posedge clk) disable iff (checks_off)
    section_status_sat_set == (sample_taken && clamped))
  else
    $error(
        "opah_biquad_checker: sat_set %0b against a clamp of a taken sample %0b",
        section_status_sat_set,
        sample_taken && clamped
    );

  // The closing sum, its flags and the state shift, against `*` arithmetic.
  a_closing_sum :
  assert property (@(posedge clk) disable iff (checks_off)
    last_q.sample_taken |-> CHK_W'(out_slot.data) == last_q.closing &&
        out_slot.sat == last_q.sat && out_slot.ovr == last_q.ovr && state_shifted)
  else $error("opah_biquad_checker: sample %0d, expected %0d", out_slot.data, last_q.closing);

  a_pre_term :
  assert property (@(posedge clk) disable iff (checks_off)
    last_q.pre_term_written |-> pre_term_value == last_q.pre_term)
  else $error("opah_biquad_checker: pre-term %0d, expected %0d", state_pre_term_q, last_q.pre_term);

  // Epoch: the pre-term a sample's closing sum uses was formed with the set active now.
  a_epoch :
  assert property (@(posedge clk) disable iff (checks_off)
    in_slot.valid |-> epoch_pre_q == epoch_active && epoch_set_matches &&
        pre_term_value == epoch_pre_term)
  else $error("opah_biquad_checker: the pre-term was formed with another coefficient set");

  // Flush clears the filter state and the outgoing valid.
  logic state_cleared;
  assign state_cleared = !out_slot.valid && state_x1_q == '0 && state_x2_q == '0 &&
      state_y1_q == '0 && state_y2_q == '0 && state_pre_term_q == '0;

  a_flush_clears :
  assert property (@(posedge clk) disable iff (checks_off) flush |=> state_cleared)
  else $error("opah_biquad_checker: flush left filter state");

  // In reset every register is at its reset value: state zero, the active set the passthrough.
  // Checked at the edges where the sampled reset is low, and at the first edge after a reset pulse
  // that lay between two edges (no edge has moved a flop since), from the second edge of the run
  // on: at the very first edge a flop whose reset was low from time zero has seen no reset event.
  logic reset_state;
  assign reset_state = section_out_slot_s1 == '0 && state_x1_q == '0 && state_x2_q == '0 &&
      state_y1_q == '0 && state_y2_q == '0 && state_pre_term_q == '0 &&
      active_set == PASSTHROUGH_SET;

  a_reset_values :
  assert property (@(posedge clk) (!rst_n || reset_since_edge) && reset_seen |-> reset_state)
  else $error("opah_biquad_checker: a register is not at its reset value during reset");

  c_swap_on_valid :
  cover property (@(posedge clk) disable iff (checks_off) in_slot.swap && in_slot.valid && !flush);
  c_swap_on_empty :
  cover property (@(posedge clk) disable iff (checks_off) in_slot.swap && !in_slot.valid && !flush);
  c_swap_back_to_back :
  cover property (@(posedge clk) disable iff (checks_off) in_slot.swap ##1 in_slot.swap);
  c_clamp_high :
  cover property (@(posedge clk) disable iff (checks_off) sample_taken && clamp_high);
  c_clamp_low :
  cover property (@(posedge clk) disable iff (checks_off) sample_taken && clamp_low);
  c_flush :
  cover property (@(posedge clk) disable iff (checks_off) flush && in_slot.valid);
  c_flush_with_swap :
  cover property (@(posedge clk) disable iff (checks_off) flush && in_slot.swap);

endmodule
