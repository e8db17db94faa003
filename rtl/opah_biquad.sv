// opah_biquad: one retimed direct-form-I biquad section, one sample per clock.
// Closing sum y = clamp(round(b0 x + P - a1 y1)) in one carry-save tree and one adder; beside it the
// pre-term P = b1 x + b2 x1 - a2 y1 for the next sample, kept at full accumulator width.
module opah_biquad #(
    parameter int DATA_W = 16,
    parameter int COEF_W = 27,
    parameter int COEF_FRAC = 24,
    parameter int GUARD_W = opah_pkg::GUARD_W_DEFAULT,
    parameter int INPUT_FRAC_W = opah_pkg::GUARD_W_DEFAULT,
    parameter type slot_t = opah_pkg::slot_t,
    parameter type coef_set_t = opah_pkg::coef_set_t
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      flush,
    input  coef_set_t shadow_coef,
    input  slot_t     section_in_slot_s0,
    output slot_t     section_out_slot_s1,
    output logic      section_status_sat_set
);

  localparam int SAMPLE_W = DATA_W + GUARD_W;
  // Section input width: section 0 keeps only the integer ADC sample.
  localparam int X_W = DATA_W + INPUT_FRAC_W;
  // Zero fraction bits that align a narrow input's products with the internal format.
  localparam int ALIGN_W = GUARD_W - INPUT_FRAC_W;
  localparam int ACC_W = opah_pkg::acc_width(COEF_W, SAMPLE_W);
  localparam int X_PROD_W = ACC_W - ALIGN_W;
  localparam int PP_ROWS = (COEF_W + 1) / 2 + 1;
  // Closing tree: b0 x and -a1 y1 rows, the pre-term and one constant row.
  localparam int CLOSE_ROWS = PP_ROWS + PP_ROWS + 2;
  // Pre-term tree: b1 xa, b2 xb and -a2 yb rows and one constant row.
  localparam int PRE_ROWS = PP_ROWS + PP_ROWS + PP_ROWS + 1;
  localparam int ROUND_W = ACC_W - COEF_FRAC;

  // Merged constants: the Booth sign extensions of every product in a tree, and in the closing
  // tree also the half-LSB that makes the truncation below a round half up.
  localparam logic [ACC_W-1:0] X_SIGN_CONST = ACC_W'(opah_pkg::booth_sign_const(
      X_W, COEF_W, X_PROD_W
  )) << ALIGN_W;
  localparam logic [ACC_W-1:0] Y_SIGN_CONST = ACC_W'(opah_pkg::booth_sign_const(
      SAMPLE_W, COEF_W, ACC_W
  ));
  localparam logic [ACC_W-1:0] ROUND_HALF = ACC_W'(1) << (COEF_FRAC - 1);
  localparam logic [ACC_W-1:0] CLOSE_CONST = ROUND_HALF + X_SIGN_CONST + Y_SIGN_CONST;
  localparam logic [ACC_W-1:0] PRE_CONST = X_SIGN_CONST + X_SIGN_CONST + Y_SIGN_CONST;

  // Clamp range of the rounded sum: -2^(DATA_W-1) and 2^(DATA_W-1) - 1 in integer units.
  localparam logic signed [ROUND_W-1:0] Y_MIN = -(ROUND_W'(1) << (SAMPLE_W - 1));
  localparam logic signed [ROUND_W-1:0] Y_MAX =
      (ROUND_W'(1) << (SAMPLE_W - 1)) - (ROUND_W'(1) << GUARD_W);

  // Reset set: unity passthrough.
  localparam logic signed [COEF_W-1:0] COEF_ONE = COEF_W'(1) << COEF_FRAC;
  localparam coef_set_t COEF_PASSTHROUGH = '{b0: COEF_ONE, b1: '0, b2: '0, a1: '0, a2: '0};

  if (INPUT_FRAC_W < 0 || INPUT_FRAC_W > GUARD_W) begin : g_bad_input_frac
    $error("opah_biquad: INPUT_FRAC_W must be between 0 and GUARD_W");
  end
  if (ACC_W > 128) begin : g_bad_acc_width
    $error("opah_biquad: the Booth sign constant is at most 128 bits wide");
  end

  coef_set_t                                  active_coef_q;
  logic signed [       X_W-1:0]               state_x1_q;
  logic signed [       X_W-1:0]               state_x2_q;
  logic signed [  SAMPLE_W-1:0]               state_y1_q;
  logic signed [  SAMPLE_W-1:0]               state_y2_q;
  logic signed [     ACC_W-1:0]               state_pre_term_q;

  logic signed [       X_W-1:0]               section_x_s0;
  logic                                       section_accept_s0;
  logic                                       section_pre_term_load_s0;
  logic                                       section_clamped_s0;

  logic        [   PP_ROWS-1:0][X_PROD_W-1:0] close_b0_rows;
  logic        [   PP_ROWS-1:0][   ACC_W-1:0] close_a1_rows;
  logic        [CLOSE_ROWS-1:0][   ACC_W-1:0] close_tree_rows;
  logic        [     ACC_W-1:0]               close_sum_row;
  logic        [     ACC_W-1:0]               close_carry_row;
  logic signed [     ACC_W-1:0]               close_acc_s0;
  logic signed [   ROUND_W-1:0]               close_round_s0;
  logic                                       close_clamp_high_s0;
  logic                                       close_clamp_low_s0;
  logic signed [  SAMPLE_W-1:0]               close_y_s0;

  logic signed [       X_W-1:0]               pre_xa_s0;
  logic signed [       X_W-1:0]               pre_xb_s0;
  logic signed [  SAMPLE_W-1:0]               pre_yb_s0;
  logic signed [    COEF_W-1:0]               pre_b1_s0;
  logic signed [    COEF_W-1:0]               pre_b2_s0;
  logic signed [    COEF_W-1:0]               pre_a2_s0;
  logic        [   PP_ROWS-1:0][X_PROD_W-1:0] pre_b1_rows;
  logic        [   PP_ROWS-1:0][X_PROD_W-1:0] pre_b2_rows;
  logic        [   PP_ROWS-1:0][   ACC_W-1:0] pre_a2_rows;
  logic        [  PRE_ROWS-1:0][   ACC_W-1:0] pre_tree_rows;
  logic        [     ACC_W-1:0]               pre_sum_row;
  logic        [     ACC_W-1:0]               pre_carry_row;
  logic signed [     ACC_W-1:0]               pre_term_s0;

  logic                                       section_out_valid_s1;
  logic                                       section_out_swap_s1;
  logic                                       section_out_ovr_s1;
  logic                                       section_out_sat_s1;

  // Section 0 takes the top DATA_W bits: the integer ADC sample.
  assign section_x_s0 = section_in_slot_s0.data[SAMPLE_W-1-:X_W];

  if (ALIGN_W > 0) begin : g_narrow_input
    // The input stage fills these fraction bits with zeros; section 0 does not multiply them.
    logic unused_input_fraction;
    assign unused_input_fraction = ^section_in_slot_s0.data[ALIGN_W-1:0];
  end

  // A flushed sample is dropped: it updates no state and sets no flag.
  assign section_accept_s0 = section_in_slot_s0.valid & ~flush;
  // A swap in an empty slot recomputes P with the new set for the state the next sample sees.
  assign section_pre_term_load_s0 = section_in_slot_s0.valid | section_in_slot_s0.swap;

  // ---------------------------------------------------------------------------------------------
  // Closing path (the loop): active b0 and a1 always, also in a swap cycle.

  opah_booth_pp #(
      .MCAND_W (X_W),
      .MPLIER_W(COEF_W),
      .PROD_W  (X_PROD_W)
  ) u_close_b0_pp (
      .booth_mcand (section_x_s0),
      .booth_mplier(active_coef_q.b0),
      .booth_negate(1'b0),
      .booth_rows  (close_b0_rows)
  );

  // -a1 y1 by inverted digit signs: no negation of y1, no overflow at a1 = -4.
  opah_booth_pp #(
      .MCAND_W (SAMPLE_W),
      .MPLIER_W(COEF_W),
      .PROD_W  (ACC_W)
  ) u_close_a1_pp (
      .booth_mcand (state_y1_q),
      .booth_mplier(active_coef_q.a1),
      .booth_negate(1'b1),
      .booth_rows  (close_a1_rows)
  );

  for (genvar row = 0; row < PP_ROWS; row++) begin : g_close_rows
    if (ALIGN_W > 0) begin : g_align
      assign close_tree_rows[row] = {close_b0_rows[row], {ALIGN_W{1'b0}}};
    end else begin : g_no_align
      assign close_tree_rows[row] = close_b0_rows[row];
    end
    assign close_tree_rows[PP_ROWS+row] = close_a1_rows[row];
  end
  assign close_tree_rows[CLOSE_ROWS-2] = state_pre_term_q;
  assign close_tree_rows[CLOSE_ROWS-1] = CLOSE_CONST;

  opah_csa_tree #(
      .ROWS (CLOSE_ROWS),
      .WIDTH(ACC_W)
  ) u_close_tree (
      .csa_in_rows  (close_tree_rows),
      .csa_sum_row  (close_sum_row),
      .csa_carry_row(close_carry_row)
  );

  // The one carry-propagate addition in the loop; the rounding half is already in the sum, so the
  // rounding is the arithmetic shift by COEF_FRAC, a wire selection.
  assign close_acc_s0   = close_sum_row + close_carry_row;
  assign close_round_s0 = close_acc_s0[ACC_W-1:COEF_FRAC];

  // The fraction bits below the output LSB are dropped by the rounding.
  logic unused_close_fraction;
  assign unused_close_fraction = ^close_acc_s0[COEF_FRAC-1:0];

  assign close_clamp_high_s0 = close_round_s0 > Y_MAX;
  assign close_clamp_low_s0 = close_round_s0 < Y_MIN;

  always_comb begin
    if (close_clamp_high_s0) begin
      close_y_s0 = Y_MAX[SAMPLE_W-1:0];
    end else if (close_clamp_low_s0) begin
      close_y_s0 = Y_MIN[SAMPLE_W-1:0];
    end else begin
      close_y_s0 = close_round_s0[SAMPLE_W-1:0];
    end
  end

  assign section_clamped_s0 = section_accept_s0 & (close_clamp_high_s0 | close_clamp_low_s0);
  assign section_status_sat_set = section_clamped_s0;

  // ---------------------------------------------------------------------------------------------
  // Pre-term path, off the loop: operands (x, x1, y1) with a sample, (x1, x2, y2) for a swap in an
  // empty slot; the shadow b1, b2, a2 in a swap cycle.

  assign pre_xa_s0 = section_in_slot_s0.valid ? section_x_s0 : state_x1_q;
  assign pre_xb_s0 = section_in_slot_s0.valid ? state_x1_q : state_x2_q;
  assign pre_yb_s0 = section_in_slot_s0.valid ? state_y1_q : state_y2_q;
  assign pre_b1_s0 = section_in_slot_s0.swap ? shadow_coef.b1 : active_coef_q.b1;
  assign pre_b2_s0 = section_in_slot_s0.swap ? shadow_coef.b2 : active_coef_q.b2;
  assign pre_a2_s0 = section_in_slot_s0.swap ? shadow_coef.a2 : active_coef_q.a2;

  opah_booth_pp #(
      .MCAND_W (X_W),
      .MPLIER_W(COEF_W),
      .PROD_W  (X_PROD_W)
  ) u_pre_b1_pp (
      .booth_mcand (pre_xa_s0),
      .booth_mplier(pre_b1_s0),
      .booth_negate(1'b0),
      .booth_rows  (pre_b1_rows)
  );

  opah_booth_pp #(
      .MCAND_W (X_W),
      .MPLIER_W(COEF_W),
      .PROD_W  (X_PROD_W)
  ) u_pre_b2_pp (
      .booth_mcand (pre_xb_s0),
      .booth_mplier(pre_b2_s0),
      .booth_negate(1'b0),
      .booth_rows  (pre_b2_rows)
  );

  opah_booth_pp #(
      .MCAND_W (SAMPLE_W),
      .MPLIER_W(COEF_W),
      .PROD_W  (ACC_W)
  ) u_pre_a2_pp (
      .booth_mcand (pre_yb_s0),
      .booth_mplier(pre_a2_s0),
      .booth_negate(1'b1),
      .booth_rows  (pre_a2_rows)
  );

  for (genvar row = 0; row < PP_ROWS; row++) begin : g_pre_rows
    if (ALIGN_W > 0) begin : g_align
      assign pre_tree_rows[row] = {pre_b1_rows[row], {ALIGN_W{1'b0}}};
      assign pre_tree_rows[PP_ROWS+row] = {pre_b2_rows[row], {ALIGN_W{1'b0}}};
    end else begin : g_no_align
      assign pre_tree_rows[row] = pre_b1_rows[row];
      assign pre_tree_rows[PP_ROWS+row] = pre_b2_rows[row];
    end
    assign pre_tree_rows[PP_ROWS+PP_ROWS+row] = pre_a2_rows[row];
  end
  assign pre_tree_rows[PRE_ROWS-1] = PRE_CONST;

  opah_csa_tree #(
      .ROWS (PRE_ROWS),
      .WIDTH(ACC_W)
  ) u_pre_tree (
      .csa_in_rows  (pre_tree_rows),
      .csa_sum_row  (pre_sum_row),
      .csa_carry_row(pre_carry_row)
  );

  assign pre_term_s0 = pre_sum_row + pre_carry_row;

  // ---------------------------------------------------------------------------------------------
  // State and the outgoing slot.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_x1_q <= '0;
      state_x2_q <= '0;
      state_y1_q <= '0;
      state_y2_q <= '0;
    end else if (flush) begin
      state_x1_q <= '0;
      state_x2_q <= '0;
      state_y1_q <= '0;
      state_y2_q <= '0;
    end else if (section_in_slot_s0.valid) begin
      state_x1_q <= section_x_s0;
      state_x2_q <= state_x1_q;
      state_y1_q <= close_y_s0;
      state_y2_q <= state_y1_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_pre_term_q <= '0;
    end else if (flush) begin
      state_pre_term_q <= '0;
    end else if (section_pre_term_load_s0) begin
      state_pre_term_q <= pre_term_s0;
    end
  end

  // The swap loads the whole set at the edge that ends its cycle, also in a flush cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_coef_q <= COEF_PASSTHROUGH;
    end else if (section_in_slot_s0.swap) begin
      active_coef_q <= shadow_coef;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      section_out_valid_s1 <= 1'b0;
      section_out_swap_s1  <= 1'b0;
    end else begin
      section_out_valid_s1 <= section_accept_s0;
      section_out_swap_s1  <= section_in_slot_s0.swap;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      section_out_ovr_s1 <= 1'b0;
      section_out_sat_s1 <= 1'b0;
    end else if (section_accept_s0) begin
      section_out_ovr_s1 <= section_in_slot_s0.ovr;
      section_out_sat_s1 <= section_in_slot_s0.sat | section_clamped_s0;
    end
  end

  assign section_out_slot_s1.valid = section_out_valid_s1;
  assign section_out_slot_s1.swap  = section_out_swap_s1;
  assign section_out_slot_s1.ovr   = section_out_ovr_s1;
  assign section_out_slot_s1.sat   = section_out_sat_s1;
  assign section_out_slot_s1.data  = state_y1_q;

endmodule
