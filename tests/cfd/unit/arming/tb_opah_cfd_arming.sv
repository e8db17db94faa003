// tb_opah_cfd_arming: unit bench of the arming unit against a reference of the specification's
// rules (Arming, crossing and window): the state table per valid sample in s2 (WAIT to READY below
// L = thr - hyst, READY to ARMED at thr, in ARMED the crossing c(n-1) > 0 >= c(n), the missed
// pulse when m + 1 = W, else m + 1), c(n-1) kept in every state, a flush slot or reset to WAIT
// with m = 0 and c(n-1) = 0, empty slots holding everything. Compared twice in every cycle, just
// after the inputs change and just before the edge: the crossing and missed decisions of this
// cycle's sample, a = c(n-1), cfd_trig (the crossing of the clock before), and at a crossing the
// exact flag (c(n) = 0, the coarse choice); outside a crossing the exact flag has no meaning and
// is not compared. The settings change only as the settings unit changes them: with a flush slot
// or in reset. The arming checker is bound to the unit.
module tb_opah_cfd_arming #(
    parameter int DATA_W     = opah_cfd_pkg::DATA_W_DEFAULT,
    parameter int FRACTION_W = opah_cfd_pkg::FRACTION_W_DEFAULT,
    parameter int WINDOW_MAX = opah_cfd_pkg::WINDOW_MAX_DEFAULT,
    parameter int SEED       = 1
) (
    // High once this parameter set's run has passed; the set bench ends the simulation.
    output bit done
);

  import tb_xorshift_pkg::*;
  import tb_verdict_pkg::*;

  localparam int C_W = opah_cfd_pkg::c_w(DATA_W, FRACTION_W);
  localparam int LEVEL_W = opah_cfd_pkg::level_w(DATA_W);
  localparam int WINDOW_W = opah_cfd_pkg::value_w(WINDOW_MAX);
  localparam int DATA_MAX = (1 << (DATA_W - 1)) - 1;
  localparam int DATA_MIN = -(1 << (DATA_W - 1));
  localparam int HYST_MAX = (1 << DATA_W) - 1;
  localparam int LEVEL_MIN = DATA_MIN - HYST_MAX;
  localparam longint FRACTION_ONE = 64'sd1 <<< FRACTION_W;
  // The extremes of c(n) (Number formats).
  localparam longint C_MAX = (FRACTION_ONE - 1) * DATA_MAX - FRACTION_ONE * DATA_MIN;
  localparam longint C_MIN = (FRACTION_ONE - 1) * DATA_MIN - FRACTION_ONE * DATA_MAX;
  localparam int HALF_PERIOD = 5;
  localparam int DRIVE_DELAY = 1;
  localparam int SETTLE_DELAY = 1;
  localparam int CHECK_DELAY = 2 * HALF_PERIOD - 2;
  localparam int RANDOM_CYCLES = 150000;
  localparam longint WATCHDOG_CYCLES = 400000;
  // Levels of the directed cases, scaled to DATA_W.
  localparam int THR_D = (DATA_MAX / 4 > 2) ? DATA_MAX / 4 : 2;
  localparam int HYST_D = (THR_D / 2 > 1) ? THR_D / 2 : 1;
  localparam int LEVEL_D = THR_D - HYST_D;
  // A positive and a negative c(n) of the directed cases.
  localparam longint C_POS = 5;
  localparam longint C_NEG = -7;

  typedef enum int {
    WAIT,
    READY,
    ARMED
  } state_e;

  typedef struct packed {
    int thr;
    int hyst;
    int window;
  } settings_t;

  logic                       clk;
  logic                       rst_n;
  logic                       valid;
  logic                       flush;
  logic signed [  DATA_W-1:0] sample;
  logic signed [     C_W-1:0] c_now;
  logic signed [  DATA_W-1:0] threshold;
  logic signed [ LEVEL_W-1:0] level;
  logic        [WINDOW_W-1:0] window;
  logic                       crossing;
  logic signed [     C_W-1:0] divider_a;
  logic                       exact;
  logic                       missed;
  logic                       cfd_trig;

  opah_cfd_arming #(
      .DATA_W    (DATA_W),
      .FRACTION_W(FRACTION_W),
      .WINDOW_MAX(WINDOW_MAX)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .input_arming_valid_s2    (valid),
      .input_arming_flush_s2    (flush),
      .signal_all_sample_s2     (sample),
      .signal_arming_c_s2       (c_now),
      .settings_arming_threshold(threshold),
      .settings_arming_level    (level),
      .settings_arming_window   (window),
      .arming_all_crossing_s2   (crossing),
      .arming_divider_a_s2      (divider_a),
      .arming_event_exact_s2    (exact),
      .arming_status_missed_s2  (missed),
      .cfd_trig                 (cfd_trig)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  xorshift32 rng = new(32'ha4a1_c0de ^ SEED);
  bench_verdict verdict = new("tb_opah_cfd_arming");

  // The reference: state, window count m, c(n-1), cfd_trig, and the working settings; settings
  // for the next flush slot.
  state_e state;
  int count;
  longint c_prev;
  bit trig;
  settings_t working;
  settings_t settings_next;
  bit settings_pending = 1'b0;
  // This cycle's decisions, from the reference state and this cycle's inputs.
  bit expect_crossing;
  bit expect_missed;
  bit take_now;
  int sample_now;
  longint c_in_now;

  // Counts of the reference's decisions, and of the corners reached.
  longint cycle_count = 0;
  longint sample_count = 0;
  longint gap_count = 0;
  longint arm_count = 0;
  longint rearm_count = 0;
  longint crossing_count = 0;
  longint crossing_negative_count = 0;
  longint crossing_zero_count = 0;
  longint crossing_first_count = 0;
  longint crossing_last_count = 0;
  longint crossing_gap_count = 0;
  longint missed_count = 0;
  longint closest_count = 0;
  longint gap_armed_count = 0;
  longint below_level_armed_count = 0;
  longint flush_count = 0;
  longint flush_state_count[3] = '{0, 0, 0};
  longint reset_count = 0;
  longint reset_armed_count = 0;
  longint reset_trig_count = 0;
  longint window_one_count = 0;
  longint window_max_count = 0;
  longint threshold_end_count = 0;
  longint level_end_count = 0;
  longint c_largest_count = 0;
  longint c_smallest_count = 0;
  longint last_crossing_a = 0;
  bit last_trig_seen = 1'b0;
  bit armed_since_capture = 1'b0;
  bit slot_valid_prev = 1'b0;
  int samples_since_crossing = 1000;

  function automatic void fail(string what);
    verdict.fail(cycle_count, what);
  endfunction

  function automatic int level_of(settings_t settings);
    return settings.thr - settings.hyst;
  endfunction

  function automatic void apply_settings(settings_t settings);
    if (settings.thr < DATA_MIN || settings.thr > DATA_MAX || settings.hyst < 0 ||
        settings.hyst > HYST_MAX || settings.window < 1 || settings.window > WINDOW_MAX)
      fail($sformatf(
           "bench: settings thr %0d hyst %0d W %0d out of range",
           settings.thr,
           settings.hyst,
           settings.window
           ));
    working = settings;
    threshold = DATA_W'(settings.thr);
    level = LEVEL_W'(level_of(settings));
    window = WINDOW_W'(settings.window);
    if (settings.thr == DATA_MIN || settings.thr == DATA_MAX) threshold_end_count++;
    if (level_of(settings) == LEVEL_MIN || level_of(settings) == DATA_MIN) level_end_count++;
  endfunction

  function automatic settings_t make_settings(int thr, int hyst, int window_value);
    settings_t settings;
    settings.thr = thr;
    settings.hyst = hyst;
    settings.window = window_value;
    return settings;
  endfunction

  function automatic void reference_reset();
    state  = WAIT;
    count  = 0;
    c_prev = 0;
    trig   = 1'b0;
  endfunction

  // This cycle's decisions from the reference state and the inputs.
  function automatic void decide(bit valid_now, bit flush_now, int x, longint c);
    take_now = valid_now && !flush_now;
    sample_now = x;
    c_in_now = c;
    expect_crossing = take_now && state == ARMED && c_prev > 0 && c <= 0;
    expect_missed = take_now && state == ARMED && !expect_crossing && count + 1 == working.window;
  endfunction

  task automatic check_outputs(string when);
    if (crossing !== expect_crossing)
      fail($sformatf(
           "%s: crossing %b, expected %b (state %s, m %0d, c(n-1) %0d, c(n) %0d)",
           when,
           crossing,
           expect_crossing,
           state.name(),
           count,
           c_prev,
           c_in_now
           ));
    if (missed !== expect_missed)
      fail($sformatf(
           "%s: missed %b, expected %b (state %s, m %0d, W %0d, c(n-1) %0d, c(n) %0d)",
           when,
           missed,
           expect_missed,
           state.name(),
           count,
           working.window,
           c_prev,
           c_in_now
           ));
    if (divider_a !== C_W'(c_prev))
      fail($sformatf("%s: a %0d, expected c(n-1) = %0d", when, divider_a, c_prev));
    if (expect_crossing && exact !== (c_in_now == 0))
      fail($sformatf("%s: exact %b at a crossing with c(n) = %0d", when, exact, c_in_now));
    if (cfd_trig !== trig) fail($sformatf("%s: cfd_trig %b, expected %b", when, cfd_trig, trig));
  endtask

  // The edge: the state table for a valid sample, a flush slot to WAIT, an empty slot holds.
  function automatic void reference_edge(bit flush_now);
    if (flush_now) begin
      flush_count++;
      flush_state_count[state]++;
      state = WAIT;
      count = 0;
      c_prev = 0;
      armed_since_capture = 1'b0;
    end else if (take_now) begin
      sample_count++;
      if (c_in_now == C_MAX) c_largest_count++;
      if (c_in_now == C_MIN) c_smallest_count++;
      case (state)
        WAIT: begin
          if (sample_now < level_of(working)) begin
            state = READY;
            if (armed_since_capture) rearm_count++;
          end
        end
        READY: begin
          if (sample_now >= working.thr) begin
            state = ARMED;
            count = 0;
            arm_count++;
            armed_since_capture = 1'b1;
            if (working.window == 1) window_one_count++;
            if (working.window == WINDOW_MAX) window_max_count++;
          end
        end
        default: begin
          if (sample_now < level_of(working)) below_level_armed_count++;
          if (expect_crossing) begin
            crossing_count++;
            last_crossing_a = c_prev;
            if (c_in_now < 0) crossing_negative_count++;
            else crossing_zero_count++;
            if (count == 0) crossing_first_count++;
            if (count + 1 == working.window) crossing_last_count++;
            if (!slot_valid_prev) crossing_gap_count++;
            if (samples_since_crossing == 2) closest_count++;
            state = WAIT;
          end else if (expect_missed) begin
            missed_count++;
            state = WAIT;
          end else begin
            count++;
          end
        end
      endcase
      if (expect_crossing) samples_since_crossing = 0;
      else if (samples_since_crossing < 1000) samples_since_crossing++;
      c_prev = c_in_now;
    end else begin
      gap_count++;
      if (state == ARMED) gap_armed_count++;
    end
    slot_valid_prev = take_now;
    trig = expect_crossing;
  endfunction

  // One clock: inputs just after the edge, outputs compared at once and just before the next
  // edge, then the reference takes the edge. A flush slot carries no sample (the slot's valid is
  // in_valid and not flush), so valid and flush are never high together; new settings come only
  // with a flush slot, as the settings unit loads them for the flush's s2 clock.
  task automatic run_cycle(bit valid_now, bit flush_now, int x, longint c);
    if (valid_now && flush_now) fail("bench: a valid sample in a flush slot");
    if (c > C_MAX || c < C_MIN) fail($sformatf("bench: c(n) %0d out of range", c));
    @(posedge clk);
    #(DRIVE_DELAY);
    if (settings_pending) begin
      if (!flush_now) fail("bench: new settings without a flush slot");
      apply_settings(settings_next);
      settings_pending = 1'b0;
    end
    valid  = valid_now;
    flush  = flush_now;
    sample = DATA_W'(x);
    c_now  = C_W'(c);
    decide(valid_now, flush_now, x, c);
    #(SETTLE_DELAY);
    check_outputs("after the inputs");
    #(CHECK_DELAY - DRIVE_DELAY - SETTLE_DELAY);
    check_outputs("before the edge");
    last_trig_seen = cfd_trig;
    reference_edge(flush_now);
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "FAIL tb_opah_cfd_arming: cycle watchdog");
  endtask

  function automatic int random_sample();
    return rng.between(DATA_MIN, DATA_MAX);
  endfunction

  function automatic longint random_c();
    return rng.between_wide(C_MIN, C_MAX);
  endfunction

  // Reset in the middle of a clock: the state to WAIT, m and c(n-1) to 0 and cfd_trig low at once;
  // new settings may be captured meanwhile. Released in the middle of a later clock.
  task automatic run_reset(int cycles, settings_t settings);
    reset_count++;
    if (state == ARMED) reset_armed_count++;
    if (trig) reset_trig_count++;
    @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b0;
    reference_reset();
    armed_since_capture = 1'b0;
    slot_valid_prev = 1'b0;
    for (int index = 0; index < cycles; index++) begin
      valid  = rng.flip();
      flush  = 1'b0;
      sample = DATA_W'(random_sample());
      c_now  = C_W'(random_c());
      if (index == 0) apply_settings(settings);
      // In reset the state is WAIT: no crossing and no miss, whatever the slot.
      decide(1'b0, 1'b0, 0, 0);
      #(SETTLE_DELAY);
      check_outputs("in reset");
      cycle_count++;
      @(posedge clk);
      #(DRIVE_DELAY);
    end
    valid = 1'b0;
    rst_n = 1'b1;
    #(SETTLE_DELAY);
    check_outputs("reset release");
  endtask

  // The directed cases are a list of steps run by one task, so the clock task has few call sites
  // (Verilator inlines every task call). A step is a valid sample, an empty slot, a flush slot with
  // new settings, a reset with new settings, a mark of the reference's counts, or the counts since
  // the mark that the case means to produce (and the last crossing's a, or cfd_trig in the last
  // clock, where the case names them).
  typedef enum int {
    STEP_TAKE,
    STEP_GAP,
    STEP_FLUSH,
    STEP_RESET,
    STEP_MARK,
    STEP_EXPECT
  } step_kind_e;

  typedef struct packed {
    step_kind_e kind;
    int x;
    longint c;
    settings_t settings;
    int cycles;
    int what;
    int arms;
    int crossings;
    int misses;
    bit check_a;
    longint a;
    bit check_trig;
  } step_t;

  step_t steps[$];
  // The directed cases' names, which the expectation steps index.
  string case_names[$];

  function automatic int case_name(string what);
    case_names.push_back(what);
    return case_names.size() - 1;
  endfunction

  function automatic step_t new_step(step_kind_e kind);
    step_t step;
    step.kind = kind;
    step.x = 0;
    step.c = 0;
    step.settings = working;
    step.cycles = 1;
    step.what = 0;
    step.arms = 0;
    step.crossings = 0;
    step.misses = 0;
    step.check_a = 1'b0;
    step.a = 0;
    step.check_trig = 1'b0;
    return step;
  endfunction

  function automatic void take(int x, longint c);
    step_t step = new_step(STEP_TAKE);
    step.x = x;
    step.c = c;
    steps.push_back(step);
  endfunction

  function automatic void gap();
    steps.push_back(new_step(STEP_GAP));
  endfunction

  function automatic void flush_with(settings_t settings);
    step_t step = new_step(STEP_FLUSH);
    step.settings = settings;
    steps.push_back(step);
  endfunction

  function automatic void reset_with(int cycles, settings_t settings);
    step_t step = new_step(STEP_RESET);
    step.cycles   = cycles;
    step.settings = settings;
    steps.push_back(step);
  endfunction

  function automatic void mark();
    steps.push_back(new_step(STEP_MARK));
  endfunction

  function automatic void expect_counts(string what, int arms, int crossings, int misses);
    step_t step = new_step(STEP_EXPECT);
    step.what = case_name(what);
    step.arms = arms;
    step.crossings = crossings;
    step.misses = misses;
    steps.push_back(step);
  endfunction

  function automatic void expect_last_a(string what, longint a);
    step_t step = new_step(STEP_EXPECT);
    step.what = case_name(what);
    step.check_a = 1'b1;
    step.a = a;
    steps.push_back(step);
  endfunction

  function automatic void expect_trig(string what);
    step_t step = new_step(STEP_EXPECT);
    step.what = case_name(what);
    step.check_trig = 1'b1;
    steps.push_back(step);
  endfunction

  longint mark_crossings;
  longint mark_misses;
  longint mark_arms;

  function automatic void check_expectation(step_t step);
    if (step.check_a) begin
      if (crossing_count == 0 || last_crossing_a != step.a)
        fail($sformatf(
             "directed case %s: last crossing's a %0d, meant %0d",
             case_names[step.what],
             last_crossing_a,
             step.a
             ));
    end else if (step.check_trig) begin
      if (last_trig_seen !== 1'b1)
        fail($sformatf("directed case %s: no cfd_trig in the last clock", case_names[step.what]));
    end else if (arm_count - mark_arms != longint'(step.arms) ||
                 crossing_count - mark_crossings != longint'(step.crossings) ||
                 missed_count - mark_misses != longint'(step.misses)) begin
      fail($sformatf(
           "directed case %s: %0d arms, %0d crossings, %0d misses; meant %0d, %0d, %0d",
           case_names[step.what],
           arm_count - mark_arms,
           crossing_count - mark_crossings,
           missed_count - mark_misses,
           step.arms,
           step.crossings,
           step.misses
           ));
    end
  endfunction

  // One step; every clock step goes through the one run_cycle call.
  task automatic run_step(step_t step);
    case (step.kind)
      STEP_MARK: begin
        mark_crossings = crossing_count;
        mark_misses = missed_count;
        mark_arms = arm_count;
      end
      STEP_EXPECT: check_expectation(step);
      STEP_RESET:  run_reset(step.cycles, step.settings);
      default: begin
        bit valid_now = step.kind == STEP_TAKE;
        bit flush_now = step.kind == STEP_FLUSH;
        int x = valid_now ? step.x : random_sample();
        longint c = valid_now ? step.c : random_c();
        if (flush_now) begin
          settings_next = step.settings;
          settings_pending = 1'b1;
        end
        run_cycle(valid_now, flush_now, x, c);
      end
    endcase
  endtask

  task automatic run_steps();
    while (steps.size() > 0) run_step(steps.pop_front());
  endtask

  // The directed cases, as steps.
  function automatic void directed_steps();
    settings_t base = make_settings(THR_D, HYST_D, (WINDOW_MAX < 4) ? WINDOW_MAX : 4);
    int window_mid = (WINDOW_MAX < 5) ? WINDOW_MAX : 5;

    // The specification's example (D = 3, k = 128, thr 400, hyst 200, W 16): arms at sample 5,
    // crosses at sample 10 with a = 80384, c(n) = -124672.
    if (DATA_W == 16 && FRACTION_W == 8 && WINDOW_MAX >= 16) begin
      int example_x[9] = '{0, 9, 190, 735, 1571, 2481, 3256, 3770, 3988};
      longint example_c[9] = '{0, 1152, 24320, 94080, 198784, 268928, 228608, 80384, -124672};
      mark();
      flush_with(make_settings(400, 200, 16));
      for (int index = 0; index < 9; index++) take(example_x[index], example_c[index]);
      expect_counts("example", 1, 1, 0);
      expect_last_a("example", 80384);
    end

    // The hysteresis and the threshold: x = L stays WAIT, L - 1 re-arms, thr - 1 stays READY,
    // thr arms; the sample after the arming sample crosses.
    mark();
    flush_with(base);
    take(LEVEL_D, C_POS);
    take(THR_D, C_POS);
    take(LEVEL_D - 1, C_POS);
    take(THR_D - 1, C_POS);
    take(THR_D, C_POS);
    take(THR_D, C_NEG);
    expect_counts("hysteresis", 1, 1, 0);

    // The arming sample's own sign change is not a crossing; c(n-1) < 0 and c(n-1) = 0 are not
    // positive; then c(n) = 0 after a positive c(n-1) crosses exactly.
    mark();
    flush_with(make_settings(THR_D, HYST_D, window_mid));
    take(LEVEL_D - 1, C_POS);
    take(THR_D, C_NEG);
    take(THR_D, C_NEG);
    take(THR_D, 0);
    take(THR_D, C_NEG);
    take(THR_D, C_POS);
    take(THR_D, 0);
    if (window_mid == 5) expect_counts("sign change", 1, 1, 0);

    // A crossing on the W-th sample after arming; then a miss on the W-th, whose sample is below
    // L but does not re-arm; a sample at thr then does not arm.
    mark();
    flush_with(make_settings(THR_D, HYST_D, window_mid));
    take(LEVEL_D - 1, C_POS);
    take(THR_D, C_POS);
    repeat (window_mid - 1) take(THR_D, C_POS);
    take(THR_D, C_NEG);
    take(LEVEL_D - 1, C_POS);
    take(THR_D, C_POS);
    repeat (window_mid - 1) take(THR_D, C_POS);
    take(LEVEL_D - 1, C_POS);
    take(THR_D, C_POS);
    take(THR_D, C_NEG);
    take(LEVEL_D - 1, C_POS);
    take(THR_D, C_POS);
    take(LEVEL_D - 1, C_NEG);
    // The crossing sample above was below L: it does not re-arm either.
    take(THR_D, C_POS);
    take(THR_D, C_NEG);
    expect_counts("window end", 3, 2, 1);

    // Below L while ARMED does not disarm; gaps while armed count nothing, also between n-1 and n.
    mark();
    flush_with(make_settings(THR_D, HYST_D, window_mid));
    take(LEVEL_D - 1, C_POS);
    take(THR_D, C_POS);
    gap();
    take(LEVEL_D - 1, C_POS);
    repeat (3) gap();
    take(DATA_MIN, C_POS);
    repeat (2) gap();
    take(LEVEL_D - 1, C_POS);
    repeat (5) gap();
    take(LEVEL_D - 1, C_NEG);
    if (window_mid == 5) expect_counts("gaps while armed", 1, 1, 0);

    // Window 1: the first sample after arming crosses, or the pulse is missed at once.
    mark();
    flush_with(make_settings(THR_D, HYST_D, 1));
    take(LEVEL_D - 1, C_POS);
    take(THR_D, C_POS);
    take(THR_D, C_NEG);
    take(LEVEL_D - 1, C_POS);
    take(THR_D, C_POS);
    take(THR_D, C_POS);
    take(THR_D, C_NEG);
    expect_counts("window 1", 2, 1, 1);

    // Window WINDOW_MAX: a crossing on its last sample, then a miss there.
    mark();
    flush_with(make_settings(THR_D, HYST_D, WINDOW_MAX));
    take(LEVEL_D - 1, C_POS);
    take(THR_D, C_POS);
    repeat (WINDOW_MAX - 1) take(THR_D, C_POS);
    take(THR_D, C_NEG);
    take(LEVEL_D - 1, C_POS);
    take(THR_D, C_POS);
    repeat (WINDOW_MAX) take(THR_D, C_POS);
    take(THR_D, C_NEG);
    expect_counts("window WINDOW_MAX", 2, 1, 1);

    // The closest crossings, three samples apart with no gap: cfd_trig every third clock.
    mark();
    flush_with(base);
    take(LEVEL_D - 1, C_POS);
    repeat (6) begin
      take(THR_D, C_POS);
      take(LEVEL_D - 1, C_NEG);
      take(LEVEL_D - 1, C_POS);
    end
    expect_counts("closest crossings", 6, 6, 0);

    // A flush in each state: in WAIT; in READY (a sample at thr then does not arm); in ARMED with
    // m > 0 (dropped, not missed; c(n-1) = 0 after it); in the clock after a crossing (cfd_trig
    // still comes).
    mark();
    flush_with(base);
    flush_with(base);
    take(LEVEL_D - 1, C_POS);
    flush_with(base);
    take(THR_D, C_POS);
    take(THR_D, C_NEG);
    take(LEVEL_D - 1, C_POS);
    take(THR_D, C_POS);
    if (base.window > 2) take(THR_D, C_POS);
    flush_with(make_settings(THR_D, HYST_D, 1));
    take(THR_D, C_NEG);
    take(LEVEL_D - 1, C_POS);
    take(THR_D, C_POS);
    take(THR_D, C_NEG);
    flush_with(base);
    expect_trig("flush after a crossing");
    expect_counts("flush", 2, 1, 0);

    // A flush held high, new settings every clock.
    repeat (4) flush_with(make_settings(rng.between(DATA_MIN, DATA_MAX), 0, 1));
    flush_with(base);

    // thr and L at the range ends. thr = DATA_MIN with hyst 0 or all ones: L <= DATA_MIN, no x'
    // is below it, never re-armable.
    mark();
    for (int pass = 0; pass < 2; pass++) begin
      flush_with(make_settings(DATA_MIN, pass == 0 ? 0 : HYST_MAX, 1));
      take(DATA_MIN, C_POS);
      take(DATA_MAX, C_POS);
      take(DATA_MIN, C_NEG);
      take(DATA_MAX, C_NEG);
    end
    // thr = DATA_MAX, hyst all ones: L = DATA_MIN, again nothing below it.
    flush_with(make_settings(DATA_MAX, HYST_MAX, 1));
    take(DATA_MIN, C_POS);
    take(DATA_MAX, C_POS);
    take(DATA_MAX, C_NEG);
    expect_counts("no re-arm at the range ends", 0, 0, 0);
    // thr = DATA_MAX, hyst 0: L = DATA_MAX, re-armed by DATA_MAX - 1, armed only by DATA_MAX.
    mark();
    flush_with(make_settings(DATA_MAX, 0, 1));
    take(DATA_MAX, C_POS);
    take(DATA_MAX - 1, C_POS);
    take(DATA_MAX - 1, C_POS);
    take(DATA_MAX, C_POS);
    take(DATA_MAX, C_NEG);
    // thr = DATA_MAX, hyst all ones less one: L = DATA_MIN + 1, re-armed by DATA_MIN.
    flush_with(make_settings(DATA_MAX, HYST_MAX - 1, 1));
    take(DATA_MIN + 1, C_POS);
    take(DATA_MAX, C_POS);
    take(DATA_MIN, C_POS);
    take(DATA_MAX, C_POS);
    take(DATA_MIN, C_NEG);
    // thr = DATA_MIN + 1, hyst 0: re-armed by DATA_MIN, armed by DATA_MIN + 1.
    flush_with(make_settings(DATA_MIN + 1, 0, 1));
    take(DATA_MIN, C_POS);
    take(DATA_MIN + 1, C_POS);
    take(DATA_MIN, 0);
    expect_counts("thresholds at the range ends", 3, 3, 0);

    // c(n-1) and c(n) at their extremes and next to 0.
    mark();
    flush_with(make_settings(THR_D, HYST_D, 1));
    take(LEVEL_D - 1, 0);
    take(THR_D, C_MAX);
    take(THR_D, C_MIN);
    take(LEVEL_D - 1, C_MIN);
    take(THR_D, 1);
    take(THR_D, -1);
    take(LEVEL_D - 1, C_MAX);
    take(THR_D, 1);
    take(THR_D, 0);
    take(LEVEL_D - 1, C_MIN);
    take(THR_D, C_MAX);
    take(THR_D, 0);
    expect_counts("extreme c", 4, 4, 0);

    // Reset while ARMED, and with cfd_trig high: cfd_trig drops at once; out of reset a sample
    // above L does not arm.
    mark();
    flush_with(make_settings(THR_D, HYST_D, window_mid));
    take(LEVEL_D - 1, C_POS);
    take(THR_D, C_POS);
    take(THR_D, C_POS);
    reset_with(2, make_settings(THR_D, HYST_D, window_mid));
    take(THR_D, C_POS);
    take(THR_D, C_NEG);
    take(LEVEL_D - 1, C_POS);
    take(THR_D, C_POS);
    take(THR_D, C_NEG);
    reset_with(1, base);
    take(THR_D, C_POS);
    take(THR_D, C_NEG);
    if (window_mid == 5) expect_counts("reset", 2, 1, 0);
  endfunction

  // Random settings, the range ends often.
  function automatic settings_t random_settings();
    settings_t settings;
    case (rng.below(
        8
    ))
      0: settings.thr = DATA_MIN;
      1: settings.thr = DATA_MAX;
      2: settings.thr = rng.flip() ? DATA_MIN + 1 : DATA_MAX - 1;
      3: settings.thr = rng.between(-4, 4);
      default: settings.thr = rng.between(DATA_MIN / 2, DATA_MAX);
    endcase
    case (rng.below(
        8
    ))
      0: settings.hyst = 0;
      1: settings.hyst = HYST_MAX;
      2: settings.hyst = rng.flip() ? 1 : HYST_MAX - 1;
      3: settings.hyst = rng.between(0, HYST_MAX);
      default: settings.hyst = rng.between(0, DATA_MAX / 2);
    endcase
    case (rng.below(
        6
    ))
      0: settings.window = 1;
      1: settings.window = WINDOW_MAX;
      2: settings.window = rng.between(1, WINDOW_MAX);
      default: settings.window = rng.between(1, (WINDOW_MAX < 12) ? WINDOW_MAX : 12);
    endcase
    return settings;
  endfunction

  // Settings that let pulses of the pulse phase arm.
  function automatic settings_t pulse_settings();
    settings_t settings;
    settings.thr = rng.between(DATA_MAX / 32 + 1, DATA_MAX / 4 + 1);
    settings.hyst = rng.between(0, settings.thr);
    settings.window = rng.between(1, (WINDOW_MAX < 16) ? WINDOW_MAX : 16);
    if (rng.below(8) == 0) settings.window = WINDOW_MAX;
    return settings;
  endfunction

  // The pulse phase's signal: triangular pulses of random amplitude, rise and fall on a noisy
  // baseline, and c(n) = k x'(n) - 2^FRACTION_W x'(n-D) from a delay line of the bench's own, k and
  // D drawn at each flush.
  int pulse_history[16];
  int pulse_delay;
  longint pulse_fraction;
  int pulse_phase;
  int pulse_rise;
  int pulse_fall;
  int pulse_amplitude;
  int pulse_pause;

  function automatic void new_pulse_filter();
    pulse_delay = rng.between(1, 8);
    pulse_fraction = longint'(rng.below(32'(FRACTION_ONE)));
    for (int index = 0; index < 16; index++) pulse_history[index] = 0;
  endfunction

  function automatic int clamp_sample(longint value);
    longint high = longint'(DATA_MAX);
    longint low = longint'(DATA_MIN);
    return int'((value > high) ? high : (value < low) ? low : value);
  endfunction

  function automatic int next_pulse_sample();
    longint value = longint'(rng.between(-2, 2));
    if (pulse_pause > 0) begin
      pulse_pause--;
    end else begin
      longint amplitude = longint'(pulse_amplitude);
      longint phase = longint'(pulse_phase);
      longint rise = longint'(pulse_rise);
      longint fall = longint'(pulse_fall);
      if (phase < rise) value += amplitude * phase / rise;
      else value += amplitude * (rise + fall - phase) / fall;
      pulse_phase++;
      if (pulse_phase > pulse_rise + pulse_fall) begin
        pulse_phase = 0;
        pulse_rise = rng.between(1, 8);
        pulse_fall = rng.between(1, 24);
        pulse_amplitude = rng.between(DATA_MAX / 16, DATA_MAX);
        if (rng.below(4) == 0) pulse_amplitude = -pulse_amplitude;
        pulse_pause = rng.flip() ? 0 : rng.between(0, 20);
      end
    end
    return clamp_sample(value);
  endfunction

  function automatic longint pulse_c(int x);
    longint c = pulse_fraction * x - FRACTION_ONE * pulse_history[pulse_delay-1];
    for (int index = 15; index > 0; index--) pulse_history[index] = pulse_history[index-1];
    pulse_history[0] = x;
    return c;
  endfunction

  // A sample near the settings' levels, or anywhere.
  function automatic int level_sample();
    longint level_value = longint'(level_of(working));
    case (rng.below(
        8
    ))
      0: return clamp_sample(level_value - 1);
      1: return clamp_sample(level_value);
      2: return clamp_sample(longint'(working.thr) - 1);
      3: return working.thr;
      4: return rng.flip() ? DATA_MIN : DATA_MAX;
      default: return random_sample();
    endcase
  endfunction

  // A c(n) of a chosen sign, 0, an extreme, or anywhere.
  function automatic longint sign_c();
    case (rng.below(
        10
    ))
      0: return 0;
      1: return C_MAX;
      2: return C_MIN;
      3: return rng.flip() ? 1 : -1;
      4, 5, 6: return rng.between_wide(1, C_MAX);
      7, 8: return rng.between_wide(C_MIN, -1);
      default: return random_c();
    endcase
  endfunction

  // Random phases: pulses through a CFD of the bench's own, or levels and signs drawn freely;
  // random gaps, flushes with new settings, resets.
  task automatic random_cases();
    bit pulses = 1'b1;
    int valid_permille = 1000;
    pulse_phase = 0;
    pulse_rise = 4;
    pulse_fall = 8;
    pulse_amplitude = DATA_MAX / 2;
    pulse_pause = 0;
    new_pulse_filter();
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      if (index % 2000 == 0) begin
        pulses = rng.below(3) != 0;
        case (rng.below(
            3
        ))
          0: valid_permille = 1000;
          1: valid_permille = 800;
          default: valid_permille = 300;
        endcase
        new_pulse_filter();
        flush_with(pulses ? pulse_settings() : random_settings());
      end else if (rng.below(400) == 0) begin
        new_pulse_filter();
        flush_with(pulses ? pulse_settings() : random_settings());
      end else if (rng.below(8000) == 0) begin
        new_pulse_filter();
        reset_with(1 + int'(rng.below(3)), pulses ? pulse_settings() : random_settings());
      end else if (int'(rng.below(1000)) >= valid_permille) begin
        gap();
      end else if (pulses) begin
        int x = next_pulse_sample();
        take(x, pulse_c(x));
      end else begin
        take(level_sample(), sign_c());
      end
      run_steps();
    end
  endtask

  initial begin
    rst_n  = 1'b0;
    done   = 1'b0;
    valid  = 1'b0;
    flush  = 1'b0;
    sample = '0;
    c_now  = '0;
    reference_reset();
    apply_settings(make_settings(THR_D, HYST_D, 1));
    decide(1'b0, 1'b0, 0, 0);
    // Out of the random initial state: two edges in reset, then a reset from the bench's task.
    repeat (2) @(posedge clk);
    reset_with(1, make_settings(THR_D, HYST_D, 1));
    directed_steps();
    run_steps();
    random_cases();
    if (arm_count < 100 || rearm_count < 100 || crossing_negative_count < 50 ||
        crossing_zero_count < 10 || crossing_first_count < 10 || crossing_last_count < 10 ||
        missed_count < 20 || closest_count < 10 || crossing_gap_count < 10 ||
        gap_armed_count < 50 || below_level_armed_count < 10 || flush_state_count[WAIT] < 10 ||
        flush_state_count[READY] < 10 || flush_state_count[ARMED] < 10 ||
        reset_armed_count < 1 || reset_trig_count < 1 || window_one_count < 5 ||
        window_max_count < 5 || threshold_end_count < 5 || level_end_count < 5 ||
        c_largest_count < 2 || c_smallest_count < 2)
      fail("stimulus too thin: a corner case was not reached often enough");
    verdict.require_full_run();
    $display("%s", {
             $sformatf
             ("PASS tb_opah_cfd_arming: DATA_W %0d FRACTION_W %0d WINDOW_MAX %0d seed %0d: ",
              DATA_W, FRACTION_W, WINDOW_MAX, SEED),
             $sformatf("%0d cycles, %0d samples, %0d empty slots; %0d arms (%0d re-arms after ",
                       cycle_count, sample_count, gap_count, arm_count, rearm_count),
             $sformatf("the hysteresis), %0d crossings (%0d with c(n) < 0, %0d with c(n) = 0, ",
                       crossing_count, crossing_negative_count, crossing_zero_count),
             $sformatf("%0d on the first and %0d on the W-th sample after arming, %0d after a ",
                       crossing_first_count, crossing_last_count, crossing_gap_count),
             $sformatf("gap, %0d three samples after the last), %0d missed; ", closest_count,
                       missed_count),
             $sformatf("%0d empty slots while armed, %0d samples below L while armed; ",
                       gap_armed_count, below_level_armed_count),
             $sformatf("flushes %0d (WAIT %0d, READY %0d, ARMED %0d), resets %0d (%0d armed, ",
                       flush_count, flush_state_count[WAIT], flush_state_count[READY],
                       flush_state_count[ARMED], reset_count, reset_armed_count),
             $sformatf("%0d with cfd_trig high); arms at W = 1 %0d, at W = %0d %0d; ",
                       reset_trig_count, window_one_count, WINDOW_MAX, window_max_count),
             $sformatf("thr at a range end %0d, L at a range end %0d; c(n) = %0d %0d times, ",
                       threshold_end_count, level_end_count, C_MAX, c_largest_count),
             $sformatf("%0d %0d times", C_MIN, c_smallest_count)});
    done = 1'b1;
  end

endmodule
