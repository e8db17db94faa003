// tb_opah_cfd_delay: unit bench of the delay register against a reference delay line written from
// the specification (Delay register and signal): DELAY_MAX entries of x', newest first, shifted at
// the end of a valid s2 slot only, all cleared at the end of a flush's s2 slot and by reset; the
// tap D (1 .. DELAY_MAX) gives x'(n-D). The tap output is compared twice in every cycle, just after
// the inputs change and just before the edge, so it must come from the entries the edges left and
// the tap of this cycle. D changes as the settings change it, with a flush or in reset, and in one
// phase also between flushes, to read every entry.
module tb_opah_cfd_delay #(
    parameter int DATA_W    = opah_cfd_pkg::DATA_W_DEFAULT,
    parameter int DELAY_MAX = opah_cfd_pkg::DELAY_MAX_DEFAULT,
    parameter int SEED      = 1
) (
    // High once this parameter set's run has passed; the set bench ends the simulation.
    output bit done
);

  import tb_xorshift_pkg::*;
  import tb_verdict_pkg::*;

  localparam int DELAY_W = opah_cfd_pkg::value_w(DELAY_MAX);
  localparam int DATA_MAX = (1 << (DATA_W - 1)) - 1;
  localparam int DATA_MIN = -(1 << (DATA_W - 1));
  localparam int HALF_PERIOD = 5;
  localparam int DRIVE_DELAY = 1;
  localparam int SETTLE_DELAY = 1;
  localparam int CHECK_DELAY = 2 * HALF_PERIOD - 2;
  localparam int RANDOM_CYCLES = 60000;
  localparam longint WATCHDOG_CYCLES = 200000;

  logic                      clk;
  logic                      rst_n;
  logic                      valid;
  logic                      flush;
  logic signed [ DATA_W-1:0] sample;
  logic        [DELAY_W-1:0] tap;
  logic signed [ DATA_W-1:0] tap_out;

  opah_cfd_delay #(
      .DATA_W   (DATA_W),
      .DELAY_MAX(DELAY_MAX)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .input_delay_valid_s2  (valid),
      .input_delay_flush_s2  (flush),
      .signal_delay_sample_s2(sample),
      .settings_delay_tap    (tap),
      .delay_signal_tap_s2   (tap_out)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  xorshift32 rng = new(32'hde1a_7a95 ^ SEED);
  bench_verdict verdict = new("tb_opah_cfd_delay");

  // The reference: x' of the last DELAY_MAX valid samples since the last capture, newest first,
  // 0 where no sample has entered since; entered marks the entries that hold a sample.
  int history[DELAY_MAX];
  bit entered[DELAY_MAX];
  int delay_now;

  longint cycle_count = 0;
  longint shift_count = 0;
  longint gap_count = 0;
  longint flush_count = 0;
  longint flush_full_count = 0;
  longint reset_count = 0;
  longint tap_checks = 0;
  longint max_at_tap = 0;
  longint min_at_tap = 0;
  longint zero_after_capture = 0;
  longint checks_per_delay[DELAY_MAX+1];

  function automatic void fail(string what);
    verdict.fail(cycle_count, what);
  endfunction

  function automatic void clear_reference();
    for (int index = 0; index < DELAY_MAX; index++) begin
      history[index] = 0;
      entered[index] = 1'b0;
    end
  endfunction

  function automatic int clamp_sample(int value);
    return (value > DATA_MAX) ? DATA_MAX : (value < DATA_MIN) ? DATA_MIN : value;
  endfunction

  // x' at both range ends, next to them, small, or uniform.
  function automatic int random_sample();
    case (rng.below(
        8
    ))
      0: return DATA_MAX;
      1: return DATA_MIN;
      2: return rng.flip() ? DATA_MAX - 1 : DATA_MIN + 1;
      3: return clamp_sample(rng.between(-2, 2));
      default: return rng.between(DATA_MIN, DATA_MAX);
    endcase
  endfunction

  function automatic int random_delay();
    case (rng.below(
        4
    ))
      0: return 1;
      1: return DELAY_MAX;
      default: return 1 + int'(rng.below(DELAY_MAX));
    endcase
  endfunction

  task automatic check_output(string when);
    int expected = history[delay_now-1];
    if (tap_out !== DATA_W'(expected))
      fail($sformatf(
           "%s: tap D = %0d gives %0d, expected x'(n-%0d) = %0d",
           when,
           delay_now,
           tap_out,
           delay_now,
           expected
           ));
  endtask

  // One clock: inputs just after the edge, the tap output compared at once and again just before
  // the next edge, then the reference takes the edge: a flush clears every entry, a valid sample
  // shifts in, an empty slot holds. A flush slot carries no sample (the slot's valid is in_valid
  // and not flush), so valid and flush are never high together.
  task automatic run_cycle(bit valid_now, bit flush_now, int value, int delay);
    if (valid_now && flush_now) fail("bench: a valid sample in a flush slot");
    if (delay < 1 || delay > DELAY_MAX) fail($sformatf("bench: tap %0d out of range", delay));
    @(posedge clk);
    #(DRIVE_DELAY);
    valid = valid_now;
    flush = flush_now;
    sample = DATA_W'(value);
    tap = DELAY_W'(delay);
    delay_now = delay;
    #(SETTLE_DELAY);
    check_output("after the inputs");
    #(CHECK_DELAY - DRIVE_DELAY - SETTLE_DELAY);
    check_output("before the edge");
    tap_checks++;
    if (entered[delay_now-1]) begin
      checks_per_delay[delay_now]++;
      if (history[delay_now-1] == DATA_MAX) max_at_tap++;
      if (history[delay_now-1] == DATA_MIN) min_at_tap++;
    end else begin
      zero_after_capture++;
    end
    if (flush_now) begin
      flush_count++;
      if (entered[DELAY_MAX-1]) flush_full_count++;
      clear_reference();
    end else if (valid_now) begin
      for (int index = DELAY_MAX - 1; index > 0; index--) begin
        history[index] = history[index-1];
        entered[index] = entered[index-1];
      end
      history[0] = value;
      entered[0] = 1'b1;
      shift_count++;
    end else begin
      gap_count++;
    end
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "FAIL tb_opah_cfd_delay: cycle watchdog");
  endtask

  // Reset in the middle of a clock: every entry 0 at once, whatever the tap; released in the middle
  // of a later clock. The inputs carry junk meanwhile.
  task automatic run_reset(int cycles);
    reset_count++;
    @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b0;
    clear_reference();
    for (int index = 0; index < cycles; index++) begin
      valid = rng.flip();
      flush = rng.flip();
      sample = DATA_W'(random_sample());
      delay_now = random_delay();
      tap = DELAY_W'(delay_now);
      #(SETTLE_DELAY);
      check_output("in reset");
      cycle_count++;
      @(posedge clk);
      #(DRIVE_DELAY);
    end
    valid = 1'b0;
    flush = 1'b0;
    rst_n = 1'b1;
    #(SETTLE_DELAY);
    check_output("reset release");
  endtask

  task automatic directed_cases();
    int delay;
    // Out of reset every tap reads 0; empty slots carry junk.
    for (int tap_value = 1; tap_value <= DELAY_MAX; tap_value++)
      run_cycle(1'b0, 1'b0, random_sample(), tap_value);
    // Every D: captured with a flush, then DELAY_MAX + 2 samples with gaps, alternating the range
    // ends with other values; x'(n-D) is 0 until D samples have entered.
    for (int tap_value = 1; tap_value <= DELAY_MAX; tap_value++) begin
      run_cycle(1'b0, 1'b1, random_sample(), tap_value);
      for (int index = 0; index < DELAY_MAX + 2; index++) begin
        int value = (index % 3 == 0) ? DATA_MAX : (index % 3 == 1) ? DATA_MIN : random_sample();
        if (rng.below(3) == 0) run_cycle(1'b0, 1'b0, random_sample(), tap_value);
        run_cycle(1'b1, 1'b0, value, tap_value);
      end
    end
    // A full register read at every tap, the range ends in every entry.
    for (int pass = 0; pass < 2; pass++) begin
      for (int index = 0; index < DELAY_MAX; index++)
      run_cycle(1'b1, 1'b0, ((index + pass) % 2 == 0) ? DATA_MAX : DATA_MIN, DELAY_MAX);
      for (int tap_value = 1; tap_value <= DELAY_MAX; tap_value++)
      run_cycle(1'b0, 1'b0, random_sample(), tap_value);
    end
    // Flush of a full register, held high three clocks, then samples at once.
    delay = DELAY_MAX;
    run_cycle(1'b0, 1'b1, 0, delay);
    run_cycle(1'b0, 1'b1, 0, 1);
    run_cycle(1'b0, 1'b1, 0, delay);
    for (int index = 0; index < DELAY_MAX + 1; index++)
      run_cycle(1'b1, 1'b0, random_sample(), delay);
    // A flush right after a sample, and between two samples.
    run_cycle(1'b1, 1'b0, DATA_MAX, 1);
    run_cycle(1'b0, 1'b1, DATA_MIN, 1);
    run_cycle(1'b1, 1'b0, DATA_MIN, 1);
    run_cycle(1'b1, 1'b0, DATA_MAX, 1);
    // A long gap holds every entry.
    repeat (3 * DELAY_MAX) run_cycle(1'b0, 1'b0, random_sample(), random_delay());
    // Reset with a full register.
    for (int index = 0; index < DELAY_MAX; index++) run_cycle(1'b1, 1'b0, random_sample(), 1);
    run_reset(2);
    for (int tap_value = 1; tap_value <= DELAY_MAX; tap_value++)
      run_cycle(1'b0, 1'b0, random_sample(), tap_value);
  endtask

  // Random traffic in phases of valid density, with flushes (the tap changes with each, as the
  // settings capture it) and resets; in one phase kind the tap also changes between flushes.
  task automatic random_cases();
    int valid_permille = 1000;
    bit free_tap = 1'b0;
    int delay = random_delay();
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      bit valid_now;
      bit flush_now;
      if (index % 500 == 0) begin
        case (rng.below(
            4
        ))
          0: valid_permille = 1000;
          1: valid_permille = 700;
          2: valid_permille = 200;
          default: valid_permille = int'(rng.below(1001));
        endcase
        free_tap = rng.below(4) == 0;
      end
      flush_now = rng.below(120) == 0;
      valid_now = !flush_now && int'(rng.below(1000)) < valid_permille;
      if (flush_now || free_tap) delay = random_delay();
      if (rng.below(6000) == 0) run_reset(1 + int'(rng.below(3)));
      else run_cycle(valid_now, flush_now, random_sample(), delay);
    end
  endtask

  initial begin
    string missing;
    rst_n = 1'b0;
    done = 1'b0;
    valid = 1'b0;
    flush = 1'b0;
    sample = '0;
    tap = DELAY_W'(1);
    delay_now = 1;
    clear_reference();
    for (int index = 0; index <= DELAY_MAX; index++) checks_per_delay[index] = 0;
    // Out of the random initial state: two edges in reset, released mid-clock.
    repeat (2) @(posedge clk);
    run_reset(1);
    directed_cases();
    random_cases();
    missing = "";
    for (int index = 1; index <= DELAY_MAX; index++)
    if (checks_per_delay[index] < 20) missing = {missing, $sformatf(" D=%0d", index)};
    if (missing != "") fail({"stimulus too thin: too few checks of an entered sample at", missing});
    if (shift_count < 1000 || gap_count < 1000 || flush_full_count < 20 || reset_count < 5 ||
        max_at_tap < 20 || min_at_tap < 20 || zero_after_capture < 100)
      fail("stimulus too thin: a corner case was not reached often enough");
    verdict.require_full_run();
    $display("%s", {
             $sformatf("PASS tb_opah_cfd_delay: DATA_W %0d DELAY_MAX %0d seed %0d: ", DATA_W,
                       DELAY_MAX, SEED),
             $sformatf("%0d cycles, %0d tap checks (every D from 1 to %0d, each at least ",
                       cycle_count, tap_checks, DELAY_MAX),
             $sformatf("20 times on an entered sample), %0d shifts, %0d empty slots held, ",
                       shift_count, gap_count),
             $sformatf("%0d flushes (%0d of a full register), %0d reads of 0 after a capture, ",
                       flush_count, flush_full_count, zero_after_capture),
             $sformatf("x' = %0d read %0d times and %0d read %0d times at the tap, %0d resets",
                       DATA_MAX, max_at_tap, DATA_MIN, min_at_tap, reset_count)});
    done = 1'b1;
  end

endmodule
