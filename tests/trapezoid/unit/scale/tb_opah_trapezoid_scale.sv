// tb_opah_trapezoid_scale: unit bench of the output scaling against the specification's formula
// (Output scaling), computed in the bench with 128-bit integers: T = FRAC + shift,
// v = floor((S + 2^(T-1)) / 2^T) (no rounding constant when T = 0), out = v clamped to OUT_W
// bits, sat = v out of range. The registered output and flag are compared in every clock: loaded
// with scale_load, held otherwise, 0 in reset. Every shift word: S at each half-LSB boundary and
// one either side, at the quotients around zero and around both saturation limits, both signs,
// S at its range ends; random words; with EXHAUSTIVE every S word at every shift.
module tb_opah_trapezoid_scale #(
    parameter int WORD_W = 50,
    parameter int OUT_W = 16,
    parameter int FRAC = 8,
    parameter int SHIFT_W = 6,
    parameter bit EXHAUSTIVE = 0,
    parameter int SEED = 1
);

  import tb_xorshift_pkg::*;
  import tb_verdict_pkg::*;

  localparam int EXACT_W = 128;
  // The settings clamp a shift to SHIFT_MAX; the words above it are driven as well.
  localparam int SHIFT_MAX = WORD_W - FRAC - 1;
  localparam int SHIFT_WORDS = 1 << SHIFT_W;
  localparam int HALF_PERIOD = 5;
  localparam int DRIVE_DELAY = 1;
  localparam int CHECK_DELAY = 2 * HALF_PERIOD - 2;
  localparam int RANDOM_CYCLES = 100000;
  localparam longint WATCHDOG_CYCLES = 400000;

  typedef logic signed [EXACT_W-1:0] exact_t;

  localparam exact_t WORD_MIN = -(exact_t'(1) <<< (WORD_W - 1));
  localparam exact_t WORD_MAX = (exact_t'(1) <<< (WORD_W - 1)) - 1;
  localparam exact_t OUT_MIN = -(exact_t'(1) <<< (OUT_W - 1));
  localparam exact_t OUT_MAX = (exact_t'(1) <<< (OUT_W - 1)) - 1;

  logic                      clk;
  logic                      rst_n;
  logic                      scale_load;
  logic signed [ WORD_W-1:0] scale_word;
  logic        [SHIFT_W-1:0] scale_shift;
  logic signed [  OUT_W-1:0] scale_out_data;
  logic                      scale_out_sat;

  opah_trapezoid_scale #(
      .WORD_W (WORD_W),
      .OUT_W  (OUT_W),
      .FRAC   (FRAC),
      .SHIFT_W(SHIFT_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .scale_load    (scale_load),
      .scale_word    (scale_word),
      .scale_shift   (scale_shift),
      .scale_out_data(scale_out_data),
      .scale_out_sat (scale_out_sat)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // The cycle watchdog: clocks since time 0, whatever the stimulus is waiting for.
  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL tb_opah_trapezoid_scale: watchdog after %0d clocks", WATCHDOG_CYCLES);
  end

  xorshift32 rng = new(32'h3c6e_f372 ^ SEED);
  bench_verdict verdict = new("tb_opah_trapezoid_scale");

  // The output register as the last edge should have left it.
  exact_t expect_out = '0;
  bit expect_sat = 1'b0;
  bit expect_known = 1'b0;
  exact_t expect_word = '0;
  int expect_shift = 0;

  longint cycle_count = 0;
  longint loads_checked = 0;
  longint holds_checked = 0;
  longint half_positive = 0;
  longint half_negative = 0;
  longint sat_high = 0;
  longint sat_low = 0;
  longint at_limit_unsaturated = 0;
  longint word_ends = 0;
  longint beyond_clamp = 0;
  longint reset_count = 0;
  longint shift_loads[SHIFT_WORDS];

  function automatic void fail(string what);
    verdict.fail(cycle_count, what);
  endfunction

  // The specification's formula: v = floor((S + c) / 2^T), then the clamp and the flag.
  function automatic exact_t scaled(exact_t word, int shift);
    int total;
    exact_t rounding;
    total = FRAC + shift;
    rounding = (total >= 1) ? (exact_t'(1) <<< (total - 1)) : '0;
    return (word + rounding) >>> total;
  endfunction

  // One clock: load, word and shift just after the edge, the output register compared just
  // before the next edge, then the reference takes the edge.
  task automatic run_cycle(bit load, exact_t word, int shift);
    exact_t value;
    exact_t total_mod;
    int total;
    @(posedge clk);
    #(DRIVE_DELAY);
    scale_load  = load;
    scale_word  = WORD_W'(word);
    scale_shift = SHIFT_W'(shift);
    #(CHECK_DELAY - DRIVE_DELAY);
    if (expect_known) begin
      if (EXACT_W'(scale_out_data) !== expect_out || scale_out_sat !== expect_sat)
        fail($sformatf(
             "S %0d at shift %0d: out %0d sat %b, expected %0d sat %b",
             expect_word,
             expect_shift,
             scale_out_data,
             scale_out_sat,
             expect_out,
             expect_sat
             ));
    end
    expect_known = 1'b1;
    if (load) begin
      loads_checked++;
      shift_loads[shift]++;
      value = scaled(word, shift);
      expect_word = word;
      expect_shift = shift;
      expect_sat = value < OUT_MIN || value > OUT_MAX;
      if (value < OUT_MIN) begin
        expect_out = OUT_MIN;
        sat_low++;
      end else if (value > OUT_MAX) begin
        expect_out = OUT_MAX;
        sat_high++;
      end else begin
        expect_out = value;
        if (value == OUT_MIN || value == OUT_MAX) at_limit_unsaturated++;
      end
      // An exact half: S is 2^(T-1) above a multiple of 2^T.
      total = FRAC + shift;
      if (total >= 1) begin
        total_mod = word & ((exact_t'(1) <<< total) - 1);
        if (total_mod == (exact_t'(1) <<< (total - 1))) begin
          if (word > 0) half_positive++;
          else half_negative++;
        end
      end
      if (word == WORD_MIN || word == WORD_MAX) word_ends++;
      if (shift > SHIFT_MAX) beyond_clamp++;
    end else begin
      holds_checked++;
    end
    cycle_count++;
  endtask

  // Reset in the middle of a clock with a load: output and flag 0 at once and after it.
  task automatic run_reset(int cycles);
    reset_count++;
    @(posedge clk);
    #(DRIVE_DELAY);
    scale_load  = 1'b1;
    scale_word  = WORD_W'(WORD_MAX);
    scale_shift = '0;
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    #(1);
    if (scale_out_data !== '0 || scale_out_sat !== 1'b0) fail("output not 0 in reset");
    repeat (cycles) begin
      @(posedge clk);
      #(CHECK_DELAY);
      if (scale_out_data !== '0 || scale_out_sat !== 1'b0) fail("output not 0 in reset");
      cycle_count++;
    end
    @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    scale_load = 1'b0;
    expect_out = '0;
    expect_sat = 1'b0;
    expect_word = '0;
    #(CHECK_DELAY - DRIVE_DELAY);
    cycle_count++;
  endtask

  // S near a point: the point and one either side, each inside the word's range, loaded, with a
  // hold now and then.
  task automatic around(exact_t point, int shift);
    for (int offset = -1; offset <= 1; offset++) begin
      if (point + offset >= WORD_MIN && point + offset <= WORD_MAX) begin
        run_cycle(1'b1, point + offset, shift);
        if (rng.below(8) == 0) run_cycle(1'b0, exact_t'(rng.next()), int'(rng.below(SHIFT_WORDS)));
      end
    end
  endtask

  task automatic directed_cases();
    exact_t quotients[$];
    exact_t step;
    exact_t half;
    int total;
    quotients = '{
        0,
        1,
        -1,
        2,
        -2,
        3,
        -3,
        OUT_MAX - 1,
        OUT_MAX,
        OUT_MAX + 1,
        OUT_MIN - 1,
        OUT_MIN,
        OUT_MIN + 1
    };
    for (int shift = 0; shift < SHIFT_WORDS; shift++) begin
      total = FRAC + shift;
      step  = exact_t'(1) <<< total;
      half  = (total >= 1) ? (exact_t'(1) <<< (total - 1)) : '0;
      foreach (quotients[index]) begin
        // Where v steps from q - 1 to q (the half-LSB boundary), and q 2^T itself.
        around(quotients[index] * step - half, shift);
        around(quotients[index] * step, shift);
      end
      // The word's range ends and zero.
      around(WORD_MIN + 1, shift);
      around(WORD_MAX - 1, shift);
      around(0, shift);
    end
  endtask

  task automatic exhaustive_cases();
    for (int shift = 0; shift < SHIFT_WORDS; shift++) begin
      for (exact_t word = WORD_MIN; word <= WORD_MAX; word++) begin
        run_cycle(1'b1, word, shift);
      end
    end
  endtask

  function automatic exact_t random_word();
    exact_t word;
    int length;
    word   = exact_t'({rng.next(), rng.next()});
    // A random bit length, so small and large magnitudes both come.
    length = 1 + int'(rng.below(WORD_W));
    word   = (word <<< (EXACT_W - length)) >>> (EXACT_W - length);
    if (word < WORD_MIN) word = WORD_MIN;
    if (word > WORD_MAX) word = WORD_MAX;
    return word;
  endfunction

  task automatic random_cases();
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      if (rng.below(20000) == 0) run_reset(1 + int'(rng.below(3)));
      // Mostly legal shifts, as the settings clamp them.
      run_cycle(rng.below(10) < 7, random_word(), (rng.below(8) == 0) ? int'(rng.below(SHIFT_WORDS
                )) : int'(rng.below(SHIFT_MAX + 1)));
    end
  endtask

  initial begin
    string exhaustive_text;
    scale_load  = 1'b0;
    scale_word  = '0;
    scale_shift = '0;
    for (int shift = 0; shift < SHIFT_WORDS; shift++) shift_loads[shift] = 0;
    // From random initial state: reset asserted at once, released after a few clocks.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    run_cycle(1'b0, '0, 0);
    directed_cases();
    if (EXHAUSTIVE) exhaustive_cases();
    random_cases();
    run_reset(2);
    directed_cases();
    for (int shift = 0; shift < SHIFT_WORDS; shift++) begin
      if (shift_loads[shift] == 0) fail($sformatf("shift %0d never loaded", shift));
    end
    if (half_positive == 0 || half_negative == 0 || sat_high == 0 || sat_low == 0 ||
        at_limit_unsaturated == 0 || word_ends == 0 || reset_count < 2)
      fail("stimulus too thin: a corner case was not reached");
    verdict.require_full_run();
    if (EXHAUSTIVE) exhaustive_text = ", every word at every shift";
    else exhaustive_text = "";
    $display("%s", {$sformatf("PASS tb_opah_trapezoid_scale: S %0d bits, out %0d bits, FRAC %0d, ",
                              WORD_W, OUT_W, FRAC),
                    $sformatf("shifts 0 .. %0d (SHIFT_MAX %0d), seed %0d%s: %0d cycles, ",
                              SHIFT_WORDS - 1, SHIFT_MAX, SEED, exhaustive_text, cycle_count),
                    $sformatf("%0d loads and %0d holds checked, ", loads_checked, holds_checked),
                    $sformatf("%0d exact halves above 0 and %0d below, ", half_positive,
                              half_negative),
                    $sformatf("%0d saturated high and %0d low, %0d at a limit unsaturated, ",
                              sat_high, sat_low, at_limit_unsaturated),
                    $sformatf("%0d at the word's ends, %0d loads above SHIFT_MAX, %0d resets",
                              word_ends, beyond_clamp, reset_count)});
    $finish;
  end

endmodule
