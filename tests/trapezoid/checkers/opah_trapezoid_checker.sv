// opah_trapezoid_checker: concurrent SVA on the opah_trapezoid pins, bound into the top: outputs
// quiet in reset, trap_valid exactly LATENCY clocks after in_valid unless a flush or reset dropped
// the sample, one energy event per captured trigger peak_delay valid samples later, held outputs,
// the sticky flags; and the test plan's cover points seen at the pins. Pins only.
module opah_trapezoid_checker #(
    parameter int DATA_W = opah_trapezoid_pkg::DATA_W_DEFAULT,
    parameter int RISE_MAX = opah_trapezoid_pkg::RISE_MAX_DEFAULT,
    parameter int FLAT_MAX = opah_trapezoid_pkg::FLAT_MAX_DEFAULT,
    parameter int DECAY_W = opah_trapezoid_pkg::DECAY_W_DEFAULT,
    parameter int DECAY_FRAC = opah_trapezoid_pkg::DECAY_FRAC_DEFAULT,
    parameter int ENERGY_W = opah_trapezoid_pkg::ENERGY_W_DEFAULT,
    parameter int PEAK_MAX = opah_trapezoid_pkg::PEAK_MAX_DEFAULT,
    localparam int SHIFT_MAX = opah_trapezoid_pkg::shift_max(
        DATA_W, RISE_MAX, FLAT_MAX, DECAY_W, DECAY_FRAC
    ),
    localparam int RISE_PIN_W = opah_trapezoid_pkg::pin_w(RISE_MAX),
    localparam int FLAT_PIN_W = opah_trapezoid_pkg::pin_w(FLAT_MAX),
    localparam int SHIFT_PIN_W = opah_trapezoid_pkg::pin_w(SHIFT_MAX),
    localparam int PEAK_PIN_W = opah_trapezoid_pkg::pin_w(PEAK_MAX)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic signed [     DATA_W-1:0] in_data,
    input logic                          in_valid,
    input logic                          in_trig,
    input logic                          flush,
    input logic                          status_clear,
    input logic        [ RISE_PIN_W-1:0] rise,
    input logic        [ FLAT_PIN_W-1:0] flat,
    input logic        [    DECAY_W-1:0] decay,
    input logic        [SHIFT_PIN_W-1:0] trap_shift,
    input logic        [SHIFT_PIN_W-1:0] energy_shift,
    input logic        [ PEAK_PIN_W-1:0] peak_delay,
    input logic signed [     DATA_W-1:0] trap_data,
    input logic                          trap_valid,
    input logic                          trap_sat,
    input logic                          energy_valid,
    input logic signed [   ENERGY_W-1:0] energy,
    input logic                          energy_sat,
    input logic                          energy_pileup,
    input logic                          config_error,
    input logic                          trig_orphan
);

  // The specification's pipeline depth, stated here rather than read from the design.
  localparam int LATENCY = 4;
  // Pins of the cycles before: history[j] is the value j cycles ago; rst_n back to the cycle
  // t - 2 of the sample whose trap_valid is due now, the flags two cycles.
  localparam int HISTORY = LATENCY + 2;
  localparam int FLAG_HISTORY = 2;
  localparam int PEAK_COUNT_W = opah_trapezoid_pkg::value_w(PEAK_MAX);
  localparam logic signed [DATA_W-1:0] TRAP_MAX = {1'b0, {(DATA_W - 1) {1'b1}}};
  localparam logic signed [DATA_W-1:0] TRAP_MIN = {1'b1, {(DATA_W - 1) {1'b0}}};
  localparam logic signed [ENERGY_W-1:0] ENERGY_MAX = {1'b0, {(ENERGY_W - 1) {1'b1}}};
  localparam logic signed [ENERGY_W-1:0] ENERGY_MIN = {1'b1, {(ENERGY_W - 1) {1'b0}}};

  // Flops start from random values, so the checks start after two clock edges with rst_n low; a
  // run that never gives them fails at the end.
  bit [1:0] reset_edges_seen;
  bit       checks_on;
  initial reset_edges_seen = '0;
  always @(posedge clk) if (!rst_n) reset_edges_seen <= {reset_edges_seen[0], 1'b1};
  assign checks_on = reset_edges_seen[1];

  // Pin history, sampled at every edge (the value of the cycle that the edge ends). The history of
  // rst_n and of the registered cycles is cleared by rst_n's falling edge, as the block's reset
  // synchronizer is: a pulse of rst_n that falls and rises between two edges, which no edge
  // samples, still resets the block at once and restarts its release.
  logic [     HISTORY:1] rst_n_history;
  logic [     LATENCY:1] valid_history;
  logic [     LATENCY:1] flush_history;
  logic [FLAG_HISTORY:1] registered_history;
  logic [FLAG_HISTORY:1] orphan_history;
  logic [FLAG_HISTORY:1] clamp_history;
  logic [FLAG_HISTORY:1] status_clear_history;
  logic                  registered;
  logic                  capture_now;
  logic                  clamp_now;
  logic                  orphan_now;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_n_history      <= '0;
      registered_history <= '0;
    end else begin
      // rst_n is high at this edge.
      rst_n_history      <= {rst_n_history[HISTORY-1:1], 1'b1};
      registered_history <= {registered_history[FLAG_HISTORY-1:1], registered};
    end
  end
  always_ff @(posedge clk) begin
    valid_history        <= {valid_history[LATENCY-1:1], in_valid};
    flush_history        <= {flush_history[LATENCY-1:1], flush};
    orphan_history       <= {orphan_history[FLAG_HISTORY-1:1], orphan_now};
    clamp_history        <= {clamp_history[FLAG_HISTORY-1:1], clamp_now};
    status_clear_history <= {status_clear_history[FLAG_HISTORY-1:1], status_clear};
  end

  // The specification's release: the pins of a cycle are registered when rst_n was high at the two
  // edges before it and at the edge that ends it; the first such cycle, r+1, captures the settings,
  // as does every registered flush.
  assign registered = rst_n && rst_n_history[1] && rst_n_history[2];
  assign capture_now = registered && (!registered_history[1] || flush);
  assign clamp_now = capture_now && (rise == '0 || int'(rise) > RISE_MAX || int'(flat) > FLAT_MAX
      || int'(trap_shift) > SHIFT_MAX || int'(energy_shift) > SHIFT_MAX
      || int'(peak_delay) > PEAK_MAX);
  assign orphan_now = registered && in_trig && !in_valid;

  // Every output is 0 while rst_n is low and in the cycle r+1 after the release.
  logic outputs_quiet;
  assign outputs_quiet = !rst_n || !rst_n_history[1] || !rst_n_history[2] || !rst_n_history[3];

  a_outputs_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!checks_on)
      outputs_quiet |-> {trap_data, trap_valid, trap_sat, energy_valid, energy, energy_sat,
                         energy_pileup, config_error, trig_orphan} == '0)
  else $error("an output pin is not 0 in reset or in the first cycle out of it");

  // In pin terms: the sample on the pins in cycle t gives trap_valid in cycle t + LATENCY exactly
  // when in_valid is high in t, rst_n high in t-2 .. t+4 and flush low in t, t+1 and t+2; in every
  // other cycle trap_valid is low.
  logic trap_valid_expected;
  assign trap_valid_expected = valid_history[LATENCY] && rst_n && (&rst_n_history[LATENCY+2:1])
      && !flush_history[LATENCY] && !flush_history[LATENCY-1] && !flush_history[LATENCY-2];

  a_trap_latency :
  assert property (@(posedge clk) disable iff (!checks_on) trap_valid == trap_valid_expected)
  else
    $error(
        "trap_valid %b where the pins %0d clocks earlier give %b",
        trap_valid,
        LATENCY,
        trap_valid_expected
    );

  // The peak capture rebuilt from the pins: the pipeline's valid and trig slots, dropped by a flush
  // one clock after its pins, and the capture table of the specification on the sample leaving
  // the third slot. Cleared by rst_n itself: the block's reset synchronizer asserts at once.
  logic [             3:1] slot_valid_q;
  logic [             3:1] slot_trig_q;
  logic                    flush_s1_q;
  logic [PEAK_COUNT_W-1:0] peak_delay_q;
  logic                    pending_q;
  logic [PEAK_COUNT_W-1:0] remaining_q;
  logic                    mark_q;
  logic                    event_now;
  logic                    event_pileup_now;
  logic                    event_expected_q;
  logic                    event_pileup_expected_q;
  logic                    take_now;
  logic [PEAK_COUNT_W-1:0] peak_delay_clamped;

  assign peak_delay_clamped = (int'(peak_delay) > PEAK_MAX) ? PEAK_COUNT_W'(PEAK_MAX) :
      PEAK_COUNT_W'(peak_delay);
  assign take_now = slot_valid_q[3] && !flush_s1_q;
  always_comb begin
    event_now = 1'b0;
    event_pileup_now = 1'b0;
    if (take_now) begin
      if (pending_q) begin
        if (remaining_q == PEAK_COUNT_W'(1)) begin
          event_now = 1'b1;
          event_pileup_now = mark_q || slot_trig_q[3];
        end
      end else if (slot_trig_q[3] && peak_delay_q == '0) begin
        event_now = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_trig_q <= '0;
      flush_s1_q <= 1'b0;
      peak_delay_q <= '0;
      pending_q <= 1'b0;
      remaining_q <= '0;
      mark_q <= 1'b0;
      event_expected_q <= 1'b0;
      event_pileup_expected_q <= 1'b0;
    end else begin
      slot_valid_q[1] <= registered && in_valid && !flush;
      slot_trig_q[1] <= registered && in_valid && in_trig && !flush;
      slot_valid_q[3:2] <= flush_s1_q ? 2'b00 : slot_valid_q[2:1];
      slot_trig_q[3:2] <= flush_s1_q ? 2'b00 : slot_trig_q[2:1];
      flush_s1_q <= registered && flush;
      if (capture_now) peak_delay_q <= peak_delay_clamped;
      event_expected_q <= event_now;
      if (event_now) event_pileup_expected_q <= event_pileup_now;
      if (flush_s1_q) begin
        pending_q <= 1'b0;
        mark_q <= 1'b0;
      end else if (take_now) begin
        if (pending_q) begin
          if (remaining_q == PEAK_COUNT_W'(1)) begin
            pending_q <= 1'b0;
            mark_q <= 1'b0;
          end else begin
            remaining_q <= remaining_q - PEAK_COUNT_W'(1);
            mark_q <= mark_q || slot_trig_q[3];
          end
        end else if (slot_trig_q[3] && peak_delay_q != '0) begin
          pending_q <= 1'b1;
          remaining_q <= peak_delay_q;
          mark_q <= 1'b0;
        end
      end
    end
  end

  // A trigger on a sample that finds no capture pending gives exactly one energy_valid, with the
  // trap_valid of the sample peak_delay valid samples later, unless a flush or reset drops it; no
  // energy_valid comes otherwise.
  a_energy_event :
  assert property (@(posedge clk) disable iff (!checks_on) energy_valid == event_expected_q)
  else $error("energy_valid %b, the captured triggers give %b", energy_valid, event_expected_q);

  a_energy_pileup :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      energy_valid |-> energy_pileup == event_pileup_expected_q)
  else
    $error(
        "energy_pileup %b, the triggers while pending give %b",
        energy_pileup,
        event_pileup_expected_q
    );

  a_energy_with_trap :
  assert property (@(posedge clk) disable iff (!checks_on) energy_valid |-> trap_valid)
  else $error("energy_valid without trap_valid");

  // The held outputs keep their value while their valid is low, through flushes too.
  a_trap_holds :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n || !rst_n_history[1])
      !trap_valid |-> $stable(
      trap_data
  ) && $stable(
      trap_sat
  ))
  else $error("trap_data or trap_sat changed while trap_valid was low");

  a_energy_holds :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n || !rst_n_history[1])
      !energy_valid |-> $stable(
      energy
  ) && $stable(
      energy_sat
  ) && $stable(
      energy_pileup
  ))
  else $error("energy, energy_sat or energy_pileup changed while energy_valid was low");

  // A saturated output is a range end.
  a_trap_sat_range_end :
  assert property (@(posedge clk) disable iff (!checks_on)
      trap_sat |-> trap_data == TRAP_MAX || trap_data == TRAP_MIN)
  else $error("trap_sat with trap_data %0d, not a range end", trap_data);

  a_energy_sat_range_end :
  assert property (@(posedge clk) disable iff (!checks_on)
      energy_sat |-> energy == ENERGY_MAX || energy == ENERGY_MIN)
  else $error("energy_sat with energy %0d, not a range end", energy);

  // The sticky flags: set from the second cycle after the pins that cause it, cleared by a
  // status_clear for what earlier pins caused; the event of the clearing cycle wins.
  logic flags_tracked;
  assign flags_tracked = registered_history[2] && rst_n_history[1] && rst_n;

  a_trig_orphan_sticky :
  assert property (@(posedge clk) disable iff (!checks_on)
      flags_tracked |-> trig_orphan == (orphan_history[2] || (!status_clear_history[2] && $past(
      trig_orphan
  ))))
  else $error("trig_orphan %b against the orphan triggers and clears", trig_orphan);

  a_config_error_sticky :
  assert property (@(posedge clk) disable iff (!checks_on)
      flags_tracked |-> config_error == (clamp_history[2] || (!status_clear_history[2] && $past(
      config_error
  ))))
  else $error("config_error %b against the clamped captures and clears", config_error);

  // ---------------------------------------------------------------------------------------------
  // Cover points of the test plan seen at the pins.

  typedef enum int {
    COVER_CLAMP_RISE_ZERO,
    COVER_CLAMP_RISE_OVER,
    COVER_CLAMP_FLAT,
    COVER_CLAMP_TRAP_SHIFT,
    COVER_CLAMP_ENERGY_SHIFT,
    COVER_CLAMP_PEAK_DELAY,
    COVER_TRAP_SAT_HIGH,
    COVER_TRAP_SAT_LOW,
    COVER_ENERGY_SAT_HIGH,
    COVER_ENERGY_SAT_LOW,
    COVER_FLUSH_ENERGY_IN_FLIGHT,
    COVER_FLUSH_HELD,
    COVER_CLEAR_RACE_CONFIG_ERROR,
    COVER_CLEAR_RACE_TRIG_ORPHAN,
    COVER_COUNT
  } cover_point_e;

  // With a capture pending, the samples in the two dropped slots reach its energy sample.
  logic [1:0] in_flight_count;
  assign in_flight_count = 2'(slot_valid_q[3]) + 2'(slot_valid_q[2]);

  logic [COVER_COUNT-1:0] cover_now;
  assign cover_now[COVER_CLAMP_RISE_ZERO] = capture_now && rise == '0;
  assign cover_now[COVER_CLAMP_RISE_OVER] = capture_now && int'(rise) > RISE_MAX;
  assign cover_now[COVER_CLAMP_FLAT] = capture_now && int'(flat) > FLAT_MAX;
  assign cover_now[COVER_CLAMP_TRAP_SHIFT] = capture_now && int'(trap_shift) > SHIFT_MAX;
  assign cover_now[COVER_CLAMP_ENERGY_SHIFT] = capture_now && int'(energy_shift) > SHIFT_MAX;
  assign cover_now[COVER_CLAMP_PEAK_DELAY] = capture_now && int'(peak_delay) > PEAK_MAX;
  assign cover_now[COVER_TRAP_SAT_HIGH] = trap_valid && trap_sat && trap_data == TRAP_MAX;
  assign cover_now[COVER_TRAP_SAT_LOW] = trap_valid && trap_sat && trap_data == TRAP_MIN;
  assign cover_now[COVER_ENERGY_SAT_HIGH] = energy_valid && energy_sat && energy == ENERGY_MAX;
  assign cover_now[COVER_ENERGY_SAT_LOW] = energy_valid && energy_sat && energy == ENERGY_MIN;
  assign cover_now[COVER_FLUSH_ENERGY_IN_FLIGHT] = flush_s1_q && pending_q
      && int'(in_flight_count) >= int'(remaining_q);
  assign cover_now[COVER_FLUSH_HELD] = registered && flush && registered_history[1]
      && flush_history[1];
  assign cover_now[COVER_CLEAR_RACE_CONFIG_ERROR] = clamp_now && status_clear;
  assign cover_now[COVER_CLEAR_RACE_TRIG_ORPHAN] = orphan_now && status_clear;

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

  c_clamp_rise_zero :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_CLAMP_RISE_ZERO]);
  c_clamp_rise_over :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_CLAMP_RISE_OVER]);
  c_clamp_flat :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_CLAMP_FLAT]);
  c_clamp_trap_shift :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_CLAMP_TRAP_SHIFT]);
  c_clamp_energy_shift :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_CLAMP_ENERGY_SHIFT]);
  c_clamp_peak_delay :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_CLAMP_PEAK_DELAY]);
  c_trap_sat_high :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_TRAP_SAT_HIGH]);
  c_trap_sat_low :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_TRAP_SAT_LOW]);
  c_energy_sat_high :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_ENERGY_SAT_HIGH]);
  c_energy_sat_low :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_ENERGY_SAT_LOW]);
  c_flush_energy_in_flight :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_FLUSH_ENERGY_IN_FLIGHT]);
  c_flush_held :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_FLUSH_HELD]);
  c_clear_race_config_error :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_CLEAR_RACE_CONFIG_ERROR]);
  c_clear_race_trig_orphan :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_CLEAR_RACE_TRIG_ORPHAN]);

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

  // in_data and decay are part of the pin list but no property reads them.
  logic unused_pins;
  assign unused_pins = ^{in_data, decay};

endmodule
