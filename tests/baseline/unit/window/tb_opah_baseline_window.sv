// tb_opah_baseline_window: unit bench of the averaging window against the bench's own queue of
// the samples admitted since the last restart or reset (Window): in every clock S is the plain sum
// of the last min(K, 2^N), b = S 2^(A-N), full = K >= 2^N. Admissions every clock, every other and
// at random with long gaps; full scale of both signs; restarts by the flush, by the gate's shut
// limit and by both, with a new N (an admission in the restart clock is none); resets; the RAM
// checker bound.
module tb_opah_baseline_window #(
    parameter int DATA_W = 8,
    parameter int AVG_LOG2_MAX = 3,
    // 1: every N from 0 to AVG_LOG2_MAX; 0: N = 0, 1, 2 and the two largest
    parameter bit EVERY_N = 1,
    parameter int SEED = 1
);

  import tb_xorshift_pkg::*;
  import tb_verdict_pkg::*;

  localparam int A = AVG_LOG2_MAX;
  localparam int S_W = opah_baseline_pkg::s_w(DATA_W, AVG_LOG2_MAX);
  localparam int N_W = opah_baseline_pkg::value_w(AVG_LOG2_MAX);
  localparam int RING = 1 << A;
  // The RAM wrapper's own rule: flops at 4,096 bits or fewer, macro tiles above.
  localparam bit RAM_FLOPS = (RING / 2) * (2 * DATA_W) <= 4096;
  localparam int HALF_PERIOD = 5;
  localparam int DRIVE_DELAY = 1;
  localparam int CHECK_DELAY = 2 * HALF_PERIOD - 2;
  localparam int RANDOM_CYCLES = 40000;
  localparam longint WATCHDOG_CYCLES = 600000;
  localparam longint DATA_MAX = (64'sd1 <<< (DATA_W - 1)) - 1;
  localparam longint DATA_MIN = -(64'sd1 <<< (DATA_W - 1));

  logic                     clk;
  logic                     rst_n;
  logic                     input_all_flush_s1;
  logic                     gate_window_restart_s1;
  logic        [   N_W-1:0] settings_window_avg_log2;
  logic                     guard_window_admit_s2;
  logic signed [DATA_W-1:0] guard_window_data_s2;
  logic                     window_all_full;
  logic signed [   S_W-1:0] window_all_sum;
  logic signed [   S_W-1:0] window_all_baseline;

  opah_baseline_window #(
      .DATA_W      (DATA_W),
      .AVG_LOG2_MAX(AVG_LOG2_MAX)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .input_all_flush_s1      (input_all_flush_s1),
      .gate_window_restart_s1  (gate_window_restart_s1),
      .settings_window_avg_log2(settings_window_avg_log2),
      .guard_window_admit_s2   (guard_window_admit_s2),
      .guard_window_data_s2    (guard_window_data_s2),
      .window_all_full         (window_all_full),
      .window_all_sum          (window_all_sum),
      .window_all_baseline     (window_all_baseline)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL tb_opah_baseline_window: watchdog after %0d clocks", WATCHDOG_CYCLES);
  end

  xorshift32 rng = new(32'h2f4b_9d13 ^ SEED);
  bench_verdict verdict = new("tb_opah_baseline_window");

  // The reference: the last 2^N samples admitted since the restart, their count K, the working N
  // and the plain sum of the window (recomputed from the queue at every admission).
  longint window[$];
  longint admitted_count = 0;
  int working_n = 0;
  longint window_sum = 0;

  longint cycle_count = 0;
  longint admissions = 0;
  longint full_checks = 0;
  longint fills = 0;
  longint restarts = 0;
  longint restart_admits = 0;
  longint gate_restarts = 0;
  longint gate_restart_admits = 0;
  longint gate_restarts_full = 0;
  longint gate_restarts_filling = 0;
  longint gate_restarts_random = 0;
  longint both_restarts = 0;
  longint resets = 0;
  longint long_gaps = 0;
  longint back_to_back = 0;
  longint ring_wraps = 0;
  longint sum_at_max = 0;
  longint sum_at_min = 0;
  bit n_seen[int];
  bit last_admitted = 1'b0;

  function automatic void fail(string what);
    verdict.fail(cycle_count, what);
  endfunction

  function automatic longint random_data();
    case (rng.below(
        12
    ))
      0: return DATA_MAX;
      1: return DATA_MIN;
      2: return 0;
      default: return rng.between_wide(DATA_MIN, DATA_MAX);
    endcase
  endfunction

  function automatic longint plain_sum();
    longint total = 0;
    foreach (window[index]) total += window[index];
    return total;
  endfunction

  task automatic check_outputs();
    longint size = 64'sd1 <<< working_n;
    bit expect_full = admitted_count >= size;
    longint expect_baseline = window_sum <<< (A - working_n);
    if (window_all_full !== expect_full)
      fail($sformatf(
           "full %b, expected %b (%0d admitted at N %0d)",
           window_all_full,
           expect_full,
           admitted_count,
           working_n
           ));
    if (longint'(window_all_sum) != window_sum || $isunknown(window_all_sum))
      fail($sformatf(
           "S %0d, the plain sum of the last %0d admitted samples is %0d (N %0d)",
           window_all_sum,
           window.size(),
           window_sum,
           working_n
           ));
    if (longint'(window_all_baseline) != expect_baseline || $isunknown(window_all_baseline))
      fail($sformatf("b %0d, expected S 2^(A-N) = %0d", window_all_baseline, expect_baseline));
    if (expect_full) full_checks++;
    if (window_sum == DATA_MAX * size && working_n == A) sum_at_max++;
    if (window_sum == DATA_MIN * size && working_n == A) sum_at_min++;
  endtask

  // One clock: inputs just after the edge, outputs (the state the last edge left) compared before
  // the next edge, then the reference takes the edge. A restart, by the flush or by the gate (or
  // both), wins over an admission.
  task automatic run_cycle(bit admit, longint data, bit restart = 1'b0, bit gate_restart = 1'b0);
    @(posedge clk);
    #(DRIVE_DELAY);
    input_all_flush_s1 = restart;
    gate_window_restart_s1 = gate_restart;
    guard_window_admit_s2 = admit;
    guard_window_data_s2 = DATA_W'(data);
    settings_window_avg_log2 = N_W'(working_n);
    #(CHECK_DELAY - DRIVE_DELAY);
    check_outputs();
    if (gate_restart) begin
      gate_restarts++;
      if (admit) gate_restart_admits++;
      if (admitted_count >= (64'sd1 <<< working_n)) gate_restarts_full++;
      else if (admitted_count != 0) gate_restarts_filling++;
      if (restart) both_restarts++;
    end
    if (restart || gate_restart) begin
      restarts++;
      if (admit) restart_admits++;
      window.delete();
      admitted_count = 0;
      window_sum = 0;
      last_admitted = 1'b0;
    end else if (admit) begin
      admissions++;
      if (last_admitted && working_n >= 2 && admitted_count >= (64'sd1 <<< working_n))
        back_to_back++;
      window.push_back(data);
      if (window.size() > (1 << working_n)) void'(window.pop_front());
      admitted_count++;
      if (admitted_count == (64'sd1 <<< working_n)) fills++;
      if (admitted_count % RING == 0 && working_n == A) ring_wraps++;
      window_sum = plain_sum();
      n_seen[working_n] = 1'b1;
      last_admitted = 1'b1;
    end else begin
      last_admitted = 1'b0;
    end
    cycle_count++;
  endtask

  typedef enum int {
    RESTART_FLUSH,
    RESTART_GATE,
    RESTART_BOTH
  } restart_kind_t;

  // A restart clock (its admission, if any, is not one) by the flush, the gate or both; the new N
  // from the next clock on, as the settings unit loads it at the restart's edge.
  task automatic restart(int new_n, bit with_admit = 1'b0, restart_kind_t kind = RESTART_FLUSH);
    run_cycle(with_admit, random_data(), kind != RESTART_GATE, kind != RESTART_FLUSH);
    working_n = new_n;
  endtask

  // Reset in the middle of a clock with an admission, held for some clocks; the new N comes in the
  // first clock out of reset (the reset capture), before any admission.
  task automatic reset_mid(int cycles, int new_n);
    resets++;
    @(posedge clk);
    #(DRIVE_DELAY);
    guard_window_admit_s2 = 1'b1;
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    #(HALF_PERIOD / 2);
    if (window_all_full !== 1'b0 || window_all_sum !== '0 || window_all_baseline !== '0)
      fail("window not cleared in reset");
    guard_window_admit_s2 = 1'b0;
    repeat (cycles) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    window.delete();
    admitted_count = 0;
    window_sum = 0;
    last_admitted = 1'b0;
    cycle_count += cycles + 1;
    // the first clock out of reset: no admission, no restart, the new N
    input_all_flush_s1 = 1'b0;
    gate_window_restart_s1 = 1'b0;
    working_n = new_n;
    settings_window_avg_log2 = N_W'(working_n);
    #(CHECK_DELAY - DRIVE_DELAY);
    check_outputs();
  endtask

  // Admissions with a pattern: 0 every clock, 1 every other clock, 2 random with gaps.
  task automatic admit_stream(longint count, int pattern, int sign = 0);
    longint done = 0;
    while (done < count) begin
      longint data = random_data();
      if (sign > 0) data = DATA_MAX;
      if (sign < 0) data = DATA_MIN;
      case (pattern)
        0: begin
          run_cycle(1'b1, data);
          done++;
        end
        1: begin
          run_cycle(1'b1, data);
          run_cycle(1'b0, random_data());
          done++;
        end
        default: begin
          if (rng.below(300) == 0) begin
            long_gaps++;
            repeat (20 + int'(rng.below(80))) run_cycle(1'b0, random_data());
          end
          if (rng.flip()) begin
            run_cycle(1'b1, data);
            done++;
          end else begin
            run_cycle(1'b0, random_data());
          end
        end
      endcase
    end
  endtask

  // One N after a restart: the fill, then enough to wrap the ring twice, in each pattern; the
  // restart by the flush, the gate and both in turn.
  task automatic one_n(int n);
    longint size = 64'sd1 <<< n;
    for (int pattern = 0; pattern < 3; pattern++) begin
      restart(n, pattern == 1, restart_kind_t'(pattern));
      admit_stream(size + 3, pattern);
      admit_stream(2 * RING + 5, 2 - pattern);
    end
  endtask

  task automatic sweep();
    if (EVERY_N) begin
      for (int n = 0; n <= A; n++) one_n(n);
      for (int n = A; n >= 0; n--) one_n(n);
    end else begin
      one_n(0);
      one_n(1);
      one_n(2);
      one_n(A - 1);
      one_n(A);
      one_n(0);
    end
  endtask

  task automatic directed_cases();
    longint size = 64'sd1 <<< A;
    // Windows of full scale of each sign at N = A (S at its range ends), then the other sign.
    restart(A);
    admit_stream(size + 2, 0, 1);
    admit_stream(size + 2, 1, -1);
    admit_stream(size + 2, 0, 1);
    // A restart in the middle of a fill and of a full window, to a shorter and a longer N.
    restart(A);
    admit_stream(size / 2 + 1, 0);
    restart(0);
    admit_stream(5, 0);
    restart(A, 1'b0, RESTART_GATE);
    admit_stream(size + 5, 2);
    restart((A > 1) ? A - 1 : A, 1'b1);
    admit_stream(size + 5, 0);
    restart(A, 1'b1, RESTART_GATE);
    admit_stream(size + 5, 0);
    // Restarts back to back, with admissions in their clocks.
    restart(2 <= A ? 2 : A, 1'b1);
    restart(A, 1'b1);
    admit_stream(size + 3, 0);
    restart(A, 1'b1, RESTART_GATE);
    restart(A, 1'b1, RESTART_BOTH);
    restart(A, 1'b1, RESTART_FLUSH);
    restart(A, 1'b0, RESTART_GATE);
    admit_stream(size + 3, 0);
    // Resets: with the window full and while it fills, with a new N.
    reset_mid(2, A);
    admit_stream(size + 3, 2);
    reset_mid(1, 0);
    admit_stream(4, 0);
    reset_mid(3, (A >= 2) ? 2 : A);
    admit_stream(size + 7, 1);
  endtask

  // The gate's restart (the shut limit) at the N in force, which it does not change: with the
  // window full and while it fills, at every position of the admission count modulo 4 (even and
  // odd admissions, the read-ahead's phases), with and without an admission in its clock (the
  // restart wins), in the clock of the 2^N-th admission, and together with the flush.
  task automatic gate_restart_n(int n);
    longint size = 64'sd1 <<< n;
    restart(n);
    for (int offset = 0; offset < 4; offset++) begin
      admit_stream(size + longint'(offset), offset % 3);
      restart(n, offset % 2 == 1, RESTART_GATE);
      admit_stream((size > 2) ? size / 2 + longint'(offset) : 1, 0);
      restart(n, offset % 2 == 0, RESTART_GATE);
    end
    // the clock of the admission that would fill the window
    admit_stream(size - 1, 1);
    restart(n, 1'b1, RESTART_GATE);
    admit_stream(size + 3, 0);
    // both restart inputs at once, with the window full and while filling
    restart(n, 1'b1, RESTART_BOTH);
    admit_stream(size + 2, 2);
    restart(n, 1'b0, RESTART_BOTH);
    admit_stream((size > 2) ? size / 2 : 1, 0);
    restart(n, 1'b1, RESTART_BOTH);
    admit_stream(2 * size + 5, 0);
    // the gate right after a flush and a flush right after the gate
    restart(n, 1'b1, RESTART_FLUSH);
    restart(n, 1'b1, RESTART_GATE);
    admit_stream(size + 1, 0);
    restart(n, 1'b1, RESTART_GATE);
    restart(n, 1'b0, RESTART_FLUSH);
    admit_stream(2 * size + 3, 2);
  endtask

  task automatic gate_restart_cases();
    gate_restart_n(0);
    gate_restart_n((A >= 1) ? 1 : A);
    gate_restart_n((A >= 2) ? 2 : A);
    gate_restart_n(A);
  endtask

  task automatic random_cases();
    int admit_permille = 600;
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      if (index % 800 == 0)
        admit_permille = (rng.below(4) == 0) ? 1000 : 100 + int'(rng.below(901));
      if (rng.below(20000) == 0) reset_mid(1 + int'(rng.below(3)), int'(rng.below(A + 1)));
      else if (rng.below(1500) == 0) restart(int'(rng.below(A + 1)), rng.flip());
      else if (rng.below(1000) == 0) begin
        gate_restarts_random++;
        restart(working_n, rng.flip(), rng.below(5) == 0 ? RESTART_BOTH : RESTART_GATE);
      end else if (rng.below(1000) == 0) begin
        long_gaps++;
        repeat (20 + int'(rng.below(80))) run_cycle(1'b0, random_data());
      end else run_cycle(int'(rng.below(1000)) < admit_permille, random_data());
    end
  endtask

  initial begin
    string ram_kind;
    input_all_flush_s1 = 1'b0;
    gate_window_restart_s1 = 1'b0;
    guard_window_admit_s2 = 1'b0;
    guard_window_data_s2 = '0;
    settings_window_avg_log2 = '0;
    // From random initial state: reset at once, released after a few clocks.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    sweep();
    directed_cases();
    gate_restart_cases();
    random_cases();
    if (EVERY_N && n_seen.num() != A + 1)
      fail($sformatf("only %0d of the %0d values of N admitted", n_seen.num(), A + 1));
    if (!n_seen.exists(0) || !n_seen.exists(A))
      fail("stimulus too thin: N = 0 or N = AVG_LOG2_MAX never admitted");
    if (ring_wraps == 0 || sum_at_max == 0 || sum_at_min == 0 || restart_admits == 0 ||
        (A >= 2 && back_to_back == 0) || long_gaps < 5 || resets < 3 || fills < 10)
      fail($sformatf(
           "stimulus too thin: %0d ring wraps, %0d/%0d sums at the ends, %0d admissions %s",
           ring_wraps,
           sum_at_max,
           sum_at_min,
           restart_admits,
           $sformatf(
               "in restart clocks, %0d back to back, %0d long gaps, %0d resets, %0d fills",
               back_to_back,
               long_gaps,
               resets,
               fills
           )
           ));
    if (gate_restarts_full < 4 || gate_restarts_filling < 4 || gate_restart_admits < 4 ||
        both_restarts < 3 || gate_restarts_random < 5)
      fail($sformatf(
           "stimulus too thin: %0d gate restarts full, %0d filling, %0d with an admission, %s",
           gate_restarts_full,
           gate_restarts_filling,
           gate_restart_admits,
           $sformatf(
               "%0d together with the flush, %0d at random", both_restarts, gate_restarts_random
           )
           ));
    verdict.require_full_run();
    if (RAM_FLOPS) ram_kind = "flops";
    else ram_kind = "macro tiles";
    $display("%s", {
             $sformatf("PASS tb_opah_baseline_window: DATA_W %0d, AVG_LOG2_MAX %0d (%0d x %0d on ",
                       DATA_W, A, RING / 2, 2 * DATA_W),
             $sformatf("%s), seed %0d: %0d cycles, %0d values of N, %0d admissions (%0d back to ",
                       ram_kind, SEED, cycle_count, n_seen.num(), admissions, back_to_back),
             $sformatf("back with N >= 2 full), %0d fills, %0d clocks with the window full, ",
                       fills, full_checks),
             $sformatf("%0d ring wraps at N = A, S at %0d x MAX %0d times and MIN %0d times, ",
                       ring_wraps, RING, sum_at_max, sum_at_min),
             $sformatf("%0d restarts (%0d with an admission in their clock), %0d of them by ",
                       restarts, restart_admits, gate_restarts),
             $sformatf("the gate (%0d full, %0d filling, %0d with an admission, ",
                       gate_restarts_full, gate_restarts_filling, gate_restart_admits),
             $sformatf("%0d with the flush, %0d at random), %0d resets, %0d long gaps",
                       both_restarts, gate_restarts_random, resets, long_gaps)});
    $finish;
  end

endmodule
