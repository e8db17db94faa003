// tb_opah_baseline_guard: unit bench of the admission line against a reference written from the
// specification (Admission line and gate): s2 in cycle c is the s1 slot of cycle c - 1 - G, its
// trigger only with its sample, its admit cleared by any withdraw in c - G .. c - 1, empty after a
// flush or reset in c - 1 - G .. c - 1. The reference keeps the history of the s1 clocks, not a
// copy of the line. Every G, directed cases, random traffic with captures and resets.
module tb_opah_baseline_guard #(
    parameter int DATA_W = 8,
    parameter int PRE_GUARD_MAX = 3,
    parameter int SEED = 1
);

  import tb_xorshift_pkg::*;
  import tb_verdict_pkg::*;

  localparam int G_W = opah_baseline_pkg::value_w(PRE_GUARD_MAX);
  localparam int HALF_PERIOD = 5;
  localparam int DRIVE_DELAY = 1;
  localparam int CHECK_DELAY = 2 * HALF_PERIOD - 2;
  localparam int RANDOM_CYCLES = 60000;
  localparam longint WATCHDOG_CYCLES = 400000;
  // History kept: more than the longest line plus the decision slot.
  localparam int HISTORY = 128;

  typedef struct packed {
    logic                     valid;
    logic                     trig;
    logic signed [DATA_W-1:0] data;
  } bench_slot1_t;

  typedef struct packed {
    logic                     valid;
    logic                     trig;
    logic                     admit;
    logic signed [DATA_W-1:0] data;
  } bench_slot2_t;

  logic                   clk;
  logic                   rst_n;
  bench_slot1_t           input_guard_slot_s1;
  logic                   input_all_flush_s1;
  logic                   gate_guard_withdraw_s1;
  logic                   gate_guard_admit_s1;
  logic         [G_W-1:0] settings_guard_pre_guard;
  bench_slot2_t           guard_all_slot_s2;

  opah_baseline_guard #(
      .DATA_W       (DATA_W),
      .PRE_GUARD_MAX(PRE_GUARD_MAX),
      .slot1_t      (bench_slot1_t),
      .slot2_t      (bench_slot2_t)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .input_guard_slot_s1     (input_guard_slot_s1),
      .input_all_flush_s1      (input_all_flush_s1),
      .gate_guard_withdraw_s1  (gate_guard_withdraw_s1),
      .gate_guard_admit_s1     (gate_guard_admit_s1),
      .settings_guard_pre_guard(settings_guard_pre_guard),
      .guard_all_slot_s2       (guard_all_slot_s2)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL tb_opah_baseline_guard: watchdog after %0d clocks", WATCHDOG_CYCLES);
  end

  xorshift32 rng = new(32'h3c19_a4e7 ^ SEED);
  bench_verdict verdict = new("tb_opah_baseline_guard");

  // One s1 clock as the line saw it.
  typedef struct {
    bit valid;
    bit trig;
    longint data;
    bit admit;
    bit withdraw;
    bit flush;
    int guard;
  } s1_clock_t;

  s1_clock_t history[HISTORY];
  // Clocks since time 0, and the first clock out of the last reset: earlier clocks are empty.
  longint cycle_count = 0;
  longint first_clock = 0;
  int working_guard = 0;

  longint decisions = 0;
  longint admitted = 0;
  longint withdrawn_in_line = 0;
  longint full_line_withdraws = 0;
  longint withdraw_with_gaps = 0;
  longint consecutive_withdraws = 0;
  longint trig_without_sample = 0;
  longint flushed_samples = 0;
  longint out_trigs = 0;
  longint resets = 0;
  bit guard_seen[int];

  function automatic void fail(string what);
    verdict.fail(cycle_count, what);
  endfunction

  function automatic longint random_data();
    return rng.between_wide(-(64'sd1 <<< (DATA_W - 1)), (64'sd1 <<< (DATA_W - 1)) - 1);
  endfunction

  // The decision slot expected in cycle c = cycle_count: the tap of clock c - 1.
  task automatic check_s2();
    longint last = cycle_count - 1;
    longint source;
    bit expect_valid = 1'b0;
    bit expect_trig = 1'b0;
    bit expect_admit = 1'b0;
    longint expect_data = 0;
    bit dropped = 1'b0;
    if (last >= first_clock) begin
      source = last - history[last%HISTORY].guard;
      if (source >= first_clock) begin
        for (longint clock = source; clock <= last; clock++) begin
          if (history[clock%HISTORY].flush) dropped = 1'b1;
        end
        if (!dropped) begin
          expect_valid = history[source%HISTORY].valid;
          expect_trig  = history[source%HISTORY].valid && history[source%HISTORY].trig;
          expect_admit = history[source%HISTORY].admit;
          for (longint clock = source + 1; clock <= last; clock++) begin
            if (history[clock%HISTORY].withdraw) expect_admit = 1'b0;
          end
          expect_data = history[source%HISTORY].data;
          if (expect_valid && history[source%HISTORY].admit && !expect_admit) withdrawn_in_line++;
        end else if (history[source%HISTORY].valid) begin
          flushed_samples++;
        end
      end
    end
    if (guard_all_slot_s2.valid !== expect_valid || guard_all_slot_s2.trig !== expect_trig ||
        guard_all_slot_s2.admit !== expect_admit)
      fail($sformatf(
           "s2 valid %b trig %b admit %b, expected %b %b %b (G %0d)",
           guard_all_slot_s2.valid,
           guard_all_slot_s2.trig,
           guard_all_slot_s2.admit,
           expect_valid,
           expect_trig,
           expect_admit,
           working_guard
           ));
    if (expect_valid) begin
      decisions++;
      if (expect_admit) admitted++;
      if (expect_trig) out_trigs++;
      if (guard_all_slot_s2.data !== DATA_W'(expect_data))
        fail($sformatf("s2 data %0d, expected %0d", guard_all_slot_s2.data, expect_data));
    end
  endtask

  // One s1 clock: the slot and the gate's verdict (admit only for a valid sample not withdrawn;
  // held tells the gate's hold apart), just after the edge; s2 compared before the next edge.
  task automatic run_cycle(bit valid, bit trig, bit withdraw, bit held, bit flush, int guard,
                           bit after_release = 1'b0);
    s1_clock_t entry;
    longint data = random_data();
    bit admissible_line;
    // After a release the clock has begun already: the release came at its drive time.
    if (!after_release) begin
      @(posedge clk);
      #(DRIVE_DELAY);
    end
    // The settings unit hands out the new G in the clock of the capture (a flush clock or the
    // first clock out of reset).
    if (flush || cycle_count == first_clock) working_guard = guard;
    entry.valid = valid;
    entry.trig = trig;
    entry.data = data;
    entry.withdraw = withdraw || trig;
    entry.admit = valid && !entry.withdraw && !held;
    entry.flush = flush;
    entry.guard = working_guard;
    input_guard_slot_s1.valid = valid;
    input_guard_slot_s1.trig = trig;
    input_guard_slot_s1.data = DATA_W'(data);
    input_all_flush_s1 = flush;
    gate_guard_withdraw_s1 = entry.withdraw;
    gate_guard_admit_s1 = entry.admit;
    settings_guard_pre_guard = G_W'(working_guard);
    history[cycle_count%HISTORY] = entry;
    #(CHECK_DELAY - DRIVE_DELAY);
    check_s2();
    // Cases for the thin-stimulus check: a withdraw over G admissible entries, with gaps, and in
    // the clock after another.
    if (entry.withdraw && !flush) begin
      admissible_line = working_guard > 0 && cycle_count - working_guard >= first_clock;
      for (int back = 1; back <= working_guard && admissible_line; back++) begin
        if (!history[(cycle_count-back)%HISTORY].admit) admissible_line = 1'b0;
      end
      if (admissible_line && working_guard == PRE_GUARD_MAX) full_line_withdraws++;
      if (working_guard >= 1 && !history[(cycle_count-1)%HISTORY].valid &&
          cycle_count - working_guard >= first_clock)
        withdraw_with_gaps++;
      if (cycle_count > first_clock && history[(cycle_count-1)%HISTORY].withdraw)
        consecutive_withdraws++;
      if (trig && !valid) trig_without_sample++;
    end
    guard_seen[working_guard] = 1'b1;
    cycle_count++;
  endtask

  task automatic stream(int cycles, int valid_permille, int withdraw_permille);
    repeat (cycles) begin
      bit valid = int'(rng.below(1000)) < valid_permille;
      bit trig = int'(rng.below(1000)) < withdraw_permille;
      bit self_gate = valid && int'(rng.below(1000)) < withdraw_permille / 2;
      run_cycle(valid, trig, self_gate, rng.below(8) == 0, 1'b0, 0);
    end
  endtask

  // A capture: the flush clock carries no sample (the input stage empties it).
  task automatic capture(int guard);
    run_cycle(1'b0, 1'b0, 1'b0, 1'b0, 1'b1, guard);
  endtask

  task automatic reset_mid(int cycles, int guard);
    resets++;
    @(posedge clk);
    #(DRIVE_DELAY);
    input_guard_slot_s1.valid = 1'b1;
    gate_guard_admit_s1 = 1'b1;
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    #(HALF_PERIOD / 2);
    if (guard_all_slot_s2 !== '0) fail("s2 not empty in reset");
    repeat (cycles) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    cycle_count += cycles;
    first_clock = cycle_count;
    // The first clock out of reset is the capture clock of the new G.
    run_cycle(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, guard, 1'b1);
  endtask

  task automatic one_guard(int guard);
    capture(guard);
    // A full line of admissible samples, a trigger on a sample, the same without a sample, then
    // with gaps, consecutive withdraws and a self-gate.
    repeat (guard + 2) run_cycle(1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    run_cycle(1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 0);
    repeat (guard + 2) run_cycle(1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    run_cycle(1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 0);
    repeat (guard + 2) run_cycle(1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    run_cycle(1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 0);
    run_cycle(1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 0);
    repeat (guard + 2) begin
      run_cycle(1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 0);
      run_cycle(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    end
    run_cycle(1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 0);
    run_cycle(1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 0);
    stream(4 * (guard + 2), 700, 100);
    // A flush with samples in the line and in s2 drops them.
    repeat (guard + 1) run_cycle(1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    capture(guard);
    stream(guard + 4, 1000, 0);
  endtask

  task automatic directed_cases();
    for (int guard = 0; guard <= PRE_GUARD_MAX; guard++) one_guard(guard);
    for (int guard = PRE_GUARD_MAX; guard >= 0; guard--) one_guard(guard);
    // Flush held two clocks, a flush in the clock after reset, resets with a new G.
    capture(PRE_GUARD_MAX);
    capture(1);
    stream(8, 1000, 0);
    reset_mid(2, PRE_GUARD_MAX);
    capture(0);
    stream(8, 1000, 100);
    reset_mid(1, 0);
    stream(PRE_GUARD_MAX + 4, 1000, 0);
  endtask

  task automatic random_cases();
    int valid_permille = 700;
    int withdraw_permille = 50;
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      if (index % 500 == 0) begin
        valid_permille = (rng.below(4) == 0) ? 1000 : 200 + int'(rng.below(801));
        withdraw_permille = int'(rng.below(200));
      end
      if (rng.below(15000) == 0)
        reset_mid(1 + int'(rng.below(3)), int'(rng.below(PRE_GUARD_MAX + 1)));
      else if (rng.below(300) == 0) capture(int'(rng.below(PRE_GUARD_MAX + 1)));
      else stream(1, valid_permille, withdraw_permille);
    end
  endtask

  initial begin
    input_guard_slot_s1 = '0;
    input_all_flush_s1 = 1'b0;
    gate_guard_withdraw_s1 = 1'b0;
    gate_guard_admit_s1 = 1'b0;
    settings_guard_pre_guard = '0;
    // From random initial state: reset at once, released after a few clocks.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    first_clock = 0;
    run_cycle(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0, 1'b1);
    directed_cases();
    random_cases();
    if (guard_seen.num() != PRE_GUARD_MAX + 1)
      fail($sformatf("only %0d of the %0d values of G checked", guard_seen.num(), PRE_GUARD_MAX + 1
           ));
    if (full_line_withdraws == 0 || withdraw_with_gaps == 0 || consecutive_withdraws == 0 ||
        trig_without_sample == 0 || withdrawn_in_line == 0 || flushed_samples == 0 || resets < 2)
      fail($sformatf(
           "stimulus too thin: %0d full-line withdraws, %0d with gaps, %0d consecutive, %0d %s",
           full_line_withdraws,
           withdraw_with_gaps,
           consecutive_withdraws,
           trig_without_sample,
           $sformatf(
               "without a sample, %0d withdrawn in the line, %0d flushed, %0d resets",
               withdrawn_in_line,
               flushed_samples,
               resets
           )
           ));
    verdict.require_full_run();
    $display("%s", {
             $sformatf("PASS tb_opah_baseline_guard: DATA_W %0d, PRE_GUARD_MAX %0d, seed %0d: ",
                       DATA_W, PRE_GUARD_MAX, SEED),
             $sformatf("%0d cycles, %0d values of G, %0d decisions (%0d admitted, %0d withdrawn ",
                       cycle_count, guard_seen.num(), decisions, admitted, withdrawn_in_line),
             $sformatf("in the line, %0d with out_trig), %0d withdraws of a full line at G = ",
                       out_trigs, full_line_withdraws),
             $sformatf("PRE_GUARD_MAX, %0d with gaps, %0d consecutive, %0d without a sample, ",
                       withdraw_with_gaps, consecutive_withdraws, trig_without_sample),
             $sformatf("%0d samples dropped by a flush, %0d resets", flushed_samples, resets)});
    $finish;
  end

endmodule
