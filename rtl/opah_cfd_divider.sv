// opah_cfd_divider: pipelined non-restoring divider, Q = floor(2^FINE_W a / (a - c)) for
// a > 0 >= c. An input register, then FINE_W stages of one quotient bit each with registers
// between them; a new division may enter every clock. The quotient, Q mod 2^FINE_W, leaves
// FINE_W + 1 edges after its start (FINE_W after the input register) and holds between divisions.
module opah_cfd_divider #(
    parameter  int C_W    = opah_cfd_pkg::C_W_DEFAULT,
    parameter  int FINE_W = opah_cfd_pkg::FINE_W_DEFAULT,
    localparam int DEN_W  = opah_cfd_pkg::den_w(C_W),
    localparam int REM_W  = opah_cfd_pkg::rem_w(C_W)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     arming_divider_start_s2,
    input  logic signed [   C_W-1:0] arming_divider_a_s2,
    input  logic signed [   C_W-1:0] signal_divider_c_s2,
    output logic                     divider_quotient_valid,
    output logic        [FINE_W-1:0] divider_quotient
);

  if (C_W < 2 || FINE_W < 1) begin : g_range_check
    $error("opah_cfd_divider: C_W must be at least 2 and FINE_W at least 1");
  end

  // Stage 0, the input register: a = c(n-1) and c(n) of the crossing.
  logic                    div_valid_d0;
  logic signed [  C_W-1:0] div_a_d0;
  logic signed [  C_W-1:0] div_c_d0;

  // Stage 1: d = a - c and r_1 side by side, from r_0 = c = a - d.
  logic signed [REM_W-1:0] div_a_wide_d0;
  logic signed [REM_W-1:0] div_c_wide_d0;
  logic        [REM_W-1:0] div_den_wide_d0;
  logic        [REM_W-1:0] div_rem_first_d0;
  // d < 2^C_W: the top bit of its REM_W-bit difference is always 0.
  logic                    unused_div_den_top;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_valid_d0 <= 1'b0;
    end else begin
      div_valid_d0 <= arming_divider_start_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_a_d0 <= '0;
      div_c_d0 <= '0;
    end else if (arming_divider_start_s2) begin
      div_a_d0 <= arming_divider_a_s2;
      div_c_d0 <= signal_divider_c_s2;
    end
  end

  assign div_a_wide_d0 = REM_W'(div_a_d0);
  assign div_c_wide_d0 = REM_W'(div_c_d0);
  assign div_den_wide_d0 = div_a_wide_d0 - div_c_wide_d0;
  assign unused_div_den_top = div_den_wide_d0[REM_W-1];
  // r_0 < 0 (c < 0): r_1 = 2 r_0 + d = a + c; r_0 = 0 (c = 0, d = a): r_1 = -d = -a.
  assign div_rem_first_d0 = div_c_d0[C_W-1] ? div_a_wide_d0 + div_c_wide_d0 : -div_a_wide_d0;

  // Stage j works in the j-th clock after the input register; its register holds the divisor,
  // r_j and the quotient bits q_1 .. q_j, the last stage's only the quotient.
  for (genvar stage = 1; stage <= FINE_W; stage++) begin : g_stage
    logic             stage_in_valid;
    logic [DEN_W-1:0] stage_den;
    logic [REM_W-1:0] stage_rem_next;
    logic [stage-1:0] stage_quot_next;
    logic             stage_valid_d;
    logic [stage-1:0] stage_quot_d;

    if (stage == 1) begin : g_first
      assign stage_in_valid  = div_valid_d0;
      assign stage_den       = div_den_wide_d0[DEN_W-1:0];
      assign stage_rem_next  = div_rem_first_d0;
      assign stage_quot_next = ~stage_rem_next[REM_W-1];
    end else begin : g_next
      logic [REM_W-1:0] stage_rem_prev;
      logic             stage_subtract;
      logic [REM_W-1:0] stage_addend;
      logic [  REM_W:0] stage_trial;
      // Below the LSB the +1 only makes its carry: the bit itself is always 0.
      logic             unused_stage_trial_low;

      assign stage_in_valid = g_stage[stage-1].stage_valid_d;
      assign stage_den = g_stage[stage-1].g_carry.stage_den_d;
      assign stage_rem_prev = g_stage[stage-1].g_carry.stage_rem_d;
      // r_j = 2 r_(j-1) - d for r_(j-1) >= 0, else 2 r_(j-1) + d: one adder whose operation is
      // the sign bit of a register, the subtraction's +1 entering below the LSB.
      assign stage_subtract = ~stage_rem_prev[REM_W-1];
      assign stage_addend = REM_W'(stage_den) ^ {REM_W{stage_subtract}};
      assign stage_trial = {stage_rem_prev[REM_W-2:0], 1'b0, stage_subtract} +
          {stage_addend, stage_subtract};
      assign stage_rem_next = stage_trial[REM_W:1];
      assign unused_stage_trial_low = stage_trial[0];
      assign stage_quot_next = {g_stage[stage-1].stage_quot_d, ~stage_rem_next[REM_W-1]};
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid_d <= 1'b0;
      end else begin
        stage_valid_d <= stage_in_valid;
      end
    end

    // q_j = [r_j >= 0]: the bits are restoring division's, read from the remainders' signs.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_quot_d <= '0;
      end else if (stage_in_valid) begin
        stage_quot_d <= stage_quot_next;
      end
    end

    if (stage < FINE_W) begin : g_carry
      logic [DEN_W-1:0] stage_den_d;
      logic [REM_W-1:0] stage_rem_d;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage_den_d <= '0;
          stage_rem_d <= '0;
        end else if (stage_in_valid) begin
          stage_den_d <= stage_den;
          stage_rem_d <= stage_rem_next;
        end
      end
    end else begin : g_last
      // The last stage needs only the sign of r_FINE_W; no restoring step follows.
      logic unused_stage_rem;
      assign unused_stage_rem = ^{stage_den, stage_rem_next[REM_W-2:0]};
    end
  end

  assign divider_quotient_valid = g_stage[FINE_W].stage_valid_d;
  assign divider_quotient       = g_stage[FINE_W].stage_quot_d;

endmodule
