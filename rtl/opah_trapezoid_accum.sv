// opah_trapezoid_accum: the two accumulators, modular as in a cascaded integrator-comb filter.
// p(n) = p(n-1) + d(n) at edge 3; S(n) = S(n-1) + p(n) 2^DECAY_FRAC + Mi d(n) at edge 4, its three
// rows through one 3:2 row into one carry-propagate adder. S(n) goes to the two scales in the same
// cycle; the trapezoid stream's valid is registered with it.
module opah_trapezoid_accum #(
    parameter int DATA_W = opah_trapezoid_pkg::DATA_W_DEFAULT,
    parameter int RISE_MAX = opah_trapezoid_pkg::RISE_MAX_DEFAULT,
    parameter int FLAT_MAX = opah_trapezoid_pkg::FLAT_MAX_DEFAULT,
    parameter int DECAY_W = opah_trapezoid_pkg::DECAY_W_DEFAULT,
    parameter int DECAY_FRAC = opah_trapezoid_pkg::DECAY_FRAC_DEFAULT,
    parameter type slot2_t = opah_trapezoid_pkg::slot2_t,
    parameter type slot3_t = opah_trapezoid_pkg::slot3_t,
    localparam int D_W = opah_trapezoid_pkg::d_w(DATA_W),
    localparam int P_W = opah_trapezoid_pkg::p_w(DATA_W, RISE_MAX),
    localparam int MD_W = opah_trapezoid_pkg::md_w(DECAY_W, DATA_W),
    localparam int S_W = opah_trapezoid_pkg::s_w(DATA_W, RISE_MAX, FLAT_MAX, DECAY_W, DECAY_FRAC)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  input_all_flush_s1,
    input  slot2_t                comb_accum_slot_s2,
    input  slot3_t                mult_accum_slot_s3,
    // S(n) of the sample in s3, for the scales, and the trapezoid scale's load.
    output logic signed [S_W-1:0] accum_scale_sum_s3,
    output logic                  accum_scale_load_s3,
    output logic                  accum_out_valid_s4
);

  if ($bits(comb_accum_slot_s2.data) != D_W) begin : g_d_width_check
    $error("opah_trapezoid_accum: slot2_t data must be D_W bits wide");
  end
  if ($bits(mult_accum_slot_s3.data) != MD_W) begin : g_md_width_check
    $error("opah_trapezoid_accum: slot3_t data must be MD_W bits wide");
  end

  logic signed [P_W-1:0] accum_p_q;
  logic signed [P_W-1:0] accum_d_row_s2;
  logic signed [S_W-1:0] accum_s_q;
  logic                  accum_p_take_s2;
  logic                  accum_s_take_s3;
  logic signed [P_W-1:0] accum_p_next_s2;
  logic signed [S_W-1:0] accum_p_row_s3;
  logic signed [S_W-1:0] accum_md_row_s3;
  logic        [S_W-1:0] accum_sum_row_s3;
  logic        [S_W-1:0] accum_carry_row_s3;

  // The triggers are the peak capture's.
  logic                  unused_accum_slot_trig;
  assign unused_accum_slot_trig = comb_accum_slot_s2.trig ^ mult_accum_slot_s3.trig;

  // A flush drops the samples in s2 and s3 and restarts both sums at 0.
  assign accum_p_take_s2 = comb_accum_slot_s2.valid & ~input_all_flush_s1;
  assign accum_s_take_s3 = mult_accum_slot_s3.valid & ~input_all_flush_s1;

  // Modulo 2^P_W: d sign-extended to P_W bits, or cut to them where P_W is not the wider (small
  // RISE_MAX: the bits cut are then copies of the sign of every sum).
  if (P_W > D_W) begin : g_d_extend
    assign accum_d_row_s2 = P_W'(comb_accum_slot_s2.data);
  end else begin : g_d_cut
    assign accum_d_row_s2 = comb_accum_slot_s2.data[P_W-1:0];
    if (P_W < D_W) begin : g_d_dropped
      logic unused_accum_d_top;
      assign unused_accum_d_top = ^comb_accum_slot_s2.data[D_W-1:P_W];
    end
  end

  assign accum_p_next_s2 = accum_p_q + accum_d_row_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accum_p_q <= '0;
    end else if (input_all_flush_s1) begin
      accum_p_q <= '0;
    end else if (accum_p_take_s2) begin
      accum_p_q <= accum_p_next_s2;
    end
  end

  // The p state changes only with a valid s2 sample, so while sample n is in s3 it holds p(n).
  // Both rows are exact values, taken modulo 2^S_W (Mi d can be the wider at small maxima).
  assign accum_p_row_s3 = S_W'(accum_p_q) <<< DECAY_FRAC;
  if (S_W > MD_W) begin : g_md_extend
    assign accum_md_row_s3 = S_W'(mult_accum_slot_s3.data);
  end else begin : g_md_cut
    assign accum_md_row_s3 = mult_accum_slot_s3.data[S_W-1:0];
    if (S_W < MD_W) begin : g_md_dropped
      logic unused_accum_md_top;
      assign unused_accum_md_top = ^mult_accum_slot_s3.data[MD_W-1:S_W];
    end
  end

  opah_csa_3to2 #(
      .WIDTH(S_W)
  ) u_sum_csa (
      .csa_a_row    (accum_s_q),
      .csa_b_row    (accum_p_row_s3),
      .csa_c_row    (accum_md_row_s3),
      .csa_sum_row  (accum_sum_row_s3),
      .csa_carry_row(accum_carry_row_s3)
  );

  // The one carry-propagate addition of the loop, modulo 2^S_W.
  assign accum_scale_sum_s3 = accum_sum_row_s3 + accum_carry_row_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accum_s_q <= '0;
    end else if (input_all_flush_s1) begin
      accum_s_q <= '0;
    end else if (accum_s_take_s3) begin
      accum_s_q <= accum_scale_sum_s3;
    end
  end

  assign accum_scale_load_s3 = accum_s_take_s3;

  // The trapezoid stream's valid, every clock, with the scales' output registers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accum_out_valid_s4 <= 1'b0;
    end else begin
      accum_out_valid_s4 <= accum_s_take_s3;
    end
  end

endmodule
