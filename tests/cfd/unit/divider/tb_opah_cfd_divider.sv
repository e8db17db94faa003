// tb_opah_cfd_divider: unit bench of the pipelined non-restoring divider against integer division
// in the bench (Interpolation and divider): a division that enters in cycle s (start, a, c(n))
// gives quotient_valid and Q = floor(2^FINE_W a / (a - c(n))) mod 2^FINE_W in cycle s + FINE_W + 1,
// and the quotient holds between divisions (0 after reset); both outputs are compared in every
// cycle. The main instance takes directed cases, then random pairs with the range ends, random gaps
// with junk on the idle inputs and resets mid-run; with EXHAUSTIVE, SWEEP_LANES more instances take
// every legal pair a > 0 >= c(n) of C_W bits between them, each a new pair every clock.
module tb_opah_cfd_divider #(
    parameter int DATA_W        = opah_cfd_pkg::DATA_W_DEFAULT,
    parameter int FRACTION_W    = opah_cfd_pkg::FRACTION_W_DEFAULT,
    parameter int FINE_W        = opah_cfd_pkg::FINE_W_DEFAULT,
    parameter bit EXHAUSTIVE    = 1'b0,
    parameter int RANDOM_CYCLES = 400000,
    parameter int SWEEP_LANES   = 64,
    parameter int SEED          = 1
) (
    // High once this parameter set's run has passed; the set bench ends the simulation.
    output bit done
);

  import tb_xorshift_pkg::*;
  import tb_verdict_pkg::*;

  localparam int C_W = opah_cfd_pkg::c_w(DATA_W, FRACTION_W);
  localparam int LATENCY = FINE_W + 1;
  localparam int RING = 64;
  localparam int HALF_PERIOD = 5;
  localparam longint FRACTION_ONE = 64'sd1 <<< FRACTION_W;
  localparam longint DATA_MAX = (64'sd1 <<< (DATA_W - 1)) - 1;
  localparam longint DATA_MIN = -(64'sd1 <<< (DATA_W - 1));
  // The range ends of C_W bits, and those of c(n) in the block (Number formats).
  localparam longint WORD_MAX = (64'sd1 <<< (C_W - 1)) - 1;
  localparam longint WORD_MIN = -(64'sd1 <<< (C_W - 1));
  localparam longint C_MAX = (FRACTION_ONE - 1) * DATA_MAX - FRACTION_ONE * DATA_MIN;
  localparam longint C_MIN = (FRACTION_ONE - 1) * DATA_MIN - FRACTION_ONE * DATA_MAX;
  localparam longint EXHAUSTIVE_PAIRS = EXHAUSTIVE ? WORD_MAX * (1 - WORD_MIN) : 0;
  // The exhaustive sweep's lanes (below): no more lanes than values of a.
  localparam longint LANES_WANTED = EXHAUSTIVE ? longint'(SWEEP_LANES) : 0;
  localparam int LANES = int'((WORD_MAX < LANES_WANTED) ? WORD_MAX : LANES_WANTED);
  localparam longint LANES_WIDE = longint'(LANES);
  localparam longint A_PER_LANE = (LANES > 0) ? (WORD_MAX + LANES_WIDE - 1) / LANES_WIDE : 0;
  localparam longint SWEEP_CYCLES = A_PER_LANE * (1 - WORD_MIN);
  localparam longint WATCHDOG_CYCLES = longint'(RANDOM_CYCLES) + SWEEP_CYCLES + 100000;

  logic                     clk;
  logic                     rst_n;
  logic                     start;
  logic signed [   C_W-1:0] a_in;
  logic signed [   C_W-1:0] c_in;
  logic                     quotient_valid;
  logic        [FINE_W-1:0] quotient;

  opah_cfd_divider #(
      .C_W   (C_W),
      .FINE_W(FINE_W)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .arming_divider_start_s2(start),
      .arming_divider_a_s2    (a_in),
      .signal_divider_c_s2    (c_in),
      .divider_quotient_valid (quotient_valid),
      .divider_quotient       (quotient)
  );

  // The divider's checker on the main instance, instantiated here rather than bound: a bind
  // reaches every instance of the module, and on the sweep's lanes its assertion threads would
  // cost most of the run (the lanes compare every output themselves).
  opah_cfd_divider_checker #(
      .C_W   (C_W),
      .FINE_W(FINE_W)
  ) u_divider_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .a             (a_in),
      .c_now         (c_in),
      .quotient_valid(quotient_valid),
      .quotient      (quotient)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  xorshift32                 rng = new(32'h5eed_d1f0 ^ SEED);
  bench_verdict              verdict = new("tb_opah_cfd_divider");

  // The reference: what leaves in each cycle, indexed by cycle modulo RING, and the held quotient.
  bit                        ring_valid                           [RING];
  logic         [FINE_W-1:0] ring_quotient                        [RING];
  logic         [FINE_W-1:0] held_quotient;

  longint                    cycle_count = 0;
  longint                    exhaustive_count = 0;
  longint                    random_count = 0;
  longint                    quotient_count = 0;
  longint                    zero_c_count = 0;
  longint                    top_quotient_count = 0;
  longint                    zero_quotient_count = 0;
  longint                    corner_a_count = 0;
  longint                    corner_c_count = 0;
  longint                    back_to_back_count = 0;
  longint                    gap_count = 0;
  longint                    reset_count = 0;
  longint                    lost_count = 0;
  longint                    longest_run = 0;
  longint                    run_length = 0;
  bit                        started_last = 1'b0;

  function automatic void fail(string what);
    verdict.fail(cycle_count, what);
  endfunction

  function automatic logic [FINE_W-1:0] expected_quotient(longint a, longint c);
    longint unsigned divisor = longint'(a - c);
    longint unsigned scaled = longint'(a) << FINE_W;
    return FINE_W'(scaled / divisor);
  endfunction

  // Outputs of the cycle that the last edge started: flop outputs, compared before this cycle's
  // inputs change.
  function automatic void check_outputs();
    int slot = int'(cycle_count % longint'(RING));
    if (quotient_valid !== ring_valid[slot])
      fail($sformatf("quotient_valid %b, expected %b", quotient_valid, ring_valid[slot]));
    if (ring_valid[slot]) begin
      held_quotient = ring_quotient[slot];
      quotient_count++;
    end
    if (quotient !== held_quotient)
      fail($sformatf(
           "quotient %0d, expected %0d (%s)",
           quotient,
           held_quotient,
           ring_valid[slot] ? "a division leaves" : "held"
           ));
    ring_valid[slot] = 1'b0;
  endfunction

  // This cycle's inputs, which the next rising edge takes; a division that enters is due LATENCY
  // cycles later.
  function automatic void drive_inputs(bit start_now, longint a, longint c);
    start = start_now;
    a_in  = C_W'(a);
    c_in  = C_W'(c);
    if (start_now) begin
      int due = int'((cycle_count + longint'(LATENCY)) % longint'(RING));
      if (a <= 0 || c > 0 || a > WORD_MAX || c < WORD_MIN)
        fail($sformatf("bench: illegal division a %0d, c(n) %0d", a, c));
      ring_valid[due] = 1'b1;
      ring_quotient[due] = expected_quotient(a, c);
      if (c == 0) zero_c_count++;
      if (ring_quotient[due] == '0 && c != 0) zero_quotient_count++;
      if (ring_quotient[due] == '1) top_quotient_count++;
      if (started_last) back_to_back_count++;
      run_length = started_last ? run_length + 1 : 1;
      if (run_length > longest_run) longest_run = run_length;
    end else begin
      gap_count++;
    end
    started_last = start_now;
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "FAIL tb_opah_cfd_divider: cycle watchdog");
  endfunction

  // One clock: compare this cycle's outputs at the falling edge, then drive its inputs.
  task automatic run_cycle(bit start_now, longint a, longint c);
    @(negedge clk);
    check_outputs();
    drive_inputs(start_now, a, c);
  endtask

  // Reset asserted in the middle of a clock, after that clock's outputs are compared: both outputs
  // are 0 at once and every division in flight is lost; released in the middle of a later clock.
  task automatic run_reset(int cycles);
    @(negedge clk);
    check_outputs();
    reset_count++;
    for (int slot = 0; slot < RING; slot++) begin
      if (ring_valid[slot]) lost_count++;
      ring_valid[slot] = 1'b0;
    end
    start = 1'b0;
    rst_n = 1'b0;
    held_quotient = '0;
    #1;
    if (quotient_valid !== 1'b0 || quotient !== '0)
      fail($sformatf("in reset: quotient_valid %b, quotient %0d", quotient_valid, quotient));
    started_last = 1'b0;
    cycle_count++;
    for (int index = 0; index < cycles; index++) begin
      @(negedge clk);
      check_outputs();
      if (index == cycles - 1) rst_n = 1'b1;
      cycle_count++;
    end
  endtask

  // The exhaustive sweep: every legal pair of C_W bits, a > 0 >= c(n), split by a over LANES
  // divider instances of their own (tb_opah_cfd_divider_lane, their own reset), each taking a new
  // pair in every clock from its first to its last and comparing both outputs in every cycle; the
  // lanes run while the main instance takes the directed and random cases.
  logic sweep_rst_n;
  bit   sweep_on = 1'b0;
  // One entry when there are no lanes, which is finished and holds no pair.
  localparam int LANE_SLOTS = (LANES > 0) ? LANES : 1;
  logic   lane_finished[LANE_SLOTS];
  longint lane_pairs   [LANE_SLOTS];

  if (LANES == 0) begin : g_no_sweep
    assign lane_finished[0] = 1'b1;
    assign lane_pairs[0] = 0;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_sweep
    localparam longint A_FIRST = 1 + lane * A_PER_LANE;
    localparam longint A_LAST = (A_FIRST + A_PER_LANE - 1 > WORD_MAX) ? WORD_MAX :
        A_FIRST + A_PER_LANE - 1;
    tb_opah_cfd_divider_lane #(
        .C_W   (C_W),
        .FINE_W(FINE_W)
    ) u_sweep (
        .clk     (clk),
        .rst_n   (sweep_rst_n),
        .sweep_on(sweep_on),
        .lane    (lane),
        .a_first (A_FIRST),
        .a_last  (A_LAST),
        .finished(lane_finished[lane]),
        .pairs   (lane_pairs[lane])
    );
  end

  function automatic bit sweep_finished();
    for (int lane = 0; lane < LANE_SLOTS; lane++) if (!lane_finished[lane]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic longint sweep_pairs();
    longint total = 0;
    for (int lane = 0; lane < LANE_SLOTS; lane++) total += lane_pairs[lane];
    return total;
  endfunction

  // A dividend: the range ends, a magnitude of random width, or uniform.
  function automatic longint draw_a();
    int unsigned bits;
    case (rng.below(
        16
    ))
      0: begin
        corner_a_count++;
        return 1;
      end
      1: begin
        corner_a_count++;
        return WORD_MAX;
      end
      2: begin
        corner_a_count++;
        return C_MAX;
      end
      3: return 2;
      4: return WORD_MAX - 1;
      5, 6, 7, 8, 9: begin
        bits = 1 + rng.below(C_W - 1);
        return rng.between_wide(64'sd1 <<< (bits - 1), (64'sd1 <<< bits) - 1);
      end
      default: return rng.between_wide(1, WORD_MAX);
    endcase
  endfunction

  // A c(n) <= 0: the range ends, a magnitude of random width, relative to a, or uniform.
  function automatic longint draw_c(longint a);
    int unsigned bits;
    case (rng.below(
        16
    ))
      0, 1: begin
        corner_c_count++;
        return 0;
      end
      2: begin
        corner_c_count++;
        return -1;
      end
      3: begin
        corner_c_count++;
        return WORD_MIN;
      end
      4: begin
        corner_c_count++;
        return C_MIN;
      end
      5: return WORD_MIN + 1;
      6: return (-a < WORD_MIN) ? WORD_MIN : -a;
      7, 8, 9, 10: begin
        bits = 1 + rng.below(C_W - 1);
        return -rng.between_wide(64'sd1 <<< (bits - 1), (64'sd1 <<< bits) - 1);
      end
      default: return rng.between_wide(WORD_MIN, 0);
    endcase
  endfunction

  // Random pairs in phases: a division every clock, dense, sparse or in bursts; idle inputs carry
  // junk (any value, legal or not) that the divider must ignore; resets now and then.
  task automatic random_cases();
    int start_permille = 1000;
    int burst = 0;
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      bit start_now;
      longint a;
      longint c;
      if (index % 1000 == 0) begin
        case (rng.below(
            4
        ))
          0: start_permille = 1000;
          1: start_permille = 500;
          2: start_permille = 60;
          default: start_permille = -1;
        endcase
      end
      if (start_permille >= 0) begin
        start_now = int'(rng.below(1000)) < start_permille;
      end else begin
        if (burst == 0) burst = (rng.flip() ? 1 : -1) * int'(1 + rng.below(2 * LATENCY));
        start_now = burst > 0;
        burst = (burst > 0) ? burst - 1 : burst + 1;
      end
      if (start_now) begin
        a = draw_a();
        c = draw_c(a);
        random_count++;
      end else begin
        a = rng.between_wide(WORD_MIN, WORD_MAX);
        c = rng.between_wide(WORD_MIN, WORD_MAX);
      end
      if (rng.below(5000) == 0) run_reset(1 + int'(rng.below(3)));
      else run_cycle(start_now, a, c);
    end
  endtask

  task automatic directed_cases();
    // The specification's example at the defaults: a = 80384, c(n) = -124672, Q = 401.
    if (C_W == 25 && FINE_W == 10) begin
      run_cycle(1'b1, 80384, -124672);
      repeat (LATENCY) run_cycle(1'b0, 0, 0);
      if (quotient !== FINE_W'(401)) fail($sformatf("example: quotient %0d, not 401", quotient));
    end
    // The range ends, one a clock, then each alone.
    run_cycle(1'b1, 1, 0);
    run_cycle(1'b1, 1, -1);
    run_cycle(1'b1, 1, WORD_MIN);
    run_cycle(1'b1, WORD_MAX, 0);
    run_cycle(1'b1, WORD_MAX, -1);
    run_cycle(1'b1, WORD_MAX, WORD_MIN);
    run_cycle(1'b1, C_MAX, C_MIN);
    run_cycle(1'b1, 1, C_MIN);
    run_cycle(1'b0, 0, 0);
    run_cycle(1'b1, WORD_MAX, WORD_MIN);
    repeat (LATENCY + 2) run_cycle(1'b0, WORD_MIN, WORD_MAX);
    run_cycle(1'b1, 1, -1);
    repeat (LATENCY + 2) run_cycle(1'b0, -1, 1);
    // Reset with a full pipeline, then a division in the first clock after the release.
    repeat (LATENCY) run_cycle(1'b1, 3, -5);
    run_reset(2);
    run_cycle(1'b1, 5, -3);
    repeat (LATENCY + 1) run_cycle(1'b0, 0, 0);
    // Reset with one division about to leave.
    run_cycle(1'b1, 7, -7);
    repeat (LATENCY - 1) run_cycle(1'b0, 0, 0);
    run_reset(1);
    repeat (LATENCY + 1) run_cycle(1'b0, 0, 0);
  endtask

  initial begin
    string sweep_text;
    rst_n = 1'b0;
    done = 1'b0;
    sweep_rst_n = 1'b0;
    start = 1'b0;
    a_in = '0;
    c_in = '0;
    held_quotient = '0;
    for (int slot = 0; slot < RING; slot++) ring_valid[slot] = 1'b0;
    // Out of the random initial state: three edges in reset, released mid-clock.
    repeat (3) @(negedge clk);
    if (quotient_valid !== 1'b0 || quotient !== '0)
      fail($sformatf("in reset: quotient_valid %b, quotient %0d", quotient_valid, quotient));
    rst_n = 1'b1;
    sweep_rst_n = 1'b1;
    sweep_on = 1'b1;
    directed_cases();
    random_cases();
    repeat (LATENCY + 2) run_cycle(1'b0, 0, 0);
    while (!sweep_finished()) run_cycle(1'b0, 0, 0);
    exhaustive_count = sweep_pairs();
    if (EXHAUSTIVE && exhaustive_count != EXHAUSTIVE_PAIRS)
      fail($sformatf(
           "exhaustive sweep of %0d pairs, expected %0d", exhaustive_count, EXHAUSTIVE_PAIRS));
    if (zero_c_count < 20 || top_quotient_count < 20 || zero_quotient_count < 20 ||
        corner_a_count < 20 || corner_c_count < 20 || back_to_back_count < 1000 ||
        gap_count < 1000 || reset_count < 5 || lost_count < 5)
      fail("stimulus too thin: a corner case was not reached often enough");
    if (EXHAUSTIVE)
      sweep_text = {
        $sformatf(
            "exhaustive: %0d pairs, every legal a > 0 >= c(n) of %0d bits, ", exhaustive_count, C_W
        ),
        $sformatf("one a clock on %0d instances, %0d clocks each; ", LANES, SWEEP_CYCLES)
      };
    else sweep_text = "no exhaustive sweep; ";
    verdict.require_full_run();
    $display("%s", {
             $sformatf("PASS tb_opah_cfd_divider: C_W %0d FINE_W %0d seed %0d: ", C_W, FINE_W, SEED
                          ),
             $sformatf("%0d cycles, %0d quotients compared at latency %0d (FINE_W + 1 after the ",
                       cycle_count, quotient_count, LATENCY),
             $sformatf("start, FINE_W after cfd_trig); %s", sweep_text),
             $sformatf("%0d random; %0d with c(n) = 0, %0d of quotient all ones, ", random_count,
                       zero_c_count, top_quotient_count),
             $sformatf("%0d of quotient 0 with c(n) < 0, %0d divisions in the clock after one, ",
                       zero_quotient_count, back_to_back_count),
             $sformatf("longest run %0d clocks, %0d idle clocks, %0d resets losing %0d in flight",
                       longest_run, gap_count, reset_count, lost_count)});
    done = 1'b1;
  end

endmodule
