// opah_baseline_gate: the admission gate of the s1 slot. A trigger, or a valid sample that differs
// from the baseline by more than T while the window is full, withdraws the slot and the line and
// loads the hold counter with H; a slot is admitted unless withdrawn or held. The SHUT_LIMIT-th
// self-gating sample outside a trigger's hold since the last admission restarts the window and
// clears the hold, so the gate cannot keep the window shut for good.
module opah_baseline_gate #(
    parameter  int  DATA_W       = opah_baseline_pkg::DATA_W_DEFAULT,
    parameter  int  AVG_LOG2_MAX = opah_baseline_pkg::AVG_LOG2_MAX_DEFAULT,
    parameter  int  HOLD_MAX     = opah_baseline_pkg::HOLD_MAX_DEFAULT,
    parameter  int  SHUT_LIMIT   = opah_baseline_pkg::SHUT_LIMIT_DEFAULT,
    parameter  type slot1_t      = opah_baseline_pkg::slot1_t,
    localparam int  S_W          = opah_baseline_pkg::s_w(DATA_W, AVG_LOG2_MAX),
    localparam int  H_W          = opah_baseline_pkg::value_w(HOLD_MAX)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  slot1_t                   input_gate_slot_s1,
    input  logic                     input_all_flush_s1,
    input  logic        [DATA_W-1:0] settings_gate_threshold,
    input  logic        [   H_W-1:0] settings_gate_hold,
    input  logic                     window_gate_full,
    input  logic signed [   S_W-1:0] window_gate_baseline,
    output logic                     gate_guard_withdraw_s1,
    output logic                     gate_guard_admit_s1,
    output logic                     gate_window_restart_s1
);

  // x 2^A - b lies in +-(2^DATA_W - 1) 2^A: one bit above S_W; the comparisons against +-T 2^A
  // are one bit wider again, so neither wraps.
  localparam int DIFF_W = S_W + 1;
  localparam int CMP_W = S_W + 2;
  localparam int SHUT_W = opah_baseline_pkg::value_w(SHUT_LIMIT - 1);

  // The top also keeps SHUT_LIMIT above the admission line, so that the decision slot of a restart
  // clock is never an admitted one; the gate alone needs a limit of two at least.
  if ((SHUT_LIMIT < 2) || (SHUT_LIMIT > opah_baseline_pkg::SHUT_LIMIT_MAX)) begin : g_shut_check
    $error("opah_baseline_gate: SHUT_LIMIT must be 2 to 2^20");
  end

  logic signed [   S_W-1:0] gate_sample_scaled_s1;
  logic signed [DIFF_W-1:0] gate_diff_s1;
  logic signed [ CMP_W-1:0] gate_diff_wide_s1;
  logic signed [ CMP_W-1:0] gate_threshold_scaled;
  logic                     gate_exceed_s1;
  logic                     gate_self_s1;
  logic        [   H_W-1:0] gate_hold_q;
  logic                     gate_hold_active;
  logic        [   H_W-1:0] gate_trig_hold_q;
  logic                     gate_trig_hold_active;
  logic        [SHUT_W-1:0] gate_shut_count_q;
  logic                     gate_shut_last;
  logic                     gate_shut_counted_s1;
  logic                     gate_shut_clear_s1;

  // abs(x - S / 2^N) > T exactly, written as abs(x 2^A - b) > T 2^A with b = S 2^(A-N).
  assign gate_sample_scaled_s1 = {input_gate_slot_s1.data, {AVG_LOG2_MAX{1'b0}}};
  assign gate_diff_s1 = DIFF_W'(gate_sample_scaled_s1) - DIFF_W'(window_gate_baseline);
  assign gate_diff_wide_s1 = CMP_W'(gate_diff_s1);
  assign gate_threshold_scaled = {2'b00, settings_gate_threshold, {AVG_LOG2_MAX{1'b0}}};
  assign gate_exceed_s1 = (gate_diff_wide_s1 > gate_threshold_scaled) ||
      (gate_diff_wide_s1 < -gate_threshold_scaled);

  // No baseline before the window is full, so no self-gating; the trigger gate works throughout.
  assign gate_self_s1 = input_gate_slot_s1.valid & window_gate_full & gate_exceed_s1;
  assign gate_guard_withdraw_s1 = input_gate_slot_s1.trig | gate_self_s1;

  assign gate_hold_active = (gate_hold_q != '0);
  assign gate_guard_admit_s1 = input_gate_slot_s1.valid & ~gate_guard_withdraw_s1 &
      ~gate_hold_active;

  // The hold counts clocks, not samples; every withdraw restarts it at H. A restart of the window
  // clears it, so the samples after the restart fill the empty window.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_hold_q <= '0;
    end else if (input_all_flush_s1) begin
      gate_hold_q <= '0;
    end else if (gate_window_restart_s1) begin
      gate_hold_q <= '0;
    end else if (gate_guard_withdraw_s1) begin
      gate_hold_q <= settings_gate_hold;
    end else if (gate_hold_active) begin
      gate_hold_q <= gate_hold_q - H_W'(1);
    end
  end

  // The hold a trigger started: a triggered pulse that falls within T before it ends adds nothing
  // to the shut count, however often pulses come.
  assign gate_trig_hold_active = (gate_trig_hold_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_trig_hold_q <= '0;
    end else if (input_all_flush_s1) begin
      gate_trig_hold_q <= '0;
    end else if (input_gate_slot_s1.trig) begin
      gate_trig_hold_q <= settings_gate_hold;
    end else if (gate_trig_hold_active) begin
      gate_trig_hold_q <= gate_trig_hold_q - H_W'(1);
    end
  end

  // Only an admission shows that b still fits the input, so only an admission clears the count; a
  // trigger pauses it for its hold, so triggers that leave samples between their holds cannot keep
  // a moved baseline unfollowed.
  assign gate_shut_last = (gate_shut_count_q == SHUT_W'(SHUT_LIMIT - 1));
  assign gate_shut_counted_s1 = gate_self_s1 & ~input_gate_slot_s1.trig & ~gate_trig_hold_active;
  assign gate_window_restart_s1 = gate_shut_counted_s1 & gate_shut_last & ~input_all_flush_s1;
  assign gate_shut_clear_s1 = gate_guard_admit_s1 | gate_window_restart_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_shut_count_q <= '0;
    end else if (input_all_flush_s1) begin
      gate_shut_count_q <= '0;
    end else if (gate_shut_clear_s1) begin
      gate_shut_count_q <= '0;
    end else if (gate_shut_counted_s1) begin
      gate_shut_count_q <= gate_shut_count_q + SHUT_W'(1);
    end
  end

endmodule
