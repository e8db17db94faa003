// opah_cfd_checker: concurrent SVA on the opah_cfd top, bound into it: one time event per cfd_trig,
// exactly FINE_W clocks after it, in order, with the coarse stamp and gap chosen at its crossing;
// time_coarse, time_fine and time_gap change only with time_valid; every output quiet in reset; the
// time base counts by one and clears only on time_clear or reset; the working set changes only at
// a capture; the delay register shifts only on a valid slot and clears at a flush. Also the test
// plan's cover points of the settings, status, time base and divider.
module opah_cfd_checker #(
    parameter  int DATA_W     = opah_cfd_pkg::DATA_W_DEFAULT,
    parameter  int DELAY_MAX  = opah_cfd_pkg::DELAY_MAX_DEFAULT,
    parameter  int FRACTION_W = opah_cfd_pkg::FRACTION_W_DEFAULT,
    parameter  int FINE_W     = opah_cfd_pkg::FINE_W_DEFAULT,
    parameter  int WINDOW_MAX = opah_cfd_pkg::WINDOW_MAX_DEFAULT,
    parameter  int MISSED_W   = opah_cfd_pkg::MISSED_W_DEFAULT,
    parameter  int TIME_W     = opah_cfd_pkg::TIME_W_DEFAULT,
    localparam int C_W        = opah_cfd_pkg::c_w(DATA_W, FRACTION_W),
    localparam int LEVEL_W    = opah_cfd_pkg::level_w(DATA_W),
    localparam int DELAY_W    = opah_cfd_pkg::value_w(DELAY_MAX),
    localparam int WINDOW_W   = opah_cfd_pkg::value_w(WINDOW_MAX)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               reset_all_rst_n,
    // pins
    input logic                               in_valid,
    input logic                               flush,
    input logic                               time_clear,
    input logic                               cfd_trig,
    input logic                               time_valid,
    input logic        [          TIME_W-1:0] time_coarse,
    input logic        [          FINE_W-1:0] time_fine,
    input logic                               time_gap,
    input logic                               cfd_missed,
    input logic        [        MISSED_W-1:0] missed_count,
    input logic                               config_error,
    // time base
    input logic        [          TIME_W-1:0] time_now,
    // slots
    input logic                               flush_s1,
    input logic                               clear_s1,
    input logic                               valid_s2,
    input logic                               flush_s2,
    input logic                               clear_s2,
    input logic signed [          DATA_W-1:0] data_s2,
    input logic        [          TIME_W-1:0] stamp_s2,
    // settings: the clamp flags of the s1 clock, config_error's set, the working set
    input logic                               delay_zero_s1,
    input logic                               delay_over_s1,
    input logic                               window_zero_s1,
    input logic                               window_over_s1,
    input logic                               config_error_s1,
    input logic        [         DELAY_W-1:0] delay_tap,
    input logic        [      FRACTION_W-1:0] fraction,
    input logic                               negative,
    input logic signed [          DATA_W-1:0] threshold,
    input logic signed [         LEVEL_W-1:0] level,
    input logic        [        WINDOW_W-1:0] window,
    // delay register, signal and arming
    input logic        [DELAY_MAX*DATA_W-1:0] delay_entries,
    input logic signed [          DATA_W-1:0] sample_s2,
    input logic signed [             C_W-1:0] c_s2,
    input logic                               crossing_s2,
    input logic                               missed_s2
);

  localparam logic [MISSED_W-1:0] MISSED_MAX = '1;
  localparam logic signed [DATA_W-1:0] DATA_MIN = {1'b1, {(DATA_W - 1) {1'b0}}};

  // Flops start from random values, so the checks start after two clock edges with rst_n low; a
  // run that never gives them fails at the end.
  bit [1:0] reset_edges_seen;
  bit       checks_on;
  initial reset_edges_seen = '0;
  always @(posedge clk) if (!rst_n) reset_edges_seen <= {reset_edges_seen[0], 1'b1};
  assign checks_on = reset_edges_seen[1];

  // The specification's reset release from the pin: the flops leave reset at the second edge with
  // rst_n high, and every output is still 0 in the cycle after that edge.
  logic [1:0] release_q;
  logic       release_run_q;
  logic       outputs_quiet;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q     <= '0;
      release_run_q <= 1'b0;
    end else begin
      release_q     <= {release_q[0], 1'b1};
      release_run_q <= release_q[1];
    end
  end
  assign outputs_quiet = !rst_n || !release_q[1] || !release_run_q;

  a_outputs_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!checks_on)
      outputs_quiet |-> {cfd_trig, time_valid, time_coarse, time_fine, time_gap, cfd_missed,
                         missed_count, config_error} == '0)
  else $error("an output pin is not 0 during reset or in the first cycle out of it");

  // The block's flops are in reset exactly as the specification's release says.
  a_reset_release :
  assert property (@(posedge clk) disable iff (!checks_on)
      reset_all_rst_n == (rst_n && release_q[1]))
  else $error("the synchronized reset does not follow the specification's release");

  // The clock after each clock of the block's flops out of reset, with that clock's values.
  logic                               prev_ok_q;
  logic                               prev_time_clear_q;
  logic        [          TIME_W-1:0] prev_time_q;
  logic                               prev_capture_q;
  logic        [         DELAY_W-1:0] prev_delay_tap_q;
  logic        [      FRACTION_W-1:0] prev_fraction_q;
  logic                               prev_negative_q;
  logic signed [          DATA_W-1:0] prev_threshold_q;
  logic signed [         LEVEL_W-1:0] prev_level_q;
  logic        [        WINDOW_W-1:0] prev_window_q;
  logic                               prev_valid_s2_q;
  logic                               prev_flush_s2_q;
  logic signed [          DATA_W-1:0] prev_sample_s2_q;
  logic        [DELAY_MAX*DATA_W-1:0] prev_delay_entries_q;
  logic        [          TIME_W-1:0] prev_time_coarse_q;
  logic        [          FINE_W-1:0] prev_time_fine_q;
  logic                               prev_time_gap_q;

  // The capture of the settings: the s1 clock of the first pins registered after reset (the
  // second clock with the flops out of reset), and the s1 clock of each flush.
  logic        [                 1:0] running_q;
  logic                               capture_s1;
  always_ff @(posedge clk or negedge reset_all_rst_n) begin
    if (!reset_all_rst_n) running_q <= '0;
    else running_q <= {running_q[0], 1'b1};
  end
  assign capture_s1 = flush_s1 || (running_q[0] && !running_q[1]);

  always_ff @(posedge clk or negedge reset_all_rst_n) begin
    if (!reset_all_rst_n) begin
      prev_ok_q <= 1'b0;
    end else begin
      prev_ok_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    prev_time_clear_q <= time_clear;
    prev_time_q <= time_now;
    prev_capture_q <= capture_s1;
    prev_delay_tap_q <= delay_tap;
    prev_fraction_q <= fraction;
    prev_negative_q <= negative;
    prev_threshold_q <= threshold;
    prev_level_q <= level;
    prev_window_q <= window;
    prev_valid_s2_q <= valid_s2;
    prev_flush_s2_q <= flush_s2;
    prev_sample_s2_q <= sample_s2;
    prev_delay_entries_q <= delay_entries;
    prev_time_coarse_q <= time_coarse;
    prev_time_fine_q <= time_fine;
    prev_time_gap_q <= time_gap;
  end

  // The time base counts by one and clears only on time_clear or reset: 0 in reset and in the
  // first clock out of it, then T(t+1) = 0 after time_clear, else T(t) + 1 modulo 2^TIME_W.
  a_timebase_count :
  assert property (@(posedge clk) disable iff (!checks_on)
      time_now == (!prev_ok_q ? TIME_W'(0) : prev_time_clear_q ? TIME_W'(0) :
                   prev_time_q + 1'b1))
  else
    $error("time base %0d after %0d with time_clear %b", time_now, prev_time_q, prev_time_clear_q);

  // The working set changes only at the edge ending a capture's s1 clock.
  a_settings_change_at_capture :
  assert property (@(posedge clk) disable iff (!checks_on || !reset_all_rst_n)
      prev_ok_q && !prev_capture_q |-> {delay_tap, fraction, negative, threshold, level, window}
      == {prev_delay_tap_q, prev_fraction_q, prev_negative_q, prev_threshold_q, prev_level_q,
          prev_window_q})
  else $error("the working set changed without a capture");

  // The working set is clamped: D in 1 .. DELAY_MAX, W in 1 .. WINDOW_MAX.
  a_settings_in_range :
  assert property (@(posedge clk) disable iff (!checks_on || !reset_all_rst_n)
      running_q[1] |-> delay_tap >= DELAY_W'(1) && int'(delay_tap) <= DELAY_MAX
      && window >= WINDOW_W'(1) && int'(window) <= WINDOW_MAX)
  else $error("working D %0d or W %0d out of range", delay_tap, window);

  // The previous entries shifted by one, x'(n) at the head (entry 0, the newest).
  logic [DELAY_MAX*DATA_W-1:0] delay_shifted;
  assign delay_shifted = (DELAY_MAX * DATA_W)'({prev_delay_entries_q, prev_sample_s2_q});

  // The delay register moves only at the edge ending a valid or flush s2 slot: a flush clears it,
  // a valid sample shifts x'(n) in at the head.
  a_delay_shift_on_valid :
  assert property (@(posedge clk) disable iff (!checks_on || !reset_all_rst_n)
      prev_ok_q |-> (prev_flush_s2_q ? delay_entries == '0 :
                     prev_valid_s2_q ? delay_entries == delay_shifted
                     : delay_entries == prev_delay_entries_q))
  else $error("the delay register moved without a valid slot, or not as a shift");

  // ---------------------------------------------------------------------------------------------
  // One time event per cfd_trig. The crossing's coarse stamp (n-1, or n when c(n) = 0) and gap
  // flag are taken here from the s2 slots and travel in the checker's own line: stage 0 is the
  // cfd_trig clock, stage FINE_W the time_valid clock.
  logic [TIME_W-1:0] last_stamp_q;
  logic              slot_valid_prev_q;
  logic [  FINE_W:0] line_valid_q;
  logic [TIME_W-1:0] line_coarse_q     [FINE_W+1];
  logic [  FINE_W:0] line_gap_q;
  always_ff @(posedge clk or negedge reset_all_rst_n) begin
    if (!reset_all_rst_n) begin
      last_stamp_q      <= '0;
      slot_valid_prev_q <= 1'b0;
      line_valid_q      <= '0;
      line_gap_q        <= '0;
      for (int stage = 0; stage <= FINE_W; stage++) line_coarse_q[stage] <= '0;
    end else begin
      slot_valid_prev_q <= valid_s2 && !flush_s2;
      if (valid_s2 && !flush_s2) last_stamp_q <= stamp_s2;
      line_valid_q[0]  <= crossing_s2;
      line_gap_q[0]    <= !slot_valid_prev_q;
      line_coarse_q[0] <= (c_s2 == '0) ? stamp_s2 : last_stamp_q;
      for (int stage = 1; stage <= FINE_W; stage++) begin
        line_valid_q[stage]  <= line_valid_q[stage-1];
        line_gap_q[stage]    <= line_gap_q[stage-1];
        line_coarse_q[stage] <= line_coarse_q[stage-1];
      end
    end
  end

  // With no reset between, time_valid in cycle c + FINE_W exactly when cfd_trig in cycle c, and
  // then time_coarse and time_gap as chosen at that crossing: events leave in order.
  a_time_event_per_trig :
  assert property (@(posedge clk) disable iff (!checks_on || !reset_all_rst_n)
      cfd_trig == line_valid_q[0] && time_valid == line_valid_q[FINE_W]
      && (!time_valid || (time_coarse == line_coarse_q[FINE_W] && time_gap == line_gap_q[FINE_W])))
  else
    $error(
        "cfd_trig %b, time_valid %b (coarse %0d, gap %b); the crossings give %b, %b (%0d, %b)",
        cfd_trig,
        time_valid,
        time_coarse,
        time_gap,
        line_valid_q[0],
        line_valid_q[FINE_W],
        line_coarse_q[FINE_W],
        line_gap_q[FINE_W]
    );

  // time_coarse, time_fine and time_gap change only with time_valid.
  a_time_outputs_hold :
  assert property (@(posedge clk) disable iff (!checks_on || !reset_all_rst_n)
      prev_ok_q && !time_valid |-> time_coarse == prev_time_coarse_q
      && time_fine == prev_time_fine_q && time_gap == prev_time_gap_q)
  else $error("time_coarse, time_fine or time_gap changed while time_valid was low");

  // ---------------------------------------------------------------------------------------------
  // Cover points of the test plan.

  // Divisions in flight: entered, quotient not yet on the pins. Kept through a reset, so that the
  // clock of a reset knows what the clock before held.
  logic in_flight;
  logic in_flight_before_q;
  assign in_flight = |line_valid_q[FINE_W-1:0];
  always @(posedge clk) in_flight_before_q <= reset_all_rst_n && (in_flight || crossing_s2);

  // Whether time_clear was on the pins between the pins cycles of n-1 and n (from n-1's cycle to
  // the one before n's), carried with the sample to s2.
  logic clear_pending_q;
  logic clear_between_s1_q;
  logic clear_between_s2_q;
  logic slot_valid_s0;
  assign slot_valid_s0 = in_valid && !flush;
  always_ff @(posedge clk or negedge reset_all_rst_n) begin
    if (!reset_all_rst_n) begin
      clear_pending_q    <= 1'b0;
      clear_between_s1_q <= 1'b0;
      clear_between_s2_q <= 1'b0;
    end else begin
      clear_pending_q    <= (clear_pending_q && !slot_valid_s0) || time_clear;
      clear_between_s1_q <= slot_valid_s0 && clear_pending_q;
      clear_between_s2_q <= clear_between_s1_q;
    end
  end

  typedef enum int {
    C_MISSED_SATURATED,
    C_FLUSH_DIVISION,
    C_RESET_DIVISION,
    C_TIME_CLEAR_CROSSING,
    C_CLEAR_RACE_CONFIG_ERROR,
    C_CLEAR_RACE_CFD_MISSED,
    C_CLEAR_RACE_MISSED_COUNT,
    C_DELAY_MIN,
    C_DELAY_MAX,
    C_CLAMP_DELAY_LOW,
    C_CLAMP_DELAY_HIGH,
    C_CLAMP_WINDOW_LOW,
    C_CLAMP_WINDOW_HIGH,
    C_POSITIVE,
    C_NEGATIVE,
    C_NEGATION_SATURATED,
    COVER_COUNT
  } cover_point_e;

  logic take_s2;
  assign take_s2 = valid_s2 && !flush_s2;

  logic [COVER_COUNT-1:0] cover_now;
  assign cover_now[C_MISSED_SATURATED] = missed_s2 && missed_count == MISSED_MAX;
  assign cover_now[C_FLUSH_DIVISION] = flush_s2 && in_flight;
  // The synchronized reset: low at the next edge also after a pulse of rst_n between two edges.
  assign cover_now[C_RESET_DIVISION] = !reset_all_rst_n && in_flight_before_q;
  assign cover_now[C_TIME_CLEAR_CROSSING] = crossing_s2 && clear_between_s2_q;
  assign cover_now[C_CLEAR_RACE_CONFIG_ERROR] = clear_s1 && config_error_s1;
  assign cover_now[C_CLEAR_RACE_CFD_MISSED] = clear_s2 && missed_s2;
  assign cover_now[C_CLEAR_RACE_MISSED_COUNT] = clear_s2 && missed_s2 && missed_count != '0;
  assign cover_now[C_DELAY_MIN] = crossing_s2 && delay_tap == DELAY_W'(1);
  assign cover_now[C_DELAY_MAX] = take_s2 && delay_tap == DELAY_W'(DELAY_MAX);
  assign cover_now[C_CLAMP_DELAY_LOW] = capture_s1 && delay_zero_s1;
  assign cover_now[C_CLAMP_DELAY_HIGH] = capture_s1 && delay_over_s1;
  assign cover_now[C_CLAMP_WINDOW_LOW] = capture_s1 && window_zero_s1;
  assign cover_now[C_CLAMP_WINDOW_HIGH] = capture_s1 && window_over_s1;
  assign cover_now[C_POSITIVE] = crossing_s2 && !negative;
  assign cover_now[C_NEGATIVE] = crossing_s2 && negative;
  assign cover_now[C_NEGATION_SATURATED] = take_s2 && negative && data_s2 == DATA_MIN;

  logic cover_on;
  assign cover_on = checks_on;

  // The simulator runs no action block of a cover property, so the hits are also counted here.
  int unsigned cover_hits[COVER_COUNT];
  initial cover_hits = '{default: 0};
  always @(posedge clk) begin
    if (cover_on) begin
      for (int point = 0; point < COVER_COUNT; point++) begin
        if (cover_now[point] && (reset_all_rst_n || point == C_RESET_DIVISION)) begin
          cover_hits[point] <= cover_hits[point] + 1;
        end
      end
    end
  end

  c_missed_saturated :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n)
      cover_now[C_MISSED_SATURATED]);
  c_flush_division :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n)
      cover_now[C_FLUSH_DIVISION]);
  c_reset_division :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_RESET_DIVISION]);
  c_time_clear_crossing :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n)
      cover_now[C_TIME_CLEAR_CROSSING]);
  c_clear_race_config_error :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n)
      cover_now[C_CLEAR_RACE_CONFIG_ERROR]);
  c_clear_race_cfd_missed :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n)
      cover_now[C_CLEAR_RACE_CFD_MISSED]);
  c_clear_race_missed_count :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n)
      cover_now[C_CLEAR_RACE_MISSED_COUNT]);
  c_delay_min :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n)
      cover_now[C_DELAY_MIN]);
  c_delay_max :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n)
      cover_now[C_DELAY_MAX]);
  c_clamp_delay_low :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n)
      cover_now[C_CLAMP_DELAY_LOW]);
  c_clamp_delay_high :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n)
      cover_now[C_CLAMP_DELAY_HIGH]);
  c_clamp_window_low :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n)
      cover_now[C_CLAMP_WINDOW_LOW]);
  c_clamp_window_high :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n)
      cover_now[C_CLAMP_WINDOW_HIGH]);
  c_positive :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n) cover_now[C_POSITIVE]);
  c_negative :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n) cover_now[C_NEGATIVE]);
  c_negation_saturated :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n)
      cover_now[C_NEGATION_SATURATED]);

  final begin
    cover_point_e point;
    if (!checks_on) $error("%m: never two clock edges with rst_n low, nothing was checked");
    point = point.first();
    for (int index = 0; index < COVER_COUNT; index++) begin
      $display("COVER opah_cfd_checker %s %0d", point.name().tolower(), cover_hits[index]);
      point = point.next();
    end
  end

endmodule
