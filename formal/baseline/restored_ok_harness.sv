// restored_ok_harness: formal harness on opah_baseline, the start of restoration in pin terms. The
// harness counts out_admitted since the last reset, capture or shut-limit restart (restarting at
// edge t + 3 for a capture on the pins of t, at edge c + 2 for a restart in s1 clock c: the outputs
// show the window of the clock before) with its own N from the pins. restored_ok never high before
// 2^N admissions; exactly, out_valid with the count at 2^N or more; baseline_valid exactly the
// count at 2^N or more. The restart is the gate's output, read by name (the shut_bound proof shows
// when it comes); no sample admitted before a restart reaches the outputs after it.
module restored_ok_harness #(
    parameter  int DATA_W        = 8,
    parameter  int AVG_LOG2_MAX  = 3,
    parameter  int PRE_GUARD_MAX = 3,
    parameter  int HOLD_MAX      = 15,
    parameter  int SHUT_LIMIT    = 32,
    localparam int S_W           = opah_baseline_pkg::s_w(DATA_W, AVG_LOG2_MAX),
    localparam int AVG_PIN_W     = opah_baseline_pkg::pin_w(AVG_LOG2_MAX),
    localparam int GUARD_PIN_W   = opah_baseline_pkg::pin_w(PRE_GUARD_MAX),
    localparam int HOLD_PIN_W    = opah_baseline_pkg::pin_w(HOLD_MAX)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic signed [     DATA_W-1:0] in_data,
    input logic                          in_valid,
    input logic                          in_trig,
    input logic                          flush,
    input logic                          status_clear,
    input logic        [  AVG_PIN_W-1:0] avg_log2,
    input logic        [     DATA_W-1:0] gate_threshold,
    input logic        [ HOLD_PIN_W-1:0] gate_hold,
    input logic        [GUARD_PIN_W-1:0] pre_guard
);

  localparam int N_W = opah_baseline_pkg::value_w(AVG_LOG2_MAX);
  localparam int G_W = opah_baseline_pkg::value_w(PRE_GUARD_MAX);
  localparam int QUIET_W = opah_baseline_pkg::value_w(PRE_GUARD_MAX + 2);
  // The count saturates at 2^A, the largest window.
  localparam int COUNT_W = AVG_LOG2_MAX + 1;
  localparam logic [COUNT_W-1:0] COUNT_LIMIT = COUNT_W'(1) << AVG_LOG2_MAX;

  logic signed [DATA_W-1:0] out_data;
  logic                     out_valid;
  logic                     out_sat;
  logic                     out_trig;
  logic                     out_admitted;
  logic                     restored_ok;
  logic                     baseline_valid;
  logic signed [   S_W-1:0] baseline_value;
  logic                     sat_sticky;
  logic                     config_error;

  opah_baseline #(
      .DATA_W       (DATA_W),
      .AVG_LOG2_MAX (AVG_LOG2_MAX),
      .PRE_GUARD_MAX(PRE_GUARD_MAX),
      .HOLD_MAX     (HOLD_MAX),
      .SHUT_LIMIT   (SHUT_LIMIT)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_data       (in_data),
      .in_valid      (in_valid),
      .in_trig       (in_trig),
      .flush         (flush),
      .status_clear  (status_clear),
      .avg_log2      (avg_log2),
      .gate_threshold(gate_threshold),
      .gate_hold     (gate_hold),
      .pre_guard     (pre_guard),
      .out_data      (out_data),
      .out_valid     (out_valid),
      .out_sat       (out_sat),
      .out_trig      (out_trig),
      .out_admitted  (out_admitted),
      .restored_ok   (restored_ok),
      .baseline_valid(baseline_valid),
      .baseline_value(baseline_value),
      .sat_sticky    (sat_sticky),
      .config_error  (config_error)
  );

  // Harness state. Initial values hold in the first proof step only, which is forced into reset.
  logic               started_q = 1'b0;
  logic [        1:0] rst_n_hist_q = '0;
  logic               registered_d1_q = 1'b0;
  logic [        1:0] capture_hist_q = '0;
  logic [    N_W-1:0] avg_d1_q = '0;
  logic [    N_W-1:0] avg_d2_q = '0;
  logic [    N_W-1:0] avg_log2_q = '0;
  logic [COUNT_W-1:0] count_q = '0;
  logic               shut_restart_d1_q = 1'b0;
  logic [    G_W-1:0] guard_q = '0;
  // cycles left in which the outputs show a slot the gate decided by the last restart's clock
  logic [QUIET_W-1:0] quiet_q = '0;

  // The gate's shut-limit restart in its s1 clock, read by name.
  logic               shut_restart;
  assign shut_restart = u_dut.u_gate.gate_window_restart_s1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  logic           registered;
  logic           capture_now;
  logic [N_W-1:0] avg_pins;
  logic [G_W-1:0] guard_pins;

  assign registered = rst_n && rst_n_hist_q[0] && rst_n_hist_q[1];
  assign capture_now = registered && (flush || !registered_d1_q);
  assign avg_pins = (int'(avg_log2) > AVG_LOG2_MAX) ? N_W'(AVG_LOG2_MAX) : N_W'(avg_log2);
  assign guard_pins = (int'(pre_guard) > PRE_GUARD_MAX) ? G_W'(PRE_GUARD_MAX) : G_W'(pre_guard);

  always_ff @(posedge clk) begin
    started_q         <= 1'b1;
    rst_n_hist_q      <= {rst_n_hist_q[0], rst_n};
    registered_d1_q   <= registered;
    capture_hist_q    <= {capture_hist_q[0], capture_now};
    avg_d1_q          <= avg_pins;
    avg_d2_q          <= avg_d1_q;
    shut_restart_d1_q <= rst_n && shut_restart;
    if (!rst_n) begin
      count_q <= '0;
    end else if (capture_hist_q[1]) begin
      // the capture of the pins of cycle c - 2, at the edge ending cycle c
      count_q    <= '0;
      avg_log2_q <= avg_d2_q;
    end else if (shut_restart_d1_q) begin
      // a restart in the s1 clock c - 1, at the edge ending cycle c; N stays
      count_q <= '0;
    end else if (out_admitted && count_q != COUNT_LIMIT) begin
      count_q <= count_q + COUNT_W'(1);
    end
    // G in force from the s1 clock of the captured pins on
    if (capture_now) begin
      guard_q <= guard_pins;
    end
    // A restart in s1 clock c: the decision slot of c, the G line entries and the restart's own
    // slot are output in cycles c + 1 .. c + G + 2; a capture empties the line and ends the check.
    if (!rst_n || capture_now) begin
      quiet_q <= '0;
    end else if (shut_restart) begin
      quiet_q <= QUIET_W'(guard_q) + QUIET_W'(2);
    end else if (quiet_q != '0) begin
      quiet_q <= quiet_q - QUIET_W'(1);
    end
  end

  logic full;
  assign full = count_q >= (COUNT_W'(1) << avg_log2_q);

  always_comb begin
    // restored_ok never high before 2^N admissions since the reset or capture
    if (restored_ok) begin
      a_restored_ok_filled : assert (full);
    end
    if (rst_n) begin
      a_restored_ok_exact : assert (restored_ok == (out_valid && full));
      a_baseline_valid_exact : assert (baseline_valid == full);
    end
    // no slot decided by a restart's clock is admitted: its decision slot, its line, its s1 slot
    if (rst_n && quiet_q != '0) begin
      a_restart_no_stale_admission : assert (!out_admitted);
    end
  end

  // Cover points (cover task): restored_ok at the first possible count with N >= 1; restored_ok
  // after a flush restarted a full window; a window of N >= 1 filled after a reset; restored_ok
  // after the shut limit restarted a full window.
  logic restarted_full_q = 1'b0;
  logic shut_restarted_full_q = 1'b0;
  always_ff @(posedge clk) begin
    if (capture_hist_q[1] && full && rst_n) restarted_full_q <= 1'b1;
    if (shut_restart_d1_q && !capture_hist_q[1] && full && rst_n) shut_restarted_full_q <= 1'b1;
  end
  always_comb begin
    if (started_q && rst_n) begin
      c_restored_first :
      cover (restored_ok && avg_log2_q != '0 && count_q == (COUNT_W'(1) << avg_log2_q));
      c_restored_after_restart : cover (restored_ok && restarted_full_q);
      c_baseline_valid_n_max : cover (baseline_valid && avg_log2_q == N_W'(AVG_LOG2_MAX));
      c_restored_after_shut_restart : cover (restored_ok && shut_restarted_full_q);
    end
  end

  logic unused_pins;
  assign unused_pins = ^{out_data, out_sat, out_trig, baseline_value, sat_sticky, config_error};

endmodule
