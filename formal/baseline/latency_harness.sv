// latency_harness: formal harness on opah_baseline, fixed latency in pin terms: out_valid in cycle
// t + G + 3 exactly when in_valid in t, rst_n high in t - 2 .. t + G + 3 and flush low in
// t .. t + G + 1 (G from the harness's own capture of the pins); out_trig with its sample; flags
// only with out_valid; restored_ok only with baseline_valid; held outputs hold; every output 0 in
// reset and the three cycles after; both sticky flags from the pins.
module latency_harness #(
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

  // The specification's depth beyond the admission line, stated here, not read from the design.
  localparam int LATENCY_EXTRA = 3;
  // Slots of the harness's expected output pipeline: the longest latency less one.
  localparam int PENDING = PRE_GUARD_MAX + LATENCY_EXTRA;
  localparam int G_W = opah_baseline_pkg::value_w(PRE_GUARD_MAX);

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

  // Harness state. Initial values hold in the first proof step only, which is forced into reset;
  // the design's flops start unconstrained, so the base case shows that reset clears them.
  logic                      started_q = 1'b0;
  // bit i: rst_n of cycle c - 1 - i
  logic        [        3:0] rst_n_hist_q = '0;
  logic                      registered_d1_q = 1'b0;
  logic                      registered_d2_q = 1'b0;
  logic                      flush_d1_q = 1'b0;
  logic        [    G_W-1:0] guard_q = '0;
  // pending slot j in cycle c: the sample whose output is due in cycle c + j
  logic        [PENDING-1:0] pend_valid_q = '0;
  logic        [PENDING-1:0] pend_trig_q = '0;
  logic signed [ DATA_W-1:0] out_data_d1_q = '0;
  logic                      out_sat_d1_q = 1'b0;
  logic                      config_error_d1_q = 1'b0;
  logic                      sat_sticky_d1_q = 1'b0;
  logic        [        1:0] clamp_hist_q = '0;
  logic        [        1:0] clear_hist_q = '0;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // The pins of cycle t are registered when rst_n was high in t - 2 .. t; the first such cycle
  // after a reset and each registered flush capture the settings, clamped.
  logic           registered;
  logic           capture_now;
  logic           clamp_now;
  logic [G_W-1:0] guard_pins;
  logic [G_W-1:0] guard_now;
  logic           taken_now;

  assign registered = rst_n && rst_n_hist_q[0] && rst_n_hist_q[1];
  assign capture_now = registered && (flush || !registered_d1_q);
  assign clamp_now = capture_now && (int'(avg_log2) > AVG_LOG2_MAX ||
      int'(gate_hold) > HOLD_MAX || int'(pre_guard) > PRE_GUARD_MAX);
  assign guard_pins = (int'(pre_guard) > PRE_GUARD_MAX) ? G_W'(PRE_GUARD_MAX) : G_W'(pre_guard);
  // G of the sample on the pins now: the capture of this cycle's pins, or the last one.
  assign guard_now = capture_now ? guard_pins : guard_q;
  assign taken_now = registered && in_valid && !flush;

  always_ff @(posedge clk) begin
    started_q         <= 1'b1;
    rst_n_hist_q      <= {rst_n_hist_q[2:0], rst_n};
    registered_d1_q   <= registered;
    registered_d2_q   <= registered_d1_q;
    flush_d1_q        <= registered && flush;
    out_data_d1_q     <= out_data;
    out_sat_d1_q      <= out_sat;
    config_error_d1_q <= config_error;
    sat_sticky_d1_q   <= sat_sticky;
    clamp_hist_q      <= {clamp_hist_q[0], clamp_now};
    clear_hist_q      <= {clear_hist_q[0], status_clear};
    if (capture_now) begin
      guard_q <= guard_pins;
    end
    // A reset loses every sample in flight; a flush on the pins of cycle f acts at edge f + 2 and
    // drops every sample whose output is due from cycle f + 2 on. A sample taken now is due in
    // cycle t + G + 3, slot G + 2 of the next cycle.
    if (!rst_n) begin
      pend_valid_q <= '0;
      pend_trig_q  <= '0;
    end else begin
      pend_valid_q <= flush_d1_q ? '0 : (pend_valid_q >> 1);
      pend_trig_q  <= flush_d1_q ? '0 : (pend_trig_q >> 1);
      if (taken_now) begin
        pend_valid_q[int'(guard_now)+2] <= 1'b1;
        pend_trig_q[int'(guard_now)+2]  <= in_trig;
      end
    end
  end

  logic expected_valid;
  logic expected_trig;
  logic quiet;
  logic flags_tracked;

  assign expected_valid = rst_n && pend_valid_q[0];
  assign expected_trig = rst_n && pend_valid_q[0] && pend_trig_q[0];
  // rst_n low in this cycle or in any of the three before: the synchronizer's two edges and the
  // first cycle out of reset, r+1
  assign quiet = !rst_n || !(&rst_n_hist_q[2:0]);
  // the pins of c - 2 were registered and no reset came since
  assign flags_tracked = registered_d2_q && rst_n_hist_q[0] && rst_n;

  always_comb begin
    a_out_valid_latency : assert (out_valid == expected_valid);
    a_out_trig_latency : assert (out_trig == expected_trig);
    a_flags_with_valid : assert (out_valid || !(out_trig || out_admitted || restored_ok));
    a_restored_with_baseline : assert (baseline_valid || !restored_ok);
    if (quiet) begin
      a_outputs_quiet_in_reset :
      assert (out_data == '0 && !out_valid && !out_sat && !out_trig && !out_admitted &&
                                 !restored_ok && !baseline_valid && baseline_value == '0 &&
                                 !sat_sticky && !config_error);
    end
    if (rst_n && rst_n_hist_q[0] && !out_valid) begin
      a_out_holds : assert (out_data == out_data_d1_q && out_sat == out_sat_d1_q);
    end
    if (flags_tracked) begin
      a_config_error_sticky :
      assert (config_error == (clamp_hist_q[1] || (!clear_hist_q[1] && config_error_d1_q)));
      a_sat_sticky :
      assert (sat_sticky == ((out_valid && out_sat) || (!clear_hist_q[1] && sat_sticky_d1_q)));
    end
  end

  // Cover points (cover task): the cases the proof speaks of occur. A sample of G = PRE_GUARD_MAX
  // leaves; a taken sample is dropped by a flush; another by a reset; out_trig; both sticky flags
  // set; a sample leaves after a capture changed G; samples leave after a shut-limit restart (the
  // gate's output read by name, for this cover only: the restart drops nothing).
  logic           dropped_flush_q = 1'b0;
  logic           shut_restarted_q = 1'b0;
  logic           guard_changed_q = 1'b0;
  logic [G_W-1:0] guard_first_q = '0;
  logic           guard_known_q = 1'b0;
  always_ff @(posedge clk) begin
    if (flush_d1_q && rst_n && |pend_valid_q[PENDING-1:1]) dropped_flush_q <= 1'b1;
    if (rst_n && u_dut.u_gate.gate_window_restart_s1 && |pend_valid_q) shut_restarted_q <= 1'b1;
    if (capture_now && !guard_known_q) begin
      guard_first_q <= guard_pins;
      guard_known_q <= 1'b1;
    end
    if (capture_now && guard_known_q && guard_pins != guard_first_q) guard_changed_q <= 1'b1;
  end
  always_comb begin
    if (started_q && !rst_n) begin
      c_dropped_by_reset : cover (|pend_valid_q);
    end
    if (started_q && rst_n) begin
      c_out_guard_max :
      cover (out_valid && guard_q == G_W'(PRE_GUARD_MAX) && !capture_now && rst_n_hist_q[3]);
      c_dropped_by_flush : cover (dropped_flush_q && out_valid);
      c_out_trig : cover (out_trig);
      c_sat_sticky : cover (sat_sticky);
      c_config_error : cover (config_error);
      c_out_after_guard_change : cover (guard_changed_q && out_valid);
      c_out_after_shut_restart : cover (shut_restarted_q && out_valid);
    end
  end

  // in_data and gate_threshold reach no property of this harness.
  logic unused_pins;
  assign unused_pins = ^{in_data, gate_threshold, baseline_value};

endmodule
