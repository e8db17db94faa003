// trig_harness: formal harness on opah_cfd for cfd_trig: never two clocks running, only after an
// ARMED evaluation of a valid sample, TRIG_LATENCY clocks after its sample was taken on the pins,
// only after a sample below L and an arming sample since the last capture or crossing, never in
// reset; every division starts with a legal pair. The arming state, the s2 slot, the crossing and
// its pair are read by name.
module trig_harness #(
    parameter  int DATA_W       = 8,
    parameter  int DELAY_MAX    = 4,
    parameter  int FRACTION_W   = 4,
    parameter  int FINE_W       = 4,
    parameter  int WINDOW_MAX   = 15,
    parameter  int MISSED_W     = 4,
    parameter  int TIME_W       = 48,
    // 0: no lemmas (for abc pdr, which finds its own invariants)
    parameter  bit LEMMAS       = 1,
    localparam int DELAY_PIN_W  = opah_cfd_pkg::pin_w(DELAY_MAX),
    localparam int WINDOW_PIN_W = opah_cfd_pkg::pin_w(WINDOW_MAX)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic signed [      DATA_W-1:0] in_data,
    input logic                           in_valid,
    input logic                           flush,
    input logic                           status_clear,
    input logic                           time_clear,
    input logic        [ DELAY_PIN_W-1:0] cfd_delay,
    input logic        [  FRACTION_W-1:0] cfd_fraction,
    input logic                           cfd_negative,
    input logic signed [      DATA_W-1:0] arm_threshold,
    input logic        [      DATA_W-1:0] arm_hysteresis,
    input logic        [WINDOW_PIN_W-1:0] cross_window
);

  localparam int TRIG_LATENCY = opah_cfd_pkg::TRIG_LATENCY;
  // Valid samples a crossing needs before it since a capture or the last crossing.
  localparam int SAMPLES_BEFORE = 2;
  localparam int COUNT_W = 2;
  localparam int C_W = opah_cfd_pkg::c_w(DATA_W, FRACTION_W);

  logic                cfd_trig;
  logic                time_valid;
  logic [  TIME_W-1:0] time_coarse;
  logic [  FINE_W-1:0] time_fine;
  logic                time_gap;
  logic                cfd_missed;
  logic [MISSED_W-1:0] missed_count;
  logic                config_error;

  opah_cfd #(
      .DATA_W    (DATA_W),
      .DELAY_MAX (DELAY_MAX),
      .FRACTION_W(FRACTION_W),
      .FINE_W    (FINE_W),
      .WINDOW_MAX(WINDOW_MAX),
      .MISSED_W  (MISSED_W),
      .TIME_W    (TIME_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_data       (in_data),
      .in_valid      (in_valid),
      .flush         (flush),
      .status_clear  (status_clear),
      .time_clear    (time_clear),
      .cfd_delay     (cfd_delay),
      .cfd_fraction  (cfd_fraction),
      .cfd_negative  (cfd_negative),
      .arm_threshold (arm_threshold),
      .arm_hysteresis(arm_hysteresis),
      .cross_window  (cross_window),
      .cfd_trig      (cfd_trig),
      .time_valid    (time_valid),
      .time_coarse   (time_coarse),
      .time_fine     (time_fine),
      .time_gap      (time_gap),
      .cfd_missed    (cfd_missed),
      .missed_count  (missed_count),
      .config_error  (config_error)
  );

  // Read by name: the arming state and the s2 slot it evaluates; the crossing and the pair it
  // gives the divider.
  opah_cfd_pkg::arm_state_e           arm_state;
  logic                               slot_valid_s2;
  logic                               slot_flush_s2;
  logic                               crossing_s2;
  logic signed              [C_W-1:0] divider_a_s2;
  logic signed              [C_W-1:0] divider_c_s2;
  assign arm_state     = u_dut.u_arming.arming_state_q;
  assign slot_valid_s2 = u_dut.input_all_slot_s2.valid;
  assign slot_flush_s2 = u_dut.input_all_slot_s2.flush;
  assign crossing_s2   = u_dut.arming_all_crossing_s2;
  assign divider_a_s2  = u_dut.arming_divider_a_s2;
  assign divider_c_s2  = u_dut.signal_arming_c_s2;

  // History registers. Their initial values hold in the first proof step only, which is forced
  // into reset; the design's flops start unconstrained, so the base case shows reset clears them.
  logic                    started_q = 1'b0;
  logic                    rst_n_d1_q = 1'b0;
  logic                    rst_n_d2_q = 1'b0;
  // bit i: the pins of cycle c - 1 - i took a sample, or flushed, and no reset came since
  logic [TRIG_LATENCY-1:0] taken_hist_q = '0;
  logic [TRIG_LATENCY-1:0] flush_hist_q = '0;
  logic                    cfd_trig_d1_q = 1'b0;
  logic                    armed_evaluation_d1_q = 1'b0;
  // valid samples evaluated since the last capture or crossing, up to the evaluation of the clock
  // before last (the crossing of that evaluation shows as this clock's cfd_trig), stopping at 2
  logic [     COUNT_W-1:0] samples_q = '0;
  logic [     COUNT_W-1:0] samples_next;
  logic                    running;
  logic                    taken_s0;
  logic                    evaluated_taken;
  logic                    evaluated_flush;

  // The block's flops are out of reset when rst_n was high in this clock and the two before: the
  // synchronizer's release, from the pin.
  assign running = rst_n && rst_n_d1_q && rst_n_d2_q;
  assign taken_s0 = running && in_valid && !flush;
  // the s2 evaluation of the clock before: the pins of TRIG_LATENCY clocks ago
  assign evaluated_taken = taken_hist_q[TRIG_LATENCY-1];
  assign evaluated_flush = flush_hist_q[TRIG_LATENCY-1];

  // Including the evaluation of the clock before: what the arming state now reflects.
  always_comb begin
    if (!running || evaluated_flush) begin
      samples_next = '0;
    end else if (evaluated_taken) begin
      if (cfd_trig) begin
        samples_next = '0;
      end else if (samples_q == COUNT_W'(SAMPLES_BEFORE)) begin
        samples_next = samples_q;
      end else begin
        samples_next = samples_q + COUNT_W'(1);
      end
    end else begin
      samples_next = samples_q;
    end
  end

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    rst_n_d1_q <= rst_n;
    rst_n_d2_q <= rst_n_d1_q;
    cfd_trig_d1_q <= cfd_trig;
    armed_evaluation_d1_q <= arm_state == opah_cfd_pkg::ARM_ARMED && slot_valid_s2 &&
        !slot_flush_s2;
    samples_q <= samples_next;
    // a reset loses every sample in flight
    if (running) begin
      taken_hist_q <= {taken_hist_q[TRIG_LATENCY-2:0], taken_s0};
      flush_hist_q <= {flush_hist_q[TRIG_LATENCY-2:0], flush};
    end else begin
      taken_hist_q <= '0;
      flush_hist_q <= '0;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    // never two clocks running
    a_trig_single : assert (!(cfd_trig && cfd_trig_d1_q));
    if (cfd_trig) begin
      // only in the clock after an ARMED evaluation of a valid, unflushed sample
      a_trig_armed : assert (armed_evaluation_d1_q);
      // of the sample on the pins TRIG_LATENCY clocks before, with no reset since
      a_trig_latency : assert (evaluated_taken);
      // after a sample below L and an arming sample since the last capture or crossing
      a_trig_spacing : assert (samples_q == COUNT_W'(SAMPLES_BEFORE));
    end
    // silent in reset
    if (!rst_n) begin
      a_trig_reset : assert (!cfd_trig);
    end
    // the divider is started only with a legal pair
    if (crossing_s2) begin
      a_divider_pair_legal : assert (divider_a_s2 > 0 && divider_c_s2 <= 0);
    end
  end

  // Lemmas for k-induction: the state is a named one and the count stops at 2; READY needs a
  // sample below L since the last capture or crossing, ARMED also the arming sample.
  if (LEMMAS) begin : g_lemmas
    always_comb begin
      l_state_legal :
      assert (arm_state inside {opah_cfd_pkg::ARM_WAIT, opah_cfd_pkg::ARM_READY,
                                                opah_cfd_pkg::ARM_ARMED});
      l_count_range : assert (samples_q <= COUNT_W'(SAMPLES_BEFORE));
      if (running && arm_state == opah_cfd_pkg::ARM_READY) begin
        l_ready_count : assert (samples_next != '0);
      end
      if (running && arm_state == opah_cfd_pkg::ARM_ARMED) begin
        l_armed_count : assert (samples_next == COUNT_W'(SAMPLES_BEFORE));
      end
    end
  end

  // The cases the proof speaks of occur: a cfd_trig, two at the closest spacing (three samples),
  // and the earliest after reset: cfd_trig in cycle r + 6, r the second edge with rst_n high, so
  // the seventh clock with rst_n high.
  logic [2:0] trig_gap_q = '0;
  logic [7:0] run_count_q = '0;
  always_ff @(posedge clk) begin
    trig_gap_q  <= cfd_trig ? 3'd1 : (trig_gap_q == 3'd7 || trig_gap_q == 3'd0) ? trig_gap_q :
        trig_gap_q + 3'd1;
    run_count_q <= !rst_n ? 8'd0 : (run_count_q == 8'hff) ? run_count_q : run_count_q + 8'd1;
  end

  always_comb begin
    if (rst_n) begin
      c_trig : cover (cfd_trig);
      c_trig_closest : cover (cfd_trig && trig_gap_q == 3'd3);
      c_trig_earliest : cover (cfd_trig && run_count_q == 8'd7);
    end
  end

endmodule
