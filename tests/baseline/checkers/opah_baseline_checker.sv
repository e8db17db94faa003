// opah_baseline_checker: concurrent SVA on the opah_baseline pins, the proofs' twins: out_valid
// G + 3 clocks after in_valid unless a flush or reset dropped the sample; restored_ok never before
// 2^N admissions since the reset, capture or restart; baseline_value the window's plain sum times
// 2^(A-N); out_data the clamped rounded x - b, never wrapped; the flags with out_valid, held and
// quiet outputs, the sticky flags; the cover points seen at the pins. Pins and the gate's restart.
module opah_baseline_checker #(
    parameter  int DATA_W        = opah_baseline_pkg::DATA_W_DEFAULT,
    parameter  int AVG_LOG2_MAX  = opah_baseline_pkg::AVG_LOG2_MAX_DEFAULT,
    parameter  int PRE_GUARD_MAX = opah_baseline_pkg::PRE_GUARD_MAX_DEFAULT,
    parameter  int HOLD_MAX      = opah_baseline_pkg::HOLD_MAX_DEFAULT,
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
    input logic        [GUARD_PIN_W-1:0] pre_guard,
    input logic signed [     DATA_W-1:0] out_data,
    input logic                          out_valid,
    input logic                          out_sat,
    input logic                          out_trig,
    input logic                          out_admitted,
    input logic                          restored_ok,
    input logic                          baseline_valid,
    input logic signed [        S_W-1:0] baseline_value,
    input logic                          sat_sticky,
    input logic                          config_error,
    // the gate's shut-limit restart of the window (the gate checker checks when it comes): it
    // drops nothing, so the pins show it only as the window filling again
    input logic                          restart_s1
);

  // The specification's depth beyond the admission line, stated here rather than read from the
  // design.
  localparam int LATENCY_EXTRA = 3;
  localparam int A = AVG_LOG2_MAX;
  // Slots of the expected output pipeline: slot j holds the sample due j cycles from now.
  localparam int PENDING = PRE_GUARD_MAX + LATENCY_EXTRA;
  localparam longint OUT_MAX = (64'sd1 <<< (DATA_W - 1)) - 1;
  localparam longint OUT_MIN = -(64'sd1 <<< (DATA_W - 1));
  localparam longint HALF = 64'sd1 <<< (A - 1);
  localparam longint SCALE = 64'sd1 <<< A;

  // Flops start from random values, so the checks start after two clock edges with rst_n low; a
  // run that never gives them fails at the end.
  bit [1:0] reset_edges_seen;
  bit       checks_on;
  initial reset_edges_seen = '0;
  always @(posedge clk) if (!rst_n) reset_edges_seen <= {reset_edges_seen[0], 1'b1};
  assign checks_on = reset_edges_seen[1];

  // Pin history, sampled at every edge: bit j is the value of the cycle j + 1 clocks ago (rst_n:
  // high at that cycle's end with no fall since).
  logic [2:0] rst_n_history_q;
  logic [1:0] registered_history_q;
  logic [1:0] flush_history_q;
  logic [1:0] capture_history_q;
  logic [1:0] clamp_history_q;
  logic [1:0] status_clear_history_q;
  logic       registered;
  logic       capture_now;
  logic       clamp_now;
  logic       taken_now;
  int         guard_pins;
  int         avg_pins;
  int         guard_now;
  int         guard_q;
  int         avg_history_q          [2];

  // The specification's release: the pins of a cycle are registered when rst_n was high at the two
  // edges before it and at the edge that ends it; the first such cycle, r+1, captures the settings,
  // as does every registered flush.
  assign registered = rst_n && rst_n_history_q[0] && rst_n_history_q[1];
  assign capture_now = registered && (!registered_history_q[0] || flush);
  assign clamp_now = capture_now && (int'(avg_log2) > AVG_LOG2_MAX || int'(gate_hold) > HOLD_MAX
      || int'(pre_guard) > PRE_GUARD_MAX);
  assign guard_pins = (int'(pre_guard) > PRE_GUARD_MAX) ? PRE_GUARD_MAX : int'(pre_guard);
  assign avg_pins = (int'(avg_log2) > AVG_LOG2_MAX) ? AVG_LOG2_MAX : int'(avg_log2);
  // G of the sample on the pins now: this cycle's capture or the last one.
  assign guard_now = capture_now ? guard_pins : guard_q;
  assign taken_now = registered && in_valid && !flush;

  // The expected output pipeline. A reset loses every sample in flight; a flush on the pins of
  // cycle f drops every sample whose output is due from cycle f + 2 on.
  logic                     pend_valid_q[PENDING];
  logic                     pend_trig_q [PENDING];
  logic signed [DATA_W-1:0] pend_data_q [PENDING];

  // rst_n of the cycles before and the histories it gates (registered cycles, their flushes,
  // captures and clamps, the G in force, the samples due out), cleared at once by rst_n as the
  // block's flops are: a reset pulse between two edges, which no edge samples, restarts them all
  // the same.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_n_history_q      <= '0;
      registered_history_q <= '0;
      flush_history_q      <= '0;
      capture_history_q    <= '0;
      clamp_history_q      <= '0;
      guard_q              <= 0;
      for (int slot = 0; slot < PENDING; slot++) pend_valid_q[slot] <= 1'b0;
    end else begin
      rst_n_history_q      <= {rst_n_history_q[1:0], 1'b1};
      registered_history_q <= {registered_history_q[0], registered};
      flush_history_q      <= {flush_history_q[0], registered && flush};
      capture_history_q    <= {capture_history_q[0], capture_now};
      clamp_history_q      <= {clamp_history_q[0], clamp_now};
      if (capture_now) guard_q <= guard_pins;
      for (int slot = 0; slot < PENDING; slot++) begin
        if (flush_history_q[0] || slot == PENDING - 1) pend_valid_q[slot] <= 1'b0;
        else pend_valid_q[slot] <= pend_valid_q[slot+1];
      end
      if (taken_now) pend_valid_q[guard_now+2] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    status_clear_history_q <= {status_clear_history_q[0], status_clear};
    avg_history_q          <= '{avg_pins, avg_history_q[0]};
    for (int slot = 0; slot < PENDING - 1; slot++) begin
      pend_trig_q[slot] <= pend_trig_q[slot+1];
      pend_data_q[slot] <= pend_data_q[slot+1];
    end
    if (taken_now) begin
      pend_trig_q[guard_now+2] <= in_trig;
      pend_data_q[guard_now+2] <= in_data;
    end
  end

  logic                     expected_valid;
  logic                     expected_trig;
  logic signed [DATA_W-1:0] expected_x;
  assign expected_valid = rst_n && pend_valid_q[0];
  assign expected_trig  = expected_valid && pend_trig_q[0];
  assign expected_x     = pend_data_q[0];

  // Every output is 0 while rst_n is low and in the three cycles after (the synchronizer's two
  // edges and the first cycle out of reset, r+1).
  logic outputs_quiet;
  assign outputs_quiet = !rst_n || !rst_n_history_q[0] || !rst_n_history_q[1]
      || !rst_n_history_q[2];

  a_outputs_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!checks_on)
      outputs_quiet |-> {out_data, out_valid, out_sat, out_trig, out_admitted, restored_ok,
                         baseline_valid, baseline_value, sat_sticky, config_error} == '0)
  else $error("an output pin is not 0 in reset or in the first cycle out of it");

  a_out_valid_latency :
  assert property (@(posedge clk) disable iff (!checks_on) out_valid == expected_valid)
  else
    $error(
        "out_valid %b where the pins G + %0d clocks earlier give %b",
        out_valid,
        LATENCY_EXTRA,
        expected_valid
    );

  a_out_trig_latency :
  assert property (@(posedge clk) disable iff (!checks_on) out_trig == expected_trig)
  else $error("out_trig %b, the sample's in_trig gives %b", out_trig, expected_trig);

  a_flags_with_valid :
  assert property (@(posedge clk) disable iff (!checks_on)
      (out_trig || out_admitted || restored_ok) |-> out_valid)
  else $error("out_trig, out_admitted or restored_ok without out_valid");

  a_restored_with_baseline :
  assert property (@(posedge clk) disable iff (!checks_on) restored_ok |-> baseline_valid)
  else $error("restored_ok without baseline_valid");

  a_out_holds :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n || !rst_n_history_q[0])
      !out_valid |-> $stable(
      out_data
  ) && $stable(
      out_sat
  ))
  else $error("out_data or out_sat changed while out_valid was low");

  // The reference window: the samples of the out_admitted outputs since the last reset, capture
  // or restart, the last 2^N of them and their plain sum, as the window stood in the clock before
  // (a capture on the pins of cycle t, or a restart in the s1 clock t + 1, restarts it at edge
  // t + 2; the outputs show it from t + 3); emptied at once by rst_n, as the block's window is.
  logic restart_done_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) restart_done_q <= 1'b0;
    else restart_done_q <= restart_s1;
  end

  longint window_samples_q[$];
  longint window_sum_q;
  longint plain_sum_q;
  int     window_count_q;
  int     window_n_q;
  bit     window_full;

  // The plain sum over the kept samples, recomputed at every change of the window.
  function automatic longint samples_sum();
    longint total = 0;
    foreach (window_samples_q[index]) total += window_samples_q[index];
    return total;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_samples_q.delete();
      window_sum_q   <= 0;
      plain_sum_q    <= 0;
      window_count_q <= 0;
      window_n_q     <= 0;
    end else if (capture_history_q[1]) begin
      window_samples_q.delete();
      window_sum_q   <= 0;
      plain_sum_q    <= 0;
      window_count_q <= 0;
      window_n_q     <= avg_history_q[1];
    end else if (restart_done_q) begin
      // a restart keeps the working settings: only a capture takes new ones
      window_samples_q.delete();
      window_sum_q   <= 0;
      plain_sum_q    <= 0;
      window_count_q <= 0;
    end else if (out_admitted) begin
      longint sum;
      sum = window_sum_q + longint'(expected_x);
      window_samples_q.push_back(longint'(expected_x));
      if (window_samples_q.size() > (1 << window_n_q)) sum -= window_samples_q.pop_front();
      window_sum_q   <= sum;
      plain_sum_q    <= samples_sum();
      window_count_q <= window_count_q + 1;
    end
  end

  assign window_full = window_count_q >= (1 << window_n_q);

  // restored_ok never high before 2^N admissions since the reset, capture or restart; exactly,
  // out_valid with the window full, and baseline_valid is the window full.
  a_restored_ok_filled :
  assert property (@(posedge clk) disable iff (!checks_on) restored_ok |-> window_full)
  else $error("restored_ok after %0d admissions at N %0d", window_count_q, window_n_q);

  // The decision slot of a restart clock is never an admitted one (the window would drop it).
  a_restart_drops_no_admission :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      restart_done_q |-> !out_admitted)
  else $error("out_admitted with the sample decided in the clock of a restart");

  a_restored_ok_exact :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      restored_ok == (out_valid && window_full))
  else $error("restored_ok %b, out_valid %b, window full %b", restored_ok, out_valid, window_full);

  a_baseline_valid_exact :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) baseline_valid == window_full)
  else $error("baseline_valid %b, the window of %0d admissions", baseline_valid, window_count_q);

  // The running sum seen at the pins: baseline_value is S 2^(A-N), S the plain sum of the window.
  longint expected_baseline;
  assign expected_baseline = window_sum_q <<< (A - window_n_q);

  a_baseline_value_sum :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      longint'(baseline_value) == expected_baseline)
  else
    $error(
        "baseline_value %0d, the window's sum %0d gives %0d",
        baseline_value,
        window_sum_q,
        expected_baseline
    );

  // The checker's own running sum against a plain sum, so that a slip in the checker cannot hide a
  // fault of the design's.
  a_window_plain_sum :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) window_sum_q == plain_sum_q)
  else $error("checker: window sum %0d, plain sum %0d", window_sum_q, plain_sum_q);

  // Saturation at the pins: with the window full, out_data is min(max(q, MIN), MAX) with
  // q = floor((x 2^A + 2^(A-1) - b) / 2^A), b the baseline_value it leaves with; out_sat exactly
  // when clamped; x itself and no flag before the window is full.
  longint quotient;
  longint restored;
  bit     clamped;
  assign quotient = ((longint'(expected_x) <<< A) + HALF - longint'(baseline_value)) >>> A;
  assign clamped  = quotient > OUT_MAX || quotient < OUT_MIN;
  assign restored = (quotient > OUT_MAX) ? OUT_MAX : ((quotient < OUT_MIN) ? OUT_MIN : quotient);

  a_out_no_wrap :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      out_valid |-> longint'(out_data) == (restored_ok ? restored : longint'(expected_x)))
  else
    $error(
        "out_data %0d for x %0d, b %0d (restored_ok %b): q %0d",
        out_data,
        expected_x,
        baseline_value,
        restored_ok,
        quotient
    );

  a_out_sat_exact :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      out_valid |-> out_sat == (restored_ok && clamped))
  else $error("out_sat %b for q %0d (restored_ok %b)", out_sat, quotient, restored_ok);

  // The sticky flags: set at the edge that lands the event, cleared by a status_clear of the pins
  // two cycles before for what was set earlier; the event of the clearing edge wins.
  logic flags_tracked;
  assign flags_tracked = registered_history_q[1] && rst_n_history_q[0] && rst_n;

  a_config_error_sticky :
  assert property (@(posedge clk) disable iff (!checks_on)
      flags_tracked |-> config_error == (clamp_history_q[1] || (!status_clear_history_q[1] && $past(
      config_error
  ))))
  else $error("config_error %b against the clamped captures and clears", config_error);

  a_sat_sticky :
  assert property (@(posedge clk) disable iff (!checks_on)
      flags_tracked |-> sat_sticky == ((out_valid && out_sat)
      || (!status_clear_history_q[1] && $past(
      sat_sticky
  ))))
  else $error("sat_sticky %b against the saturated outputs and clears", sat_sticky);

  // ---------------------------------------------------------------------------------------------
  // Cover points of the test plan seen at the pins.

  typedef enum int {
    COVER_CLAMP_AVG_LOG2,
    COVER_CLAMP_GATE_HOLD,
    COVER_CLAMP_PRE_GUARD,
    COVER_WITHDRAW_IN_GAP,
    COVER_SAT_HIGH,
    COVER_SAT_LOW,
    COVER_ROUND_HALF_POS,
    COVER_ROUND_HALF_NEG,
    COVER_FLUSH_FULL,
    COVER_FLUSH_HELD,
    COVER_CLEAR_RACE_SAT,
    COVER_CLEAR_RACE_CONFIG,
    COVER_COUNT
  } cover_point_e;

  // x 2^A - b of the output sample: an exact half when its low A bits are 2^(A-1).
  longint restore_difference;
  bit     exact_half;
  assign restore_difference = (longint'(expected_x) <<< A) - longint'(baseline_value);
  assign exact_half = (restore_difference & (SCALE - 1)) == HALF;

  logic [COVER_COUNT-1:0] cover_now;
  assign cover_now[COVER_CLAMP_AVG_LOG2] = capture_now && int'(avg_log2) > AVG_LOG2_MAX;
  assign cover_now[COVER_CLAMP_GATE_HOLD] = capture_now && int'(gate_hold) > HOLD_MAX;
  assign cover_now[COVER_CLAMP_PRE_GUARD] = capture_now && int'(pre_guard) > PRE_GUARD_MAX;
  assign cover_now[COVER_WITHDRAW_IN_GAP] = registered && in_trig && !in_valid && !flush;
  assign cover_now[COVER_SAT_HIGH] = out_valid && out_sat && out_data == DATA_W'(OUT_MAX);
  assign cover_now[COVER_SAT_LOW] = out_valid && out_sat && out_data == DATA_W'(OUT_MIN);
  assign cover_now[COVER_ROUND_HALF_POS] = restored_ok && exact_half && restore_difference > 0;
  assign cover_now[COVER_ROUND_HALF_NEG] = restored_ok && exact_half && restore_difference < 0;
  // the flush of the pins of cycle c - 2 restarted a full window (as it stood in its s1 clock)
  assign cover_now[COVER_FLUSH_FULL] = flush_history_q[1] && window_full;
  assign cover_now[COVER_FLUSH_HELD] = registered && flush && flush_history_q[0];
  assign cover_now[COVER_CLEAR_RACE_SAT] = flags_tracked && status_clear_history_q[1] &&
      out_valid && out_sat;
  assign cover_now[COVER_CLEAR_RACE_CONFIG] = clamp_now && status_clear;

  logic cover_on;
  assign cover_on = checks_on && rst_n;

  // The simulator runs no action block of a cover property, so the hits are also counted here.
  int unsigned cover_hits[COVER_COUNT];
  initial cover_hits = '{default: 0};
  always @(posedge clk) begin
    if (cover_on) begin
      for (int point = 0; point < COVER_COUNT; point++) begin
        if (cover_now[point]) cover_hits[point] <= cover_hits[point] + 1;
      end
    end
  end

  c_clamp_avg_log2 :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_CLAMP_AVG_LOG2]);
  c_clamp_gate_hold :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_CLAMP_GATE_HOLD]);
  c_clamp_pre_guard :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_CLAMP_PRE_GUARD]);
  c_withdraw_in_gap :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_WITHDRAW_IN_GAP]);
  c_sat_high :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_SAT_HIGH]);
  c_sat_low :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_SAT_LOW]);
  c_round_half_pos :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_ROUND_HALF_POS]);
  c_round_half_neg :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_ROUND_HALF_NEG]);
  c_flush_full :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_FLUSH_FULL]);
  c_flush_held :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_FLUSH_HELD]);
  c_clear_race_sat :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_CLEAR_RACE_SAT]);
  c_clear_race_config :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_CLEAR_RACE_CONFIG]);

  final begin
    cover_point_e point;
    string scope;
    string name;
    // The checker instance's path; cover names as the cover properties', c_<point>.
    scope = $sformatf("%m");
    if (!checks_on) $error("%m: never two clock edges with rst_n low, nothing was checked");
    point = point.first();
    for (int index = 0; index < COVER_COUNT; index++) begin
      name = point.name();
      $display("COVER %s c_%s %0d", scope, name.substr(6, name.len() - 1).tolower(),
               cover_hits[index]);
      point = point.next();
    end
  end

  // gate_threshold stays in the port list so that the bind names every pin; no property reads it.
  logic unused_pins;
  assign unused_pins = ^gate_threshold;

endmodule
