// divider_harness: formal harness on opah_cfd_divider alone. Every legal pair (a > 0 >= c(n))
// leaves FINE_W + 1 edges after its start with floor(2^FINE_W a / (a - c(n))) mod 2^FINE_W, in
// order; the quotient holds between divisions and is 0 in reset. The reference is restoring
// division of the pair the harness kept (or `/`), or with STAGE_LEMMAS the harness's own
// pipelined restoring division with lemmas on the stage registers, read by name.
module divider_harness #(
    parameter int C_W          = 13,
    parameter int FINE_W       = 4,
    parameter bit STAGE_LEMMAS = 0,
    // 1: the reference quotient of the kept pair by Yosys's division operator instead
    parameter bit USE_DIVIDE   = 0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start,
    input logic signed [C_W-1:0] a,
    input logic signed [C_W-1:0] c_now
);

  // Start edge to the edge that loads the quotient register.
  localparam int LATENCY = FINE_W + 1;
  // The divisor a - c(n) < 2^C_W and the restoring remainder, doubled, below 2^(C_W+1).
  localparam int WIDE_W = C_W + 2;

  logic              quotient_valid;
  logic [FINE_W-1:0] quotient;

  opah_cfd_divider #(
      .C_W   (C_W),
      .FINE_W(FINE_W)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .arming_divider_start_s2(start),
      .arming_divider_a_s2    (a),
      .signal_divider_c_s2    (c_now),
      .divider_quotient_valid (quotient_valid),
      .divider_quotient       (quotient)
  );

  // History registers: entry i holds the start and the operands of the clock i + 1 before. Their
  // initial values hold in the first proof step only, which is forced into reset; the divider's
  // flops start unconstrained, so the base case shows that reset clears them.
  logic                        started_q = 1'b0;
  logic [LATENCY-1:0]          start_hist_q = '0;
  logic [LATENCY-1:0][C_W-1:0] a_hist_q = '0;
  logic [LATENCY-1:0][C_W-1:0] c_hist_q = '0;
  logic [ FINE_W-1:0]          quotient_d1_q = '0;
  logic [ FINE_W-1:0]          quotient_restoring;
  logic [ FINE_W-1:0]          quotient_expected;

  always_ff @(posedge clk) begin
    started_q     <= 1'b1;
    quotient_d1_q <= quotient;
    // a reset loses every division in flight
    start_hist_q  <= rst_n ? {start_hist_q[LATENCY-2:0], start} : '0;
    a_hist_q      <= {a_hist_q[LATENCY-2:0], a};
    c_hist_q      <= {c_hist_q[LATENCY-2:0], c_now};
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    // the arming unit starts a division only for a crossing: a = c(n-1) > 0 >= c(n)
    if (start) begin
      assume (a > 0 && c_now <= 0);
    end
  end

  // The pair that entered LATENCY clocks ago, whose quotient leaves now, and its divisor.
  localparam int DIVIDE_W = C_W + FINE_W + 1;
  logic signed [  WIDE_W-1:0] kept_a;
  logic signed [  WIDE_W-1:0] kept_c;
  logic signed [  WIDE_W-1:0] kept_divisor;
  logic        [DIVIDE_W-1:0] quotient_divide;
  assign kept_a       = WIDE_W'(signed'(a_hist_q[LATENCY-1]));
  assign kept_c       = WIDE_W'(signed'(c_hist_q[LATENCY-1]));
  assign kept_divisor = kept_a - kept_c;

  // Restoring division of the kept pair: the remainder stays in [0, d); the bit is 1 when the
  // doubled remainder reaches d, which is then subtracted. The first step (a >= d, only for
  // c(n) = 0) gives the bit of weight 2^FINE_W, dropped by the modulo.
  always_comb begin
    logic signed [WIDE_W-1:0] remainder;
    remainder = kept_a;
    if (remainder >= kept_divisor) begin
      remainder = remainder - kept_divisor;
    end
    for (int bit_index = FINE_W - 1; bit_index >= 0; bit_index--) begin
      remainder = remainder <<< 1;
      quotient_restoring[bit_index] = (remainder >= kept_divisor);
      if (quotient_restoring[bit_index]) begin
        remainder = remainder - kept_divisor;
      end
    end
  end

  // The same by Yosys's division operator, for USE_DIVIDE.
  assign quotient_divide = (DIVIDE_W'(kept_a) << FINE_W) / DIVIDE_W'(kept_divisor);

  // The harness's own restoring divider, one step a stage beside the block's: stage j holds the
  // divisor d, restoring division's trial value t_j = 2 r'_(j-1) - d (t_0 = a - d = c(n)) and
  // the bits q_1 .. q_j; the remainder r'_j is t_j, or t_j + d when t_j < 0.
  typedef struct packed {
    logic                     valid;
    logic signed [WIDE_W-1:0] divisor;
    logic signed [WIDE_W-1:0] trial;
    logic [FINE_W-1:0]        bits;
  } step_t;

  step_t [FINE_W:0] step_q = '0;
  step_t [FINE_W:0] step_next;

  always_comb begin
    step_next[0].valid   = rst_n && start;
    step_next[0].divisor = WIDE_W'(a) - WIDE_W'(c_now);
    step_next[0].trial   = WIDE_W'(c_now);
    step_next[0].bits    = '0;
    for (int stage = 1; stage <= FINE_W; stage++) begin
      logic signed [WIDE_W-1:0] doubled;
      doubled = (step_q[stage-1].trial >= 0) ? step_q[stage-1].trial <<< 1 :
          (step_q[stage-1].trial + step_q[stage-1].divisor) <<< 1;
      step_next[stage].valid = rst_n && step_q[stage-1].valid;
      step_next[stage].divisor = step_q[stage-1].divisor;
      step_next[stage].trial = doubled - step_q[stage-1].divisor;
      step_next[stage].bits    = (step_q[stage-1].bits << 1) |
          FINE_W'(doubled >= step_q[stage-1].divisor);
    end
  end

  always_ff @(posedge clk) begin
    step_q <= step_next;
  end

  // With the stage lemmas the quotient is compared with the harness's pipeline; without them with
  // the restoring division (or `/`) of the kept pair.
  always_comb begin
    if (STAGE_LEMMAS) begin
      quotient_expected = step_q[FINE_W].bits;
    end else if (USE_DIVIDE) begin
      quotient_expected = quotient_divide[FINE_W-1:0];
    end else begin
      quotient_expected = quotient_restoring;
    end
  end

  if (STAGE_LEMMAS) begin : g_lemmas
    localparam int DEN_W = opah_cfd_pkg::den_w(C_W);

    always_comb begin
      // the input register holds the pair of the clock before
      l_input_valid : assert (u_dut.div_valid_d0 == (rst_n && step_q[0].valid));
      if (rst_n && step_q[0].valid) begin
        l_input_pair : assert (u_dut.div_a_d0 == a_hist_q[0] && u_dut.div_c_d0 == c_hist_q[0]);
      end
    end

    for (genvar stage = 0; stage <= FINE_W; stage++) begin : g_stage
      logic signed [WIDE_W-1:0] pair_a;
      logic signed [WIDE_W-1:0] pair_c;
      logic                     trial_in_range;
      assign pair_a = WIDE_W'(signed'(a_hist_q[stage]));
      assign pair_c = WIDE_W'(signed'(c_hist_q[stage]));
      assign trial_in_range = step_q[stage].trial >= -step_q[stage].divisor &&
          step_q[stage].trial < step_q[stage].divisor;
      always_comb begin
        l_step_valid : assert (step_q[stage].valid == start_hist_q[stage]);
        if (step_q[stage].valid) begin
          // the kept pair of this stage is legal, as it was when it entered, and is the stage's
          l_step_legal : assert (pair_a > 0 && pair_c <= 0);
          l_step_pair : assert (step_q[stage].divisor == pair_a - pair_c);
          // -d <= t_j < d: the steps never overflow
          l_step_range : assert (trial_in_range);
        end
      end
      if (stage >= 1) begin : g_block
        logic block_valid;
        assign block_valid = u_dut.g_stage[stage].stage_valid_d;
        always_comb begin
          l_stage_valid : assert (block_valid == (rst_n && step_q[stage].valid));
          if (rst_n && step_q[stage].valid) begin
            l_stage_bits :
            assert (u_dut.g_stage[stage].stage_quot_d == step_q[stage].bits[stage-1:0]);
          end
        end
      end
      // the block's partial remainder r_j is the trial value, its divisor d
      if (stage >= 1 && stage < FINE_W) begin : g_carry
        logic        [ DEN_W-1:0] block_divisor;
        logic signed [WIDE_W-1:0] block_remainder;
        assign block_divisor   = u_dut.g_stage[stage].g_carry.stage_den_d;
        assign block_remainder = WIDE_W'(signed'(u_dut.g_stage[stage].g_carry.stage_rem_d));
        always_comb begin
          if (rst_n && step_q[stage].valid) begin
            l_stage_divisor : assert (block_divisor == DEN_W'(step_q[stage].divisor));
            l_stage_remainder : assert (block_remainder == step_q[stage].trial);
          end
        end
      end
    end
  end

  always_comb begin
    // a quotient leaves exactly LATENCY edges after each start with no reset between: one per
    // division, in order; none in reset
    a_divider_latency : assert (quotient_valid == (rst_n && start_hist_q[LATENCY-1]));
    if (quotient_valid) begin
      a_divider_quotient : assert (quotient == quotient_expected);
    end
    if (!rst_n) begin
      a_divider_reset : assert (quotient == '0);
    end
    // the quotient register holds between divisions
    if (rst_n && started_q && !quotient_valid) begin
      a_divider_holds : assert (quotient == quotient_d1_q);
    end
  end

endmodule
