// tb_opah_baseline_gate: unit bench of the admission gate against a reference written from the
// specification (Admission line and gate): withdraw = the trigger, or a valid sample with the
// window full and abs(x 2^A - b) > T 2^A (exact here); admit = valid, not withdrawn, not held; the
// hold loads H at a withdraw, counts clocks down, clears at flush. Directed cases, then random
// traffic with resets, each clock compared before its edge.
module tb_opah_baseline_gate #(
    parameter int DATA_W = 8,
    parameter int AVG_LOG2_MAX = 3,
    parameter int HOLD_MAX = 15,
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
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam longint DATA_MAX = (64'sd1 <<< (DATA_W - 1)) - 1;
  localparam longint DATA_MIN = -(64'sd1 <<< (DATA_W - 1));
  localparam longint B_MAX = (64'sd1 <<< (S_W - 1)) - 1;
  localparam longint B_MIN = -(64'sd1 <<< (S_W - 1));
  localparam longint SCALE = 64'sd1 <<< AVG_LOG2_MAX;
  localparam longint THRESHOLD_MAX = (64'sd1 <<< DATA_W) - 1;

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

  opah_baseline_gate #(
      .DATA_W      (DATA_W),
      .AVG_LOG2_MAX(AVG_LOG2_MAX),
      .HOLD_MAX    (HOLD_MAX),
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
      .gate_guard_admit_s1    (gate_guard_admit_s1)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL tb_opah_baseline_gate: watchdog after %0d clocks", WATCHDOG_CYCLES);
  end

  xorshift32 rng = new(32'h6a7e_0c21 ^ SEED);
  bench_verdict verdict = new("tb_opah_baseline_gate");

  // The reference: the hold counter at the start of the clock.
  int hold = 0;
  // The working H and T, as the settings unit hands them out.
  int working_hold = 0;
  longint working_threshold = 0;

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
    // The edge: flush clears, a withdraw loads H, a nonzero counter counts down.
    if (flush) begin
      hold = 0;
      hold_from_max = 1'b0;
    end else if (withdraw) begin
      hold = working_hold;
      hold_from_max = (working_hold == HOLD_MAX);
    end else if (hold != 0) begin
      hold--;
    end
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
    hold_from_max = 1'b0;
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
    random_cases();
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
    verdict.require_full_run();
    $display("%s", {
             $sformatf("PASS tb_opah_baseline_gate: DATA_W %0d, AVG_LOG2_MAX %0d, HOLD_MAX %0d, ",
                       DATA_W, AVG_LOG2_MAX, HOLD_MAX),
             $sformatf("seed %0d: %0d cycles, %0d admitted, %0d trigger withdraws (%0d without a ",
                       SEED, cycle_count, admits, trig_withdraws, trig_without_sample),
             $sformatf("sample), %0d self-gates above and %0d below, %0d at T 2^A exactly not ",
                       self_gates_high, self_gates_low, equal_not_gated),
             $sformatf("gated, %0d held samples, %0d retriggers, %0d holds of HOLD_MAX run out, ",
                       held_samples, retriggers, holds_run_out_max),
             $sformatf("%0d gap clocks and %0d flushes in a hold, %0d resets", gap_in_hold,
                       flush_in_hold, resets)});
    $finish;
  end

endmodule
