// event_harness: formal harness on opah_cfd for the time event: one per cfd_trig, FINE_W clocks
// after it, in order, with the stamp (from the harness's own time base) and gap of its crossing
// and, with CHECK_FINE, the quotient of its pair by restoring division; the time outputs hold
// between events and are 0 in reset. c(n) is read by name; the lemmas read the time base, the
// event unit's last stamp and the arming unit's c(n-1).
module event_harness #(
    parameter  int DATA_W       = 8,
    parameter  int DELAY_MAX    = 4,
    parameter  int FRACTION_W   = 4,
    parameter  int FINE_W       = 4,
    parameter  int WINDOW_MAX   = 15,
    parameter  int MISSED_W     = 4,
    parameter  int TIME_W       = 48,
    // 0: no lemmas (for abc pdr, which finds its own invariants)
    parameter  bit LEMMAS       = 1,
    // 1: time_fine is checked against the quotient of its crossing's pair
    parameter  bit CHECK_FINE   = 1,
    localparam int DELAY_PIN_W  = opah_cfd_pkg::pin_w(DELAY_MAX),
    localparam int WINDOW_PIN_W = opah_cfd_pkg::pin_w(WINDOW_MAX),
    localparam int C_W          = opah_cfd_pkg::c_w(DATA_W, FRACTION_W)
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
  localparam int TIME_LATENCY = opah_cfd_pkg::time_latency(FINE_W);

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

  // Read by name: c(n) of the s2 slot; for the lemmas, the time base and the event unit's stamp of
  // the last valid sample.
  logic signed [   C_W-1:0] c_s2;
  logic        [TIME_W-1:0] dut_time_now;
  logic        [TIME_W-1:0] dut_last_stamp;
  logic signed [   C_W-1:0] dut_c_prev;
  assign c_s2           = u_dut.signal_arming_c_s2;
  assign dut_c_prev     = u_dut.u_arming.arming_c_prev_q;
  assign dut_time_now   = u_dut.time_input_stamp_s0;
  assign dut_last_stamp = u_dut.u_event.event_prev_stamp_q;

  // The stamps a sample on the pins carries: its own, the last taken sample's before it, and
  // whether the clock before took a sample; whether the pins flushed.
  typedef struct packed {
    logic              taken;
    logic              flush;
    logic [TIME_W-1:0] stamp;
    logic [TIME_W-1:0] prev_stamp;
    logic              gap;
  } pins_t;

  // An event in the harness's line.
  typedef struct packed {
    logic                  valid;
    logic [TIME_W-1:0]     coarse;
    logic                  gap;
    logic signed [C_W-1:0] a;
    logic signed [C_W-1:0] c;
  } event_t;

  // History registers. Their initial values hold in the first proof step only, which is forced
  // into reset; the design's flops start unconstrained, so the base case shows reset clears them.
  logic                           started_q = 1'b0;
  logic                           rst_n_d1_q = 1'b0;
  logic                           rst_n_d2_q = 1'b0;
  logic                           running_d1_q = 1'b0;
  logic                           time_clear_d1_q = 1'b0;
  logic        [      TIME_W-1:0] time_d1_q = '0;
  logic        [      TIME_W-1:0] last_stamp_q = '0;
  logic                           taken_d1_q = 1'b0;
  // entry i: the pins of cycle c - 1 - i
  pins_t       [TRIG_LATENCY-1:0] pins_hist_q = '0;
  logic                           exact_d1_q = 1'b0;
  // c(n-1): the c of the last valid sample evaluated in s2, 0 after a capture; and the pair of the
  // clock before's evaluation
  logic signed [         C_W-1:0] c_prev_q = '0;
  logic signed [         C_W-1:0] pair_a_d1_q = '0;
  logic signed [         C_W-1:0] pair_c_d1_q = '0;
  // entry i: the event of cfd_trig in cycle c - 1 - i
  event_t      [TIME_LATENCY-1:0] event_line_q = '0;
  logic        [      TIME_W-1:0] time_coarse_d1_q = '0;
  logic        [      FINE_W-1:0] time_fine_d1_q = '0;
  logic                           time_gap_d1_q = 1'b0;

  logic                           running;
  logic        [      TIME_W-1:0] time_now;
  pins_t                          pins_now;
  pins_t                          crossing_pins;
  event_t                         event_now;

  // The block's flops are out of reset when rst_n was high in this clock and the two before.
  assign running = rst_n && rst_n_d1_q && rst_n_d2_q;

  // The specification's time base: 0 in reset and in the first clock out of it, then 0 after a
  // time_clear, else one more, modulo 2^TIME_W.
  always_comb begin
    if (!running || !running_d1_q || time_clear_d1_q) begin
      time_now = '0;
    end else begin
      time_now = time_d1_q + TIME_W'(1);
    end
  end

  always_comb begin
    pins_now.taken      = running && in_valid && !flush;
    pins_now.flush      = running && flush;
    pins_now.stamp      = time_now;
    pins_now.prev_stamp = last_stamp_q;
    pins_now.gap        = !taken_d1_q;
  end

  // cfd_trig in this clock is the crossing of the sample on the pins TRIG_LATENCY clocks ago; its
  // c(n) was in s2 in the clock before.
  assign crossing_pins = pins_hist_q[TRIG_LATENCY-1];
  always_comb begin
    event_now.valid  = cfd_trig;
    event_now.coarse = exact_d1_q ? crossing_pins.stamp : crossing_pins.prev_stamp;
    event_now.gap    = crossing_pins.gap;
    event_now.a      = pair_a_d1_q;
    event_now.c      = pair_c_d1_q;
  end

  always_ff @(posedge clk) begin
    started_q       <= 1'b1;
    rst_n_d1_q      <= rst_n;
    rst_n_d2_q      <= rst_n_d1_q;
    running_d1_q    <= running;
    time_clear_d1_q <= time_clear;
    time_d1_q       <= time_now;
    taken_d1_q      <= pins_now.taken;
    exact_d1_q      <= (c_s2 == '0);
    pair_a_d1_q     <= c_prev_q;
    pair_c_d1_q     <= c_s2;
    // the s2 slot holds the pins of two clocks ago: a flush clears c(n-1), a sample sets it
    if (!running || pins_hist_q[1].flush) begin
      c_prev_q <= '0;
    end else if (pins_hist_q[1].taken) begin
      c_prev_q <= c_s2;
    end
    time_coarse_d1_q <= time_coarse;
    time_fine_d1_q   <= time_fine;
    time_gap_d1_q    <= time_gap;
    // the block's stamp registers reset to 0, so for the lemma the last stamp does too
    if (!running) begin
      last_stamp_q <= '0;
    end else if (pins_now.taken) begin
      last_stamp_q <= time_now;
    end
    // a reset loses every sample and event in flight (and, as the block's registers, their
    // stamps)
    if (!running) begin
      pins_hist_q  <= '0;
      event_line_q <= '0;
    end else begin
      pins_hist_q  <= {pins_hist_q[TRIG_LATENCY-2:0], pins_now};
      event_line_q <= {event_line_q[TIME_LATENCY-2:0], event_now};
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Restoring division of the pair of the event now leaving: the remainder stays in [0, d); a bit
  // is 1 when the doubled remainder reaches d, which is then subtracted; the first step (a >= d,
  // only for c(n) = 0) is the bit of weight 2^FINE_W, dropped by the modulo.
  localparam int WIDE_W = C_W + 2;
  logic [FINE_W-1:0] fine_expected;
  always_comb begin
    logic signed [WIDE_W-1:0] divisor;
    logic signed [WIDE_W-1:0] remainder;
    divisor   = WIDE_W'(event_line_q[TIME_LATENCY-1].a) - WIDE_W'(event_line_q[TIME_LATENCY-1].c);
    remainder = WIDE_W'(event_line_q[TIME_LATENCY-1].a);
    if (remainder >= divisor) begin
      remainder = remainder - divisor;
    end
    for (int bit_index = FINE_W - 1; bit_index >= 0; bit_index--) begin
      remainder = remainder <<< 1;
      fine_expected[bit_index] = (remainder >= divisor);
      if (fine_expected[bit_index]) begin
        remainder = remainder - divisor;
      end
    end
  end

  logic time_held;
  assign time_held = time_coarse == time_coarse_d1_q && time_fine == time_fine_d1_q &&
      time_gap == time_gap_d1_q;

  always_comb begin
    // one event per cfd_trig, TIME_LATENCY clocks after it with no reset between; none otherwise
    a_event_latency : assert (time_valid == (running && event_line_q[TIME_LATENCY-1].valid));
    // its stamp and gap as chosen at that crossing, so events leave in order
    if (time_valid) begin
      a_event_coarse : assert (time_coarse == event_line_q[TIME_LATENCY-1].coarse);
      a_event_gap : assert (time_gap == event_line_q[TIME_LATENCY-1].gap);
      if (CHECK_FINE) begin
        a_event_fine : assert (time_fine == fine_expected);
      end
    end
    // the time outputs change only with time_valid
    if (running && running_d1_q && !time_valid) begin
      a_event_hold : assert (time_held);
    end
    // every time output is 0 in reset
    if (!running) begin
      a_event_reset : assert (!time_valid && time_coarse == '0 && time_fine == '0 && !time_gap);
    end
  end

  // Lemmas for k-induction: the block's time base is the specification's, and the event unit's
  // stamp of the last sample is that of the last sample taken on the pins up to TRIG_LATENCY
  // clocks ago.
  if (LEMMAS) begin : g_lemmas
    always_comb begin
      l_time_base : assert (dut_time_now == time_now);
      if (running) begin
        l_c_prev : assert (dut_c_prev == c_prev_q);
      end
      if (running && pins_hist_q[TRIG_LATENCY-1].taken) begin
        l_last_stamp_taken : assert (dut_last_stamp == pins_hist_q[TRIG_LATENCY-1].stamp);
      end else if (running) begin
        l_last_stamp_held : assert (dut_last_stamp == pins_hist_q[TRIG_LATENCY-1].prev_stamp);
      end
    end
  end

  // The cases the proof speaks of occur: an event with c(n) = 0 (coarse of n), one with a gap, one
  // across a time_clear between the pins cycles of n-1 and n.
  always_comb begin
    if (running) begin
      c_event : cover (time_valid);
      c_event_exact : cover (cfd_trig && exact_d1_q);
      c_event_gap : cover (time_valid && time_gap);
      c_event_clear : cover (cfd_trig && crossing_pins.stamp <= crossing_pins.prev_stamp);
    end
  end

endmodule
