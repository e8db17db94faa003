// tb_opah_baseline_gate: unit bench of the admission gate against a reference written from the
// specification (Admission line and gate, Shut limit): withdraw = the trigger, or a valid sample
// with the window full and abs(x 2^A - b) > T 2^A (exact here); admit = valid, not withdrawn, not
// held; the hold, trigger-hold and shut counters; the restart at the SHUT_LIMIT-th refused sample
// in a row outside a trigger's hold. Directed cases, then random traffic, each clock compared.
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
  // samples, each one to three limits long, about 80,000 clocks in all and at least 10 episodes.
  localparam int SHUT_EPISODE_MEAN = 2 * SHUT_LIMIT + 50;
  localparam int SHUT_EPISODES = (80000 / SHUT_EPISODE_MEAN > 10) ? 80000 / SHUT_EPISODE_MEAN : 10;
  localparam longint WATCHDOG_CYCLES = 400000 + 64 * longint'(SHUT_LIMIT) +
      16 * longint'(HOLD_MAX) + 2 * longint'(SHUT_EPISODES) * SHUT_EPISODE_MEAN;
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
  longint restarts_self_gated = 0;
  longint restarts_held = 0;
  longint restarts_hold_cleared = 0;
  longint restarts_random = 0;
  longint admitted_after_restart = 0;
  longint trig_after_restart = 0;
  longint runs_one_short = 0;
  longint shut_clear_admit = 0;
  longint shut_clear_trigger = 0;
  longint shut_gaps = 0;
  longint refused_in_trig_hold = 0;
  longint flush_in_run = 0;
  longint reset_in_run = 0;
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
    bit refused;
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
    // Shut limit: a refused valid sample without a trigger, outside a trigger's hold, counts; the
    // SHUT_LIMIT-th in a row restarts the window. A flush clock never restarts.
    refused = valid && !admit;
    counted = refused && !trig && trig_hold == 0 && !flush;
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
      if (withdraw) restarts_self_gated++;
      else restarts_held++;
      // the hold would otherwise be nonzero after this edge
      if ((withdraw && working_hold != 0) || hold > 1) restarts_hold_cleared++;
    end
    if (shut_count != 0) begin
      if (admit) shut_clear_admit++;
      if (trig) shut_clear_trigger++;
      if (!valid && !trig) shut_gaps++;
      if (flush) flush_in_run++;
    end
    if (shut_count == SHUT_LIMIT - 1 && (admit || trig || flush)) runs_one_short++;
    if (refused && trig_hold != 0 && !trig) refused_in_trig_hold++;
    // The edge: flush clears every counter. A restart clears the hold, otherwise a withdraw loads
    // H and a nonzero counter counts down; only a trigger loads the trigger-hold counter.
    if (flush) begin
      hold = 0;
      trig_hold = 0;
      shut_count = 0;
      hold_from_max = 1'b0;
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
      if (trig || admit || restart) shut_count = 0;
      else if (counted) shut_count++;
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

  // A run of `count` refused valid samples outside any trigger's hold, with the window full: a
  // self-gating one whenever the hold is 0, otherwise at random one within T (held) or a
  // self-gating one; with_gaps puts empty slots between them at random. The last one is held
  // when last_held (needs H > 0), otherwise self-gating. Only the last may restart the window,
  // and it must when the run completes the limit.
  task automatic refused_run(int count, bit with_gaps, bit last_held);
    longint restarts_before = shut_restarts;
    int start_count = shut_count;
    for (int index = 0; index < count; index++) begin
      bit last = index == count - 1;
      if (with_gaps && !(last_held && last) && rng.below(4) == 0) idle(1 + int'(rng.below(3)));
      if (trig_hold != 0) fail("bench: a refused run inside a trigger's hold");
      if (last && last_held) begin
        if (hold == 0) fail("bench: the last sample of a held run is not held");
        near_sample();
      end else if (index == count - 2 && last_held) far_sample();
      else if (hold == 0 || rng.below(3) == 0) far_sample();
      else near_sample();
      if (last_admit) fail("bench: a sample of a refused run was admitted");
      if (last_restart != (start_count + index + 1 == SHUT_LIMIT)) begin
        if (last_restart) fail("bench: the reference restarted before the limit");
        else fail("bench: the reference did not restart at the limit");
      end
    end
    expect_restarts("a refused run", restarts_before, (start_count + count >= SHUT_LIMIT) ? 1 : 0);
  endtask

  task automatic shut_cases();
    longint restarts_before;
    int small_hold = (HOLD_MAX < 3) ? HOLD_MAX : 3;
    // Self-gated runs, H = 0: SHUT_LIMIT - 1 and an admission (no restart), then SHUT_LIMIT
    // (restart at the last one); the slot after it is admitted, as the window is empty.
    capture(0, 0);
    refused_run(SHUT_LIMIT - 1, 1'b0, 1'b0);
    near_sample();
    if (!last_admit) fail("bench: the sample after a run of SHUT_LIMIT - 1 was not admitted");
    refused_run(SHUT_LIMIT, 1'b0, 1'b0);
    near_sample(1'b0);
    if (!last_admit) fail("bench: the sample after a restart was not admitted");
    // H = HOLD_MAX: the restart clears the hold that the self-gating SHUT_LIMIT-th sample would
    // load, so the next slot within T of the baseline is admitted with the window still full.
    capture(HOLD_MAX, THRESHOLD_MAX - 1);
    refused_run(SHUT_LIMIT, 1'b0, 1'b0);
    near_sample();
    if (!last_admit) fail("bench: the hold was not cleared by the restart");
    // The same with a trigger in the slot after the restart (withdrawn, not admitted), then its
    // hold of HOLD_MAX with self-gating samples in it (not counted); the count starts after it.
    capture(HOLD_MAX, 0);
    refused_run(SHUT_LIMIT, 1'b0, 1'b0);
    near_sample(1'b0, 1'b1);
    restarts_before = shut_restarts;
    repeat (HOLD_MAX) far_sample();
    refused_run(SHUT_LIMIT - 1, 1'b0, 1'b0);
    expect_restarts("SHUT_LIMIT - 1 refused after a trigger's hold", restarts_before, 0);
    refused_run(1, 1'b0, 1'b0);
    // A trigger's hold with gaps and a retrigger in it, held samples within T after it (held by
    // the last self-gating sample's hold, outside the trigger's hold: counted).
    far_sample(1'b1);
    for (int index = 0; index < HOLD_MAX - 1; index++) begin
      if (index % 4 == 2) idle(1);
      else far_sample();
    end
    far_sample(1'b1);
    repeat (HOLD_MAX) far_sample();
    refused_run(SHUT_LIMIT, 1'b0, 1'b1);
    // Self-gated and held refusals mixed, with gaps: SHUT_LIMIT - 1, gaps until the hold runs out
    // (the count holds), an admission; then SHUT_LIMIT ending on a held sample and SHUT_LIMIT
    // ending on a self-gating one, each restarting; the hold is cleared both times.
    capture(small_hold, 0);
    refused_run(SHUT_LIMIT - 1, 1'b1, 1'b1);
    idle(small_hold);
    near_sample();
    if (!last_admit) fail("bench: the sample after the hold ran out was not admitted");
    refused_run(SHUT_LIMIT, 1'b1, 1'b1);
    near_sample();
    refused_run(SHUT_LIMIT, 1'b1, 1'b0);
    near_sample();
    capture(HOLD_MAX, 0);
    refused_run(SHUT_LIMIT, 1'b1, 1'b1);
    near_sample();
    if (!last_admit) fail("bench: the sample after a held restart was not admitted");
    // One self-gating sample and its hold of HOLD_MAX (1 + H refused, below SHUT_LIMIT) never
    // restart; nor does a long gap inside a run.
    restarts_before = shut_restarts;
    repeat (3) begin
      far_sample();
      repeat (HOLD_MAX) near_sample();
      near_sample();
      if (!last_admit) fail("bench: the sample after a hold of HOLD_MAX was not admitted");
    end
    refused_run(SHUT_LIMIT / 2, 1'b1, 1'b0);
    idle(SHUT_LIMIT + 5);
    refused_run(SHUT_LIMIT - SHUT_LIMIT / 2 - 1, 1'b0, 1'b0);
    expect_restarts("one exceeding sample's hold and a long gap", restarts_before, 0);
    refused_run(1, 1'b0, 1'b0);
    // Cleared by a trigger with a sample and by one without, H = 0 (no trigger hold after them).
    capture(0, 0);
    refused_run(SHUT_LIMIT - 1, 1'b1, 1'b0);
    far_sample(1'b1);
    refused_run(SHUT_LIMIT - 1, 1'b1, 1'b0);
    run_cycle(1'b0, 1'b1, 0, 1'b1, FAR_BASELINE, 1'b0);
    refused_run(SHUT_LIMIT, 1'b1, 1'b0);
    // Flush mid-run, held two clocks once, and reset mid-run: each clears the count.
    capture(small_hold, 0);
    refused_run(SHUT_LIMIT - 1, 1'b1, 1'b0);
    capture(small_hold, 0);
    refused_run(SHUT_LIMIT / 2, 1'b0, 1'b0);
    capture(small_hold, 0);
    capture(small_hold, 0);
    refused_run(SHUT_LIMIT - 1, 1'b0, 1'b0);
    reset_mid(2);
    refused_run(SHUT_LIMIT - 1, 1'b1, 1'b0);
    reset_mid(1);
    refused_run(SHUT_LIMIT, 1'b1, 1'b0);
    // Restarts back to back with the window kept full: the count starts again from 0.
    capture(HOLD_MAX, 0);
    refused_run(SHUT_LIMIT, 1'b0, 1'b0);
    refused_run(SHUT_LIMIT, 1'b1, 1'b0);
    // A flush and a reset inside a trigger's hold end it: the count starts at once after them.
    far_sample(1'b1);
    repeat (HOLD_MAX / 2) far_sample();
    capture(HOLD_MAX, 0);
    refused_run(SHUT_LIMIT, 1'b0, 1'b0);
    far_sample(1'b1);
    repeat (HOLD_MAX / 2) far_sample();
    reset_mid(1);
    refused_run(SHUT_LIMIT, 1'b0, 1'b0);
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
  // samples, mostly self-gating samples and samples within T, few triggers, gaps, now and then a
  // flush or a reset. The bench stands in for the window: a restart empties it (not full) until
  // a random number of admissions fill it again with the same far baseline.
  task automatic shut_random_cases();
    int rare_period = (10 * SHUT_LIMIT > 500) ? 10 * SHUT_LIMIT : 500;
    for (int episode = 0; episode < SHUT_EPISODES; episode++) begin
      int length = SHUT_LIMIT + int'(rng.below(2 * SHUT_LIMIT)) + 50;
      int far_permille = rng.flip() ? 1000 : 850 + int'(rng.below(151));
      int valid_permille = (rng.below(3) == 0) ? 1000 : 500 + int'(rng.below(501));
      int trig_per_million = (rng.below(3) == 0) ? int'(rng.below(400000 / SHUT_LIMIT)) : 0;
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
      for (int index = 0; index < length; index++) begin
        if (rng.below(2 * rare_period) == 0) reset_mid(1 + int'(rng.below(2)));
        else if (rng.below(rare_period) == 0) capture(working_hold, working_threshold);
        else begin
          bit valid = int'(rng.below(1000)) < valid_permille;
          bit trig = int'(rng.below(1000000)) < trig_per_million;
          longint data = (int'(rng.below(1000)) < far_permille) ? far_data() : near_data();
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
    if (restarts_self_gated < 4 || restarts_held < 3 || restarts_hold_cleared < 4 ||
        restarts_random < longint'(SHUT_EPISODES / 2) || admitted_after_restart < 3 ||
        trig_after_restart == 0 || runs_one_short < 6 || shut_clear_admit < 3 ||
        shut_clear_trigger < 3 || shut_gaps == 0 || refused_in_trig_hold < 2 * HOLD_MAX ||
        flush_in_run < 2 || reset_in_run < 2)
      fail($sformatf(
           "stimulus too thin: %0d/%0d restarts self-gated/held, %0d clearing a hold, %0d %s",
           restarts_self_gated,
           restarts_held,
           restarts_hold_cleared,
           restarts_random,
           $sformatf(
               "random, %0d admitted and %0d triggers after a restart, %0d runs one short, %s",
               admitted_after_restart,
               trig_after_restart,
               runs_one_short,
               $sformatf(
                   "%0d/%0d cleared by admission/trigger, %0d gaps, %0d %s",
                   shut_clear_admit,
                   shut_clear_trigger,
                   shut_gaps,
                   refused_in_trig_hold,
                   $sformatf(
                       "refused in a trigger's hold, %0d flushes and %0d resets in a run",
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
             $sformatf("%0d resets; %0d shut restarts (%0d self-gated, %0d held, %0d random), ",
                       resets, shut_restarts, restarts_self_gated, restarts_held, restarts_random),
             $sformatf("%0d runs one short, %0d/%0d runs cleared by admission/trigger, ",
                       runs_one_short, shut_clear_admit, shut_clear_trigger),
             $sformatf("%0d gaps in a run, %0d refused in a trigger's hold, %0d flushes and ",
                       shut_gaps, refused_in_trig_hold, flush_in_run),
             $sformatf("%0d resets in a run", reset_in_run)});
    $finish;
  end

endmodule
