// tb_opah_baseline_gate: unit bench of the admission gate against a reference written from the
// specification (Admission line and gate, Shut limit): withdraw = the trigger, or a valid sample
// with the window full and abs(x 2^A - b) > T 2^A (exact here); admit = valid, not withdrawn, not
// held; the hold, trigger-hold and shut counters; the restart at the SHUT_LIMIT-th self-gating
// sample outside a trigger's hold since the last admission. Directed cases, then random traffic.
module tb_opah_baseline_gate #(
    parameter int DATA_W = 8,
    parameter int AVG_LOG2_MAX = 3,
    parameter int HOLD_MAX = 15,
    parameter int SHUT_LIMIT = 32,
    parameter int SEED = 1
);

  import tb_xorshift_pkg::*;
  import tb_verdict_pkg::*;

  localparam int S_W = opah_baseline_pkg::s_w(DATA_W, AVG_LOG2_MAX);
  localparam int H_W = opah_baseline_pkg::value_w(HOLD_MAX);
  localparam int HALF_PERIOD = 5;
  localparam int DRIVE_DELAY = 1;
  localparam int CHECK_DELAY = 2 * HALF_PERIOD - 2;
  localparam int RANDOM_CYCLES = 60000;
  // Random traffic of the shut limit: episodes of a full window whose baseline is far from the
  // samples, each one to three limits long, about 120,000 clocks in all and at least 10 episodes.
  localparam int SHUT_EPISODE_MEAN = 2 * SHUT_LIMIT + 50;
  localparam int SHUT_EPISODES = (120000 / SHUT_EPISODE_MEAN > 10) ?
      120000 / SHUT_EPISODE_MEAN : 10;
  // The directed shut cases run some tens of limits and holds, the trigger trains a few more.
  localparam longint WATCHDOG_CYCLES = 400000 + 160 * (longint'(SHUT_LIMIT) + longint'(HOLD_MAX)) +
      2 * longint'(SHUT_EPISODES) * SHUT_EPISODE_MEAN;
  localparam longint DATA_MAX = (64'sd1 <<< (DATA_W - 1)) - 1;
  localparam longint DATA_MIN = -(64'sd1 <<< (DATA_W - 1));
  localparam longint B_MAX = (64'sd1 <<< (S_W - 1)) - 1;
  localparam longint B_MIN = -(64'sd1 <<< (S_W - 1));
  localparam longint SCALE = 64'sd1 <<< AVG_LOG2_MAX;
  localparam longint THRESHOLD_MAX = (64'sd1 <<< DATA_W) - 1;
  // The baseline of the shut cases: the top of the sample range, so that a sample at the bottom
  // self-gates for every T below all ones and a sample at the top does not.
  localparam longint FAR_BASELINE = DATA_MAX * SCALE;

  typedef struct packed {
    logic                     valid;
    logic                     trig;
    logic signed [DATA_W-1:0] data;
  } bench_slot1_t;

  logic                      clk;
  logic                      rst_n;
  bench_slot1_t              input_gate_slot_s1;
  logic                      input_all_flush_s1;
  logic         [DATA_W-1:0] settings_gate_threshold;
  logic         [   H_W-1:0] settings_gate_hold;
  logic                      window_gate_full;
  logic signed  [   S_W-1:0] window_gate_baseline;
  logic                      gate_guard_withdraw_s1;
  logic                      gate_guard_admit_s1;
  logic                      gate_window_restart_s1;

  opah_baseline_gate #(
      .DATA_W      (DATA_W),
      .AVG_LOG2_MAX(AVG_LOG2_MAX),
      .HOLD_MAX    (HOLD_MAX),
      .SHUT_LIMIT  (SHUT_LIMIT),
      .slot1_t     (bench_slot1_t)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .input_gate_slot_s1     (input_gate_slot_s1),
      .input_all_flush_s1     (input_all_flush_s1),
      .settings_gate_threshold(settings_gate_threshold),
      .settings_gate_hold     (settings_gate_hold),
      .window_gate_full       (window_gate_full),
      .window_gate_baseline   (window_gate_baseline),
      .gate_guard_withdraw_s1 (gate_guard_withdraw_s1),
      .gate_guard_admit_s1    (gate_guard_admit_s1),
      .gate_window_restart_s1 (gate_window_restart_s1)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL tb_opah_baseline_gate: watchdog after %0d clocks", WATCHDOG_CYCLES);
  end

  xorshift32 rng = new(32'h6a7e_0c21 ^ SEED);
  bench_verdict verdict = new("tb_opah_baseline_gate");

  // The reference: the hold, trigger-hold and shut counters at the start of the clock.
  int hold = 0;
  int trig_hold = 0;
  int shut_count = 0;
  // The working H and T, as the settings unit hands them out.
  int working_hold = 0;
  longint working_threshold = 0;
  // The reference's verdict on the last clock run.
  bit last_withdraw = 1'b0;
  bit last_admit = 1'b0;
  bit last_restart = 1'b0;

  longint cycle_count = 0;
  longint admits = 0;
  longint trig_withdraws = 0;
  longint trig_without_sample = 0;
  longint self_gates_high = 0;
  longint self_gates_low = 0;
  longint equal_not_gated = 0;
  longint held_samples = 0;
  longint retriggers = 0;
  longint holds_run_out_max = 0;
  longint gap_in_hold = 0;
  longint flush_in_hold = 0;
  longint not_full_beyond = 0;
  longint resets = 0;
  longint shut_restarts = 0;
  longint restarts_hold_cleared = 0;
  longint restarts_paused = 0;
  longint restarts_random = 0;
  longint restarts_train = 0;
  longint admitted_after_restart = 0;
  longint trig_after_restart = 0;
  longint runs_one_short = 0;
  longint paused_one_short = 0;
  longint shut_clear_admit = 0;
  longint shut_trigger_holds = 0;
  longint shut_gaps = 0;
  longint shut_held_in_t = 0;
  longint self_gated_in_trig_hold = 0;
  longint flush_in_run = 0;
  longint reset_in_run = 0;
  // Whether a trigger came while the shut counter was nonzero since it was last cleared.
  bit paused_since_clear = 1'b0;
  // Whether the current hold started at HOLD_MAX and has not been restarted since.
  bit hold_from_max = 1'b0;

  function automatic void fail(string what);
    verdict.fail(cycle_count, what);
  endfunction

  function automatic longint abs_wide(longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic longint random_data();
    case (rng.below(
        10
    ))
      0: return DATA_MAX;
      1: return DATA_MIN;
      2: return 0;
      default: return rng.between_wide(DATA_MIN, DATA_MAX);
    endcase
  endfunction

  // A baseline in the window's range most of the time, now and then anywhere in S_W bits.
  function automatic longint random_baseline();
    case (rng.below(
        8
    ))
      0: return rng.between_wide(B_MIN, B_MAX);
      1: return B_MAX;
      2: return B_MIN;
      default: return rng.between_wide(DATA_MIN * SCALE, DATA_MAX * SCALE);
    endcase
  endfunction

  // One clock of the s1 slot. Inputs just after the edge, outputs compared before the next edge,
  // then the reference takes the edge.
  task automatic run_cycle(bit valid, bit trig, longint data, bit full, longint baseline,
                           bit flush);
    bit exceed;
    bit self_gate;
    bit withdraw;
    bit admit;
    bit counted;
    bit restart;
    longint difference;
    @(posedge clk);
    #(DRIVE_DELAY);
    input_gate_slot_s1.valid = valid;
    input_gate_slot_s1.trig = trig;
    input_gate_slot_s1.data = DATA_W'(data);
    input_all_flush_s1 = flush;
    settings_gate_threshold = DATA_W'(working_threshold);
    settings_gate_hold = H_W'(working_hold);
    window_gate_full = full;
    window_gate_baseline = S_W'(baseline);
    // The specification: abs(x 2^A - b) > T 2^A, exactly.
    difference = data * SCALE - baseline;
    exceed = abs_wide(difference) > working_threshold * SCALE;
    self_gate = valid && full && exceed;
    withdraw = trig || self_gate;
    admit = valid && !withdraw && hold == 0;
    // Shut limit: a self-gating sample without a trigger, outside a trigger's hold, counts; the
    // SHUT_LIMIT-th since the last admission restarts the window. A flush clock never restarts.
    counted = self_gate && !trig && trig_hold == 0 && !flush;
    restart = counted && shut_count == SHUT_LIMIT - 1;
    #(CHECK_DELAY - DRIVE_DELAY);
    if (gate_guard_withdraw_s1 !== withdraw)
      fail($sformatf(
           "withdraw %b, expected %b (valid %b trig %b x %0d full %b b %0d T %0d)",
           gate_guard_withdraw_s1,
           withdraw,
           valid,
           trig,
           data,
           full,
           baseline,
           working_threshold
           ));
    if (gate_guard_admit_s1 !== admit)
      fail($sformatf(
           "admit %b, expected %b (valid %b withdraw %b hold %0d)",
           gate_guard_admit_s1,
           admit,
           valid,
           withdraw,
           hold
           ));
    if (gate_window_restart_s1 !== restart)
      fail($sformatf(
           "restart %b, expected %b (valid %b trig %b admit %b flush %b shut count %0d %s",
           gate_window_restart_s1,
           restart,
           valid,
           trig,
           admit,
           flush,
           shut_count,
           $sformatf(
               "of SHUT_LIMIT %0d, trigger hold %0d, hold %0d)", SHUT_LIMIT, trig_hold, hold
           )
           ));
    if (admit) admits++;
    if (trig) begin
      trig_withdraws++;
      if (!valid) trig_without_sample++;
    end
    if (self_gate && !trig) begin
      if (difference > 0) self_gates_high++;
      else self_gates_low++;
    end
    if (valid && full && !exceed && abs_wide(difference) == working_threshold * SCALE)
      equal_not_gated++;
    if (valid && !full && exceed) not_full_beyond++;
    if (valid && !withdraw && hold != 0) held_samples++;
    if (withdraw && hold != 0) retriggers++;
    if (!valid && hold != 0) gap_in_hold++;
    if (flush && hold != 0) flush_in_hold++;
    if (hold == 1 && hold_from_max && !withdraw && !flush) holds_run_out_max++;
    if (last_restart && valid && !trig && admit) admitted_after_restart++;
    if (last_restart && trig) trig_after_restart++;
    if (restart) begin
      shut_restarts++;
      // the hold would otherwise be nonzero after this edge
      if (working_hold != 0) restarts_hold_cleared++;
      if (paused_since_clear) restarts_paused++;
    end
    if (shut_count != 0) begin
      if (admit) shut_clear_admit++;
      if (trig) shut_trigger_holds++;
      if (!valid && !trig) shut_gaps++;
      if (valid && !withdraw && hold != 0) shut_held_in_t++;
      if (flush) flush_in_run++;
    end
    if (shut_count == SHUT_LIMIT - 1) begin
      if (admit || flush) runs_one_short++;
      else if (!counted) paused_one_short++;
    end
    if (self_gate && !trig && trig_hold != 0) self_gated_in_trig_hold++;
    // The edge: flush clears every counter. A restart clears the hold, otherwise a withdraw loads
    // H and a nonzero counter counts down; only a trigger loads the trigger-hold counter.
    if (flush) begin
      hold = 0;
      trig_hold = 0;
      shut_count = 0;
      hold_from_max = 1'b0;
      paused_since_clear = 1'b0;
    end else begin
      if (restart) begin
        hold = 0;
        hold_from_max = 1'b0;
      end else if (withdraw) begin
        hold = working_hold;
        hold_from_max = (working_hold == HOLD_MAX);
      end else if (hold != 0) begin
        hold--;
      end
      if (trig) trig_hold = working_hold;
      else if (trig_hold != 0) trig_hold--;
      // only an admission (or the restart itself) clears the count; a trigger leaves it
      if (trig && shut_count != 0) paused_since_clear = 1'b1;
      if (admit || restart) begin
        shut_count = 0;
        paused_since_clear = 1'b0;
      end else if (counted) begin
        shut_count++;
      end
    end
    last_withdraw = withdraw;
    last_admit = admit;
    last_restart = restart;
    cycle_count++;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) run_cycle(1'b0, 1'b0, 0, 1'b0, 0, 1'b0);
  endtask

  task automatic samples(int count, bit full, longint baseline);
    repeat (count) run_cycle(1'b1, 1'b0, random_data(), full, baseline, 1'b0);
  endtask

  // A capture: a flush clock with an empty slot (the input stage empties it) and the new H and T.
  task automatic capture(int new_hold, longint new_threshold);
    // the settings unit hands out H clamped to HOLD_MAX
    working_hold = (new_hold > HOLD_MAX) ? HOLD_MAX : new_hold;
    working_threshold = new_threshold;
    run_cycle(1'b0, 1'b0, 0, 1'b0, 0, 1'b1);
  endtask

  task automatic reset_mid(int cycles);
    resets++;
    if (shut_count != 0) reset_in_run++;
    if (shut_count == SHUT_LIMIT - 1) runs_one_short++;
    @(posedge clk);
    #(DRIVE_DELAY);
    input_gate_slot_s1.valid = 1'b1;
    input_gate_slot_s1.trig  = 1'b1;
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #(DRIVE_DELAY);
    input_gate_slot_s1.valid = 1'b0;
    input_gate_slot_s1.trig = 1'b0;
    rst_n = 1'b1;
    hold = 0;
    trig_hold = 0;
    shut_count = 0;
    hold_from_max = 1'b0;
    paused_since_clear = 1'b0;
    last_admit = 1'b0;
    last_restart = 1'b0;
    cycle_count += cycles;
  endtask

  // The self-gating boundary for one x, b pair: at T 2^A exactly and one LSB of b either side.
  task automatic boundary(longint data, longint threshold, bit above);
    longint edge_baseline;
    longint sign = above ? 1 : -1;
    working_threshold = threshold;
    // x 2^A - b = sign T 2^A, then one LSB of b further out and one further in.
    edge_baseline = data * SCALE - sign * threshold * SCALE;
    if (edge_baseline < B_MIN || edge_baseline > B_MAX) return;
    run_cycle(1'b1, 1'b0, data, 1'b1, edge_baseline, 1'b0);
    if (edge_baseline - sign >= B_MIN && edge_baseline - sign <= B_MAX)
      run_cycle(1'b1, 1'b0, data, 1'b1, edge_baseline - sign, 1'b0);
    if (edge_baseline + sign >= B_MIN && edge_baseline + sign <= B_MAX)
      run_cycle(1'b1, 1'b0, data, 1'b1, edge_baseline + sign, 1'b0);
    // The same beyond the boundary with the window not full: never gated.
    if (edge_baseline - sign >= B_MIN && edge_baseline - sign <= B_MAX)
      run_cycle(1'b1, 1'b0, data, 1'b0, edge_baseline - sign, 1'b0);
    idle(working_hold + 1);
  endtask

  task automatic directed_cases();
    // Hold 0: the sample right after a trigger is admitted; a trigger without a sample too.
    capture(0, THRESHOLD_MAX);
    samples(3, 1'b1, 0);
    run_cycle(1'b1, 1'b1, random_data(), 1'b1, 0, 1'b0);
    samples(2, 1'b1, 0);
    run_cycle(1'b0, 1'b1, 0, 1'b1, 0, 1'b0);
    samples(2, 1'b1, 0);
    // Hold 1 and HOLD_MAX, with and without a sample on the trigger, samples and gaps in the
    // hold, a retrigger inside it and a hold that runs out.
    capture(1, THRESHOLD_MAX);
    run_cycle(1'b1, 1'b1, random_data(), 1'b0, 0, 1'b0);
    samples(3, 1'b0, 0);
    run_cycle(1'b0, 1'b1, 0, 1'b0, 0, 1'b0);
    idle(1);
    samples(2, 1'b0, 0);
    capture(HOLD_MAX, THRESHOLD_MAX);
    run_cycle(1'b1, 1'b1, random_data(), 1'b1, 0, 1'b0);
    for (int index = 0; index < HOLD_MAX + 2; index++) begin
      if (index % 3 == 1) idle(1);
      else samples(1, 1'b1, 0);
    end
    run_cycle(1'b0, 1'b1, 0, 1'b1, 0, 1'b0);
    samples(HOLD_MAX / 2, 1'b1, 0);
    run_cycle(1'b1, 1'b1, random_data(), 1'b1, 0, 1'b0);
    samples(HOLD_MAX + 2, 1'b1, 0);
    // A flush inside a hold ends it.
    run_cycle(1'b1, 1'b1, random_data(), 1'b1, 0, 1'b0);
    samples(1, 1'b1, 0);
    capture(HOLD_MAX, THRESHOLD_MAX);
    samples(3, 1'b1, 0);
    // Self-gating at the boundary, both signs, several T including 0 and all ones.
    capture(2, 0);
    for (int index = 0; index < 40; index++) begin
      boundary(random_data(), (index < 4) ? 0 : ((index < 8) ? THRESHOLD_MAX : rng.between_wide(
               0, THRESHOLD_MAX)), index % 2 == 0);
    end
    // T = 0 gates every sample not exactly at the baseline; all ones never self-gates.
    working_threshold = 0;
    run_cycle(1'b1, 1'b0, 5, 1'b1, 5 * SCALE, 1'b0);
    run_cycle(1'b1, 1'b0, 5, 1'b1, 5 * SCALE + 1, 1'b0);
    idle(working_hold + 1);
    working_threshold = THRESHOLD_MAX;
    run_cycle(1'b1, 1'b0, DATA_MAX, 1'b1, DATA_MIN * SCALE, 1'b0);
    run_cycle(1'b1, 1'b0, DATA_MIN, 1'b1, DATA_MAX * SCALE, 1'b0);
    // A self-gating sample inside a hold restarts it.
    capture(3, 1);
    run_cycle(1'b1, 1'b1, 0, 1'b1, 0, 1'b0);
    run_cycle(1'b1, 1'b0, 0, 1'b1, 0, 1'b0);
    run_cycle(1'b1, 1'b0, DATA_MAX, 1'b1, 0, 1'b0);
    samples(5, 1'b1, 0);
    reset_mid(2);
    samples(2, 1'b1, 0);
  endtask

  // The shut cases' samples against FAR_BASELINE with the window full: one that self-gates (at
  // least T + 1 below the baseline; T is below all ones there) and one within T of it, admitted
  // unless held.
  function automatic longint far_data();
    return rng.between_wide(DATA_MIN, DATA_MAX - working_threshold - 1);
  endfunction

  function automatic longint near_data();
    longint offset = rng.between_wide(0, working_threshold);
    return (offset > DATA_MAX - DATA_MIN) ? DATA_MIN : DATA_MAX - offset;
  endfunction

  task automatic far_sample(bit trig = 1'b0);
    run_cycle(1'b1, trig, far_data(), 1'b1, FAR_BASELINE, 1'b0);
  endtask

  task automatic near_sample(bit full = 1'b1, bit trig = 1'b0);
    run_cycle(1'b1, trig, near_data(), full, FAR_BASELINE, 1'b0);
  endtask

  task automatic expect_restarts(string what, longint restarts_before, longint expected);
    if (shut_restarts - restarts_before != expected)
      fail($sformatf(
           "bench: %s gave %0d restarts in the reference, the case needs %0d",
           what,
           shut_restarts - restarts_before,
           expected
           ));
  endtask

  // After a slot that the case means to leave the shut count as it is: no admission, no restart.
  task automatic expect_count_kept(string what, int count_before);
    if (last_admit || last_restart || shut_count != count_before)
      fail($sformatf(
           "bench: %s took the reference's shut count from %0d to %0d (admit %b, restart %b)",
           what,
           count_before,
           shut_count,
           last_admit,
           last_restart
           ));
  endtask

  task automatic gaps(int count);
    int count_before = shut_count;
    repeat (count) begin
      run_cycle(1'b0, 1'b0, 0, 1'b1, FAR_BASELINE, 1'b0);
      expect_count_kept("an empty slot", count_before);
    end
  endtask

  // Up to `count` samples within T while the hold counter runs (fewer if it runs out first): held,
  // so neither counted nor admitted.
  task automatic held_in_t(int count);
    int count_before = shut_count;
    for (int index = 0; index < count && hold != 0; index++) begin
      near_sample();
      expect_count_kept("a held sample within T", count_before);
    end
  endtask

  localparam int TRIG_SELF_GATING = 0;
  localparam int TRIG_WITHIN_T = 1;
  localparam int TRIG_EMPTY = 2;
  localparam int TRIG_ANY = 3;

  // A trigger (on a self-gating sample, on one within T or in an empty slot) and the H slots of
  // its hold: self-gating samples, samples within T and gaps; with may_retrigger, now and then a
  // second trigger inside, whose hold then runs in full. None of them counts or clears the count.
  task automatic trigger_span(int kind = TRIG_ANY, bit may_retrigger = 1'b1);
    int count_before = shut_count;
    int left = working_hold;
    bit retriggered = !may_retrigger;
    if (kind == TRIG_ANY) kind = int'(rng.below(3));
    case (kind)
      TRIG_SELF_GATING: far_sample(1'b1);
      TRIG_WITHIN_T: near_sample(1'b1, 1'b1);
      default: run_cycle(1'b0, 1'b1, 0, 1'b1, FAR_BASELINE, 1'b0);
    endcase
    expect_count_kept("a trigger", count_before);
    while (left > 0) begin
      if (!retriggered && rng.below(4 * working_hold) == 0) begin
        retriggered = 1'b1;
        far_sample(1'b1);
        left = working_hold;
      end else begin
        case (rng.below(
            6
        ))
          0: run_cycle(1'b0, 1'b0, 0, 1'b1, FAR_BASELINE, 1'b0);
          1: near_sample();
          default: far_sample();
        endcase
        left--;
      end
      expect_count_kept("a slot in a trigger's hold", count_before);
    end
    if (trig_hold != 0) fail("bench: the reference's trigger hold outlasts H");
  endtask

  localparam int MIX_GAPS = 1;
  localparam int MIX_HELD = 2;
  localparam int MIX_TRIGGERS = 4;
  localparam int MIX_ALL = MIX_GAPS | MIX_HELD | MIX_TRIGGERS;

  // `count` counted samples (self-gating, no trigger, outside a trigger's hold; the window full)
  // and between them, as `mix` asks, gaps, held samples within T and one to three triggers with
  // their holds: none of those counts or clears. Only the sample that brings the count to
  // SHUT_LIMIT may restart the window, and it must.
  task automatic counted_run(int count, int mix = 0);
    longint restarts_before = shut_restarts;
    int start_count = shut_count;
    int triggers_left = ((mix & MIX_TRIGGERS) != 0) ? 1 + int'(rng.below(3)) : 0;
    if (triggers_left > count) triggers_left = count;
    if (start_count + count > SHUT_LIMIT) fail("bench: a counted run beyond the limit");
    for (int index = 0; index < count; index++) begin
      if ((mix & MIX_GAPS) != 0 && rng.below(8) == 0) gaps(1 + int'(rng.below(3)));
      if ((mix & MIX_HELD) != 0 && rng.below(8) == 0) held_in_t(1 + int'(rng.below(3)));
      if (triggers_left > 0 && int'(rng.below(count - index)) < triggers_left) begin
        trigger_span();
        triggers_left--;
        if ((mix & MIX_HELD) != 0) held_in_t(1 + int'(rng.below(3)));
      end
      if (trig_hold != 0) fail("bench: a counted sample inside a trigger's hold");
      far_sample();
      if (last_admit) fail("bench: a counted sample was admitted");
      if (last_restart != (start_count + index + 1 == SHUT_LIMIT)) begin
        if (last_restart) fail("bench: the reference restarted before the limit");
        else fail("bench: the reference did not restart at the limit");
      end
    end
    expect_restarts("a counted run", restarts_before, (start_count + count == SHUT_LIMIT) ? 1 : 0);
  endtask

  // A baseline step under a train of triggers `spacing` clocks apart: after a few admitted samples
  // (count 0) every sample is beyond T, the first trigger within one spacing of the step, gaps at
  // random when with_gaps. The case counts on its own the samples that are neither a trigger's
  // nor in the H slots after one; the SHUT_LIMIT-th must restart the window, and the next sample
  // (the window empty) is admitted. A spacing of H + 2 or more leaves samples to count.
  task automatic trigger_train(int spacing, bit with_gaps);
    int phase = int'(rng.below(spacing));
    int per_period = spacing - working_hold - 1;
    // slots since the last trigger; -1 before the first
    int since_trigger = -1;
    int tally = 0;
    bit done = 1'b0;
    longint clock = 0;
    int periods = SHUT_LIMIT / ((per_period > 0) ? per_period : 1) + 2;
    longint bound = 2 * longint'(spacing) * longint'(periods);
    longint restarts_before = shut_restarts;
    if (per_period < 1) fail("bench: a trigger train with no slot outside the holds");
    gaps(hold);
    repeat (3) begin
      near_sample();
      if (!last_admit) fail("bench: a sample before the step was not admitted");
    end
    while (!done) begin
      bit trig = clock % longint'(spacing) == longint'(phase);
      bit valid = !(with_gaps && rng.below(8) == 0);
      bit counts;
      if (trig) since_trigger = 0;
      else if (since_trigger >= 0) since_trigger++;
      counts = valid && !trig && (since_trigger < 0 || since_trigger > working_hold);
      run_cycle(valid, trig, far_data(), 1'b1, FAR_BASELINE, 1'b0);
      if (counts) tally++;
      if (last_admit) fail("bench: a sample of the train was admitted");
      if (last_restart != (counts && tally == SHUT_LIMIT))
        fail($sformatf(
             "bench: the reference's restart %b after %0d samples counted by the case",
             last_restart,
             tally
             ));
      done = last_restart;
      clock++;
      if (clock > bound) begin
        fail("bench: the trigger train ran past its bound");
        done = 1'b1;
      end
    end
    expect_restarts("a trigger train", restarts_before, 1);
    restarts_train++;
    near_sample(1'b0);
    if (!last_admit) fail("bench: the sample after the train's restart was not admitted");
  endtask

  task automatic shut_cases();
    longint restarts_before;
    int small_hold = (HOLD_MAX < 3) ? HOLD_MAX : 3;
    int quarter = (SHUT_LIMIT < 8) ? 1 : SHUT_LIMIT / 4;
    // H = 0: SHUT_LIMIT - 1 counted samples and an admission (no restart), then SHUT_LIMIT
    // (restart at the last one); the slot after it is admitted, as the window is empty.
    capture(0, 0);
    counted_run(SHUT_LIMIT - 1);
    near_sample();
    if (!last_admit || shut_count != 0) fail("bench: the admission did not clear the count");
    counted_run(SHUT_LIMIT);
    near_sample(1'b0);
    if (!last_admit) fail("bench: the sample after a restart was not admitted");
    // H = HOLD_MAX: gaps, held samples within T and triggers with their holds of HOLD_MAX inside
    // SHUT_LIMIT - 1 counted samples: no restart. Gaps until the hold runs out, then an admission
    // clears the count; SHUT_LIMIT with the same inside restart at the last, and the restart
    // clears the hold: the next sample within T is admitted with the window still full.
    capture(HOLD_MAX, rng.between_wide(0, THRESHOLD_MAX - 1));
    counted_run(SHUT_LIMIT - 1, MIX_ALL);
    gaps(hold);
    near_sample();
    if (!last_admit || shut_count != 0) fail("bench: the admission did not clear the count");
    counted_run(SHUT_LIMIT, MIX_ALL);
    near_sample();
    if (!last_admit) fail("bench: the hold was not cleared by the restart");
    // The same at a small hold and at H = 0 (a trigger's slot alone pauses the count).
    capture(small_hold, rng.between_wide(0, THRESHOLD_MAX - 1));
    counted_run(SHUT_LIMIT - 1, MIX_ALL);
    gaps(hold);
    near_sample();
    counted_run(SHUT_LIMIT, MIX_ALL);
    capture(0, rng.between_wide(0, THRESHOLD_MAX - 1));
    counted_run(SHUT_LIMIT - 1, MIX_GAPS | MIX_TRIGGERS);
    near_sample();
    counted_run(SHUT_LIMIT, MIX_GAPS | MIX_TRIGGERS);
    // One short of the limit a trigger on a self-gating sample and one in an empty slot, each with
    // its hold of HOLD_MAX, and held samples within T pause the count; one more counted sample
    // restarts. A trigger in the slot after the restart (window not full) is withdrawn, not
    // admitted; its hold of HOLD_MAX with self-gating samples counts nothing; the count starts
    // after it.
    capture(HOLD_MAX, 0);
    counted_run(SHUT_LIMIT - 1, MIX_GAPS);
    trigger_span(TRIG_SELF_GATING);
    trigger_span(TRIG_EMPTY);
    held_in_t(3);
    counted_run(1);
    near_sample(1'b0, 1'b1);
    restarts_before = shut_restarts;
    repeat (HOLD_MAX) far_sample();
    counted_run(SHUT_LIMIT - 1);
    expect_restarts("SHUT_LIMIT - 1 counted after a trigger's hold", restarts_before, 0);
    counted_run(1);
    // Triggers H + 1 clocks apart leave no slot outside their holds: the count holds through them
    // and goes on after the last hold.
    counted_run(SHUT_LIMIT / 2, MIX_HELD);
    repeat (4) trigger_span(TRIG_ANY, 1'b0);
    counted_run(SHUT_LIMIT - SHUT_LIMIT / 2);
    // One exceeding sample counts one and the HOLD_MAX held samples within T after it none: at
    // SHUT_LIMIT - 2 they leave the count one short, and the next self-gating sample restarts.
    // From 0, three times, each ended by an admission.
    counted_run(SHUT_LIMIT - 2, MIX_GAPS);
    counted_run(1);
    held_in_t(HOLD_MAX);
    if (hold != 0 || shut_count != SHUT_LIMIT - 1)
      fail("bench: the exceeding sample's hold did not end one short of the limit");
    counted_run(1);
    repeat (3) begin
      counted_run(1);
      held_in_t(HOLD_MAX);
      near_sample();
      if (!last_admit) fail("bench: the sample after a hold of HOLD_MAX was not admitted");
    end
    // A long gap inside a count holds it.
    restarts_before = shut_restarts;
    counted_run(SHUT_LIMIT / 2, MIX_GAPS);
    gaps(SHUT_LIMIT + 5);
    counted_run(SHUT_LIMIT - SHUT_LIMIT / 2 - 1);
    expect_restarts("a count with a long gap", restarts_before, 0);
    counted_run(1);
    // Trigger trains after a step, spaced from H + 2 (one counted sample between two holds) to
    // SHUT_LIMIT + H (SHUT_LIMIT - 1 between them): each restarts the window.
    capture(0, 0);
    trigger_train(2, 1'b0);
    capture(small_hold, rng.between_wide(0, THRESHOLD_MAX - 1));
    trigger_train(small_hold + 2, 1'b0);
    trigger_train(small_hold + 2 + int'(rng.below(SHUT_LIMIT - 1)), 1'b1);
    trigger_train(small_hold + SHUT_LIMIT, 1'b1);
    capture(HOLD_MAX, 0);
    trigger_train(HOLD_MAX + SHUT_LIMIT, 1'b0);
    trigger_train(HOLD_MAX + 1 + (SHUT_LIMIT + 1) / 2, 1'b0);
    trigger_train(HOLD_MAX + 1 + quarter + int'(rng.below(SHUT_LIMIT - quarter)), 1'b1);
    // the closest spacing at the largest hold where the run stays short
    if (longint'(SHUT_LIMIT) * (longint'(HOLD_MAX) + 2) <= 100000)
      trigger_train(HOLD_MAX + 2, 1'b1);
    // Flush and reset mid-count, the flush once one short and once held two clocks: each clears
    // the count, which then needs SHUT_LIMIT counted samples again.
    capture(small_hold, 0);
    counted_run(SHUT_LIMIT - 1, MIX_GAPS | MIX_HELD);
    capture(small_hold, 0);
    counted_run(SHUT_LIMIT / 2, MIX_TRIGGERS);
    capture(small_hold, 0);
    capture(small_hold, 0);
    counted_run(SHUT_LIMIT - 1);
    reset_mid(2);
    counted_run(SHUT_LIMIT - 1, MIX_GAPS | MIX_TRIGGERS);
    reset_mid(1);
    counted_run(SHUT_LIMIT, MIX_ALL);
    // Restarts back to back with the window kept full: the count starts again from 0.
    capture(HOLD_MAX, 0);
    counted_run(SHUT_LIMIT);
    counted_run(SHUT_LIMIT, MIX_GAPS | MIX_HELD);
    // A flush and a reset inside a trigger's hold end it: the count starts at once after them.
    far_sample(1'b1);
    repeat (HOLD_MAX / 2) far_sample();
    capture(HOLD_MAX, 0);
    counted_run(SHUT_LIMIT);
    far_sample(1'b1);
    repeat (HOLD_MAX / 2) far_sample();
    reset_mid(1);
    counted_run(SHUT_LIMIT);
    idle(2);
  endtask

  task automatic random_cases();
    int trig_permille = 20;
    int valid_permille = 800;
    bit full = 1'b1;
    longint baseline = 0;
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      if (index % 700 == 0) begin
        trig_permille = int'(rng.below(60));
        valid_permille = (rng.below(4) == 0) ? 1000 : 300 + int'(rng.below(701));
        full = rng.below(5) != 0;
        baseline = random_baseline();
      end
      if (rng.below(20000) == 0) reset_mid(1 + int'(rng.below(3)));
      else if (rng.below(900) == 0) begin
        case (rng.below(
            4
        ))
          0: capture(0, rng.between_wide(0, THRESHOLD_MAX));
          1: capture(HOLD_MAX, rng.between_wide(0, THRESHOLD_MAX));
          default: capture(int'(rng.below(HOLD_MAX + 1)), rng.between_wide(0, THRESHOLD_MAX));
        endcase
      end else begin
        longint data;
        bit valid = int'(rng.below(1000)) < valid_permille;
        bit trig = int'(rng.below(1000)) < trig_permille;
        // Samples near the baseline so that the self-gating decision goes both ways.
        if (rng.flip()) data = random_data();
        else begin
          data = baseline / SCALE +
              rng.between_wide(-2 * working_threshold - 2, 2 * working_threshold + 2);
          if (data > DATA_MAX) data = DATA_MAX;
          if (data < DATA_MIN) data = DATA_MIN;
        end
        run_cycle(valid, trig, data, full, baseline, 1'b0);
        if (rng.below(50) == 0) baseline = random_baseline();
      end
    end
  endtask

  // Random traffic that reaches the shut limit: a full window whose baseline is far from most
  // samples; self-gating samples, now and then one within T (admitted unless held: it clears the
  // count), gaps, triggers in some episodes at most one per 2 (H + 1) clocks so that their holds
  // leave slots to count, now and then a flush or a reset. The bench stands in for the window: a
  // restart empties it (not full) until a random number of admissions fill it again with the
  // same far baseline.
  task automatic shut_random_cases();
    int rare_period = (10 * SHUT_LIMIT > 500) ? 10 * SHUT_LIMIT : 500;
    for (int episode = 0; episode < SHUT_EPISODES; episode++) begin
      int length = SHUT_LIMIT + int'(rng.below(2 * SHUT_LIMIT)) + 50;
      int near_per_million = rng.flip() ? 0 : int'(rng.below(1000000 / SHUT_LIMIT + 1));
      int valid_permille = (rng.below(3) == 0) ? 1000 : 500 + int'(rng.below(501));
      int trig_per_million;
      bit full = 1'b1;
      int fill_left = 0;
      longint restarts_before = shut_restarts;
      case (rng.below(
          4
      ))
        0: capture(0, rng.between_wide(0, THRESHOLD_MAX / 2));
        1: capture(HOLD_MAX, rng.between_wide(0, THRESHOLD_MAX / 2));
        default: capture(int'(rng.below(HOLD_MAX + 1)), rng.between_wide(0, THRESHOLD_MAX / 2));
      endcase
      trig_per_million = (rng.below(3) == 0) ? 0 : int'(rng.below(500000 / (working_hold + 1) + 1));
      for (int index = 0; index < length; index++) begin
        if (rng.below(2 * rare_period) == 0) reset_mid(1 + int'(rng.below(2)));
        else if (rng.below(rare_period) == 0) capture(working_hold, working_threshold);
        else begin
          bit valid = int'(rng.below(1000)) < valid_permille;
          bit trig = int'(rng.below(1000000)) < trig_per_million;
          longint data = (int'(rng.below(1000000)) < near_per_million) ? near_data() : far_data();
          run_cycle(valid, trig, data, full, FAR_BASELINE, 1'b0);
          if (last_restart) begin
            full = 1'b0;
            fill_left = 1 + int'(rng.below(int'(2 * SCALE + 2)));
          end else if (!full && last_admit) begin
            fill_left--;
            if (fill_left == 0) full = 1'b1;
          end
        end
      end
      restarts_random += shut_restarts - restarts_before;
    end
  endtask

  initial begin
    input_gate_slot_s1 = '0;
    input_all_flush_s1 = 1'b0;
    settings_gate_threshold = '0;
    settings_gate_hold = '0;
    window_gate_full = 1'b0;
    window_gate_baseline = '0;
    // From random initial state: reset at once, released after a few clocks.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    directed_cases();
    shut_cases();
    random_cases();
    shut_random_cases();
    if (trig_without_sample == 0 || self_gates_high == 0 || self_gates_low == 0 ||
        equal_not_gated < 4 || retriggers == 0 || holds_run_out_max == 0 || gap_in_hold == 0 ||
        flush_in_hold == 0 || not_full_beyond == 0 || held_samples == 0 || resets < 2)
      fail($sformatf(
           "stimulus too thin: %0d trig without sample, %0d/%0d self-gates, %0d equal, %0d %s",
           trig_without_sample,
           self_gates_high,
           self_gates_low,
           equal_not_gated,
           retriggers,
           $sformatf(
               "retriggers, %0d max holds run out, %0d gaps in hold, %0d flushes in hold, %0d %s",
               holds_run_out_max,
               gap_in_hold,
               flush_in_hold,
               not_full_beyond,
               $sformatf(
                   "not full beyond T, %0d held, %0d resets", held_samples, resets
               )
           )
           ));
    if (restarts_hold_cleared < 4 || restarts_paused < 3 ||
        restarts_random < longint'(SHUT_EPISODES / 2) || admitted_after_restart < 3 ||
        trig_after_restart == 0 || runs_one_short < 4 || paused_one_short < 3 ||
        shut_clear_admit < 3 || shut_trigger_holds < 3 || shut_gaps == 0 || shut_held_in_t < 3 ||
        self_gated_in_trig_hold < 2 * HOLD_MAX || flush_in_run < 2 || reset_in_run < 2)
      fail($sformatf(
           "stimulus too thin: %0d restarts clearing a hold, %0d after a pause, %0d %s",
           restarts_hold_cleared,
           restarts_paused,
           restarts_random,
           $sformatf(
               "random, %0d admitted and %0d triggers after a restart, %0d/%0d one short %s",
               admitted_after_restart,
               trig_after_restart,
               runs_one_short,
               paused_one_short,
               $sformatf(
                   "cleared/paused, %0d/%0d/%0d/%0d admissions/triggers/gaps/held in a count, %s",
                   shut_clear_admit,
                   shut_trigger_holds,
                   shut_gaps,
                   shut_held_in_t,
                   $sformatf(
                       "%0d self-gating in a trigger's hold, %0d flushes and %0d resets in a count",
                       self_gated_in_trig_hold,
                       flush_in_run,
                       reset_in_run
                   )
               )
           )
           ));
    verdict.require_full_run();
    $display("%s", {
             $sformatf("PASS tb_opah_baseline_gate: DATA_W %0d, AVG_LOG2_MAX %0d, HOLD_MAX %0d, ",
                       DATA_W, AVG_LOG2_MAX, HOLD_MAX),
             $sformatf("SHUT_LIMIT %0d, seed %0d: %0d cycles, %0d admitted, %0d trigger ",
                       SHUT_LIMIT, SEED, cycle_count, admits, trig_withdraws),
             $sformatf("withdraws (%0d without a sample), %0d self-gates above and %0d below, ",
                       trig_without_sample, self_gates_high, self_gates_low),
             $sformatf("%0d at T 2^A exactly not gated, %0d held samples, %0d retriggers, ",
                       equal_not_gated, held_samples, retriggers),
             $sformatf("%0d holds of HOLD_MAX run out, %0d gap clocks and %0d flushes in a hold, ",
                       holds_run_out_max, gap_in_hold, flush_in_hold),
             $sformatf("%0d resets; %0d shut restarts (%0d after a trigger's pause, %0d in ",
                       resets, shut_restarts, restarts_paused, restarts_train),
             $sformatf("trigger trains, %0d random), %0d/%0d counts one short cleared/paused, ",
                       restarts_random, runs_one_short, paused_one_short),
             $sformatf("%0d admissions, %0d triggers, %0d gaps and %0d held samples within T ",
                       shut_clear_admit, shut_trigger_holds, shut_gaps, shut_held_in_t),
             $sformatf("in a count, %0d self-gating in a trigger's hold, %0d flushes and %0d ",
                       self_gated_in_trig_hold, flush_in_run, reset_in_run), "resets in a count"});
    $finish;
  end

endmodule
