// tb_opah_stages: unit bench of the input stage, output stage, sticky flag bank and reset
// synchronizer, each against its own reference written from the specification, every cycle.
module tb_opah_stages #(
    parameter int DATA_W   = opah_pkg::DATA_W_DEFAULT,
    parameter int GUARD_W  = opah_pkg::GUARD_W_DEFAULT,
    parameter int STICKY_W = opah_pkg::SECTIONS_DEFAULT,
    parameter int SEED     = 1
);

  localparam int SAMPLE_W = DATA_W + GUARD_W;
  localparam int HALF_PERIOD = 5;
  localparam int RANDOM_CYCLES = 40000;
  localparam longint WATCHDOG_CYCLES = 200000;
  localparam longint SAMPLE_MAX = (longint'(1) <<< (DATA_W - 1)) - 1;
  localparam longint SAMPLE_MIN = -(longint'(1) <<< (DATA_W - 1));
  localparam longint ONE = longint'(1) <<< GUARD_W;
  localparam longint HALF = longint'(1) <<< (GUARD_W - 1);
  localparam longint Y_MAX = SAMPLE_MAX * ONE;
  localparam longint Y_MIN = SAMPLE_MIN * ONE;

  typedef struct packed {
    logic                       valid;
    logic                       swap;
    logic                       ovr;
    logic                       sat;
    logic signed [SAMPLE_W-1:0] data;
  } slot_t;

  // Everything driven in one cycle. rst_event: 1 asserts the units' rst_n mid-cycle, 2 releases it.
  typedef struct {
    longint            adc_data;
    bit                adc_valid;
    bit                adc_ovr;
    bit                swap_in;
    bit                in_flush;
    bit                slot_valid;
    bit                slot_swap;
    bit                slot_ovr;
    bit                slot_sat;
    longint            slot_data;
    bit                out_flush;
    bit [STICKY_W-1:0] sticky_set;
    bit                sticky_clear;
    int                rst_event;
  } stim_t;

  logic                       clk;
  logic                       rst_n;
  // input stage
  logic                       in_flush;
  logic signed [  DATA_W-1:0] adc_data;
  logic                       adc_valid;
  logic                       adc_ovr;
  logic                       loader_input_swap_s0;
  slot_t                      input_section_slot_s1;
  // output stage
  logic                       out_flush;
  slot_t                      section_output_slot_s4;
  logic signed [  DATA_W-1:0] output_disc_sample_s4;
  logic                       output_disc_valid_s4;
  logic signed [  DATA_W-1:0] out_data;
  logic                       out_valid;
  logic                       out_ovr;
  logic                       out_sat;
  // sticky flags
  logic        [STICKY_W-1:0] sticky_set;
  logic                       sticky_clear;
  logic        [STICKY_W-1:0] sticky_flags;
  // reset synchronizer, on a reset of its own
  logic                       sync_rst_n;
  logic                       rst_sync_n;

  opah_input_stage #(
      .DATA_W (DATA_W),
      .GUARD_W(GUARD_W),
      .slot_t (slot_t)
  ) u_input_stage (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flush                (in_flush),
      .adc_data             (adc_data),
      .adc_valid            (adc_valid),
      .adc_ovr              (adc_ovr),
      .loader_input_swap_s0 (loader_input_swap_s0),
      .input_section_slot_s1(input_section_slot_s1)
  );

  opah_output_stage #(
      .DATA_W (DATA_W),
      .GUARD_W(GUARD_W),
      .slot_t (slot_t)
  ) u_output_stage (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .flush                 (out_flush),
      .section_output_slot_s4(section_output_slot_s4),
      .output_disc_sample_s4 (output_disc_sample_s4),
      .output_disc_valid_s4  (output_disc_valid_s4),
      .out_data              (out_data),
      .out_valid             (out_valid),
      .out_ovr               (out_ovr),
      .out_sat               (out_sat)
  );

  opah_sticky #(
      .WIDTH(STICKY_W)
  ) u_sticky (
      .clk         (clk),
      .rst_n       (rst_n),
      .sticky_set  (sticky_set),
      .sticky_clear(sticky_clear),
      .sticky_flags(sticky_flags)
  );

  opah_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (sync_rst_n),
      .rst_sync_n(rst_sync_n)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // Fixed-seed xorshift32 stream: the same draws on every run and every simulator.
  tb_xorshift_pkg::xorshift32 rng = new(32'h1357_9bdf ^ SEED);

  longint cycle_count = 0;
  // Bench mismatches end the run; +checkers_only counts them instead (tb_verdict_pkg).
  tb_verdict_pkg::bench_verdict verdict = new("tb_opah_stages");
  function automatic void fail(string what);
    verdict.fail(cycle_count, what);
  endfunction

  // Half-up rounding to the output LSB, from the definition: the nearest integer, halves upward.
  function automatic longint round_half_up(longint value);
    longint floor_part = value >>> GUARD_W;  // floor for negative values too
    longint remainder = value - floor_part * ONE;
    return (remainder >= HALF) ? floor_part + 1 : floor_part;
  endfunction

  // Reference of the input stage. A sample in a flush cycle leaves an empty slot whose payload the
  // specification leaves open: it may hold or take that sample, so both are kept until one shows.
  class input_model;
    bit valid;
    bit swap;
    longint data;
    bit ovr;
    bit sat;
    bit flushed_pending;
    longint flushed_data;
    bit flushed_ovr;

    function void reset();
      valid = 0;
      swap = 0;
      data = 0;
      ovr = 0;
      sat = 0;
      flushed_pending = 0;
    endfunction

    function void clock(stim_t stim);
      valid = stim.adc_valid && !stim.in_flush;
      swap  = stim.swap_in;
      if (stim.adc_valid && !stim.in_flush) begin
        data = stim.adc_data * ONE;
        ovr = stim.adc_ovr;
        sat = 0;
        flushed_pending = 0;
      end else if (stim.adc_valid) begin
        flushed_pending = 1;
        flushed_data = stim.adc_data * ONE;
        flushed_ovr = stim.adc_ovr;
      end
    endfunction
  endclass

  class output_model;
    bit valid;
    longint data;
    bit ovr;
    bit sat;

    function void reset();
      valid = 0;
      data  = 0;
      ovr   = 0;
      sat   = 0;
    endfunction

    function void clock(stim_t stim);
      valid = stim.slot_valid && !stim.out_flush;
      if (stim.slot_valid && !stim.out_flush) begin
        data = round_half_up(stim.slot_data);
        ovr  = stim.slot_ovr;
        sat  = stim.slot_sat;
      end
    endfunction
  endclass

  class sticky_model;
    bit [STICKY_W-1:0] flags;
    function void reset();
      flags = '0;
    endfunction
    function void clock(stim_t stim);
      flags = stim.sticky_set | (stim.sticky_clear ? '0 : flags);
    endfunction
  endclass

  input_model in_model;
  output_model out_model;
  sticky_model flag_model;
  stim_t current_stim;
  stim_t request_stim;
  bit request_pending = 0;
  int reset_count = 0;
  int flushed_sample_count = 0;
  int flushed_hold_count = 0;
  int flushed_take_count = 0;
  int half_case_count = 0;
  int race_count = 0;

  task automatic check_input_stage();
    longint dut_data = longint'($signed(input_section_slot_s1.data));
    bit matches_held;
    bit matches_flushed;
    if (input_section_slot_s1.valid !== in_model.valid)
      fail($sformatf("s1 valid %b, expected %b", input_section_slot_s1.valid, in_model.valid));
    if (input_section_slot_s1.swap !== in_model.swap)
      fail($sformatf("s1 swap %b, expected %b", input_section_slot_s1.swap, in_model.swap));
    matches_held = dut_data == in_model.data && input_section_slot_s1.ovr === in_model.ovr
        && input_section_slot_s1.sat === in_model.sat;
    matches_flushed = in_model.flushed_pending && dut_data == in_model.flushed_data
        && input_section_slot_s1.ovr === in_model.flushed_ovr && input_section_slot_s1.sat === 1'b0;
    if (matches_flushed && !matches_held) begin
      // The unit took the flushed sample into the empty slot's payload.
      in_model.data = in_model.flushed_data;
      in_model.ovr = in_model.flushed_ovr;
      in_model.sat = 0;
      in_model.flushed_pending = 0;
      flushed_take_count++;
    end else if (matches_held && in_model.flushed_pending && !matches_flushed) begin
      in_model.flushed_pending = 0;
      flushed_hold_count++;
    end else if (!matches_held) begin
      fail($sformatf(
           "s1 data %h ovr %b sat %b, expected data %h ovr %b sat %b",
           input_section_slot_s1.data,
           input_section_slot_s1.ovr,
           input_section_slot_s1.sat,
           SAMPLE_W'(in_model.data),
           in_model.ovr,
           in_model.sat
           ));
    end
  endtask

  task automatic check_output_stage();
    if (output_disc_valid_s4 !== (current_stim.slot_valid && !current_stim.out_flush))
      fail($sformatf(
           "output_disc_valid_s4 %b, expected %b",
           output_disc_valid_s4,
           current_stim.slot_valid && !current_stim.out_flush
           ));
    if (current_stim.slot_valid && longint'(output_disc_sample_s4) != round_half_up(
            current_stim.slot_data
        ))
      fail($sformatf(
           "output_disc_sample_s4 %0d for %0d / 2^%0d, expected %0d",
           output_disc_sample_s4,
           current_stim.slot_data,
           GUARD_W,
           round_half_up(
               current_stim.slot_data
           )
           ));
    if (out_valid !== out_model.valid)
      fail($sformatf("out_valid %b, expected %b", out_valid, out_model.valid));
    if (longint'(out_data) != out_model.data || out_ovr !== out_model.ovr
        || out_sat !== out_model.sat)
      fail($sformatf(
           "out_data %0d ovr %b sat %b, expected %0d ovr %b sat %b",
           out_data,
           out_ovr,
           out_sat,
           out_model.data,
           out_model.ovr,
           out_model.sat
           ));
  endtask

  task automatic check_sticky();
    if (sticky_flags !== flag_model.flags)
      fail($sformatf("sticky_flags %b, expected %b", sticky_flags, flag_model.flags));
  endtask

  task automatic check_all();
    check_input_stage();
    check_output_stage();
    check_sticky();
  endtask

  // One cycle per request, handled by one driver process.
  task automatic run_cycle(input stim_t stim);
    request_stim = stim;
    request_pending = 1;
    wait (!request_pending);
  endtask

  initial begin : cycle_driver
    forever begin
      wait (request_pending);
      current_stim = request_stim;
      adc_data = DATA_W'(current_stim.adc_data);
      adc_valid = current_stim.adc_valid;
      adc_ovr = current_stim.adc_ovr;
      loader_input_swap_s0 = current_stim.swap_in;
      in_flush = current_stim.in_flush;
      section_output_slot_s4.valid = current_stim.slot_valid;
      section_output_slot_s4.swap = current_stim.slot_swap;
      section_output_slot_s4.ovr = current_stim.slot_ovr;
      section_output_slot_s4.sat = current_stim.slot_sat;
      section_output_slot_s4.data = SAMPLE_W'(current_stim.slot_data);
      out_flush = current_stim.out_flush;
      sticky_set = current_stim.sticky_set;
      sticky_clear = current_stim.sticky_clear;
      #1;
      if (current_stim.rst_event == 1) begin
        rst_n = 1'b0;
        in_model.reset();
        out_model.reset();
        flag_model.reset();
        reset_count++;
      end else if (current_stim.rst_event == 2) begin
        rst_n = 1'b1;
      end
      #1;
      check_all();
      #(2 * HALF_PERIOD - 4);
      check_all();
      if (rst_n) begin
        if (current_stim.adc_valid && current_stim.in_flush) flushed_sample_count++;
        if (current_stim.slot_valid && (current_stim.slot_data & (ONE - 1)) == HALF)
          half_case_count++;
        if (current_stim.sticky_clear && (flag_model.flags & current_stim.sticky_set) != 0)
          race_count++;
      end
      @(posedge clk);
      #1;
      if (rst_n) begin
        in_model.clock(current_stim);
        out_model.clock(current_stim);
        flag_model.clock(current_stim);
      end
      cycle_count++;
      if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "FAIL tb_opah_stages: cycle watchdog");
      request_pending = 0;
    end
  end

  function automatic stim_t idle_stim();
    stim_t stim;
    stim = '{default: 0};
    return stim;
  endfunction

  // An output-stage sample with its flags; other fields idle.
  task automatic output_sample(longint value, bit valid = 1, bit ovr = 0, bit sat = 0,
                               bit flush_now = 0);
    stim_t stim = idle_stim();
    stim.slot_valid = valid;
    stim.slot_data  = value;
    stim.slot_ovr   = ovr;
    stim.slot_sat   = sat;
    stim.out_flush  = flush_now;
    run_cycle(stim);
  endtask

  task automatic input_sample(longint value, bit valid = 1, bit ovr = 0, bit swap = 0,
                              bit flush_now = 0);
    stim_t stim = idle_stim();
    stim.adc_data  = value;
    stim.adc_valid = valid;
    stim.adc_ovr   = ovr;
    stim.swap_in   = swap;
    stim.in_flush  = flush_now;
    run_cycle(stim);
  endtask

  task automatic expect_output(longint expected, string what);
    #0;
    if (out_valid !== 1'b1 || longint'(out_data) != expected)
      fail($sformatf(
           "%s: out_valid %b out_data %0d, expected %0d", what, out_valid, out_data, expected));
  endtask

  // Output rounding at the half-LSB boundaries. Expected values are typed from the rounding rule:
  // k + 0.5 -> k + 1, just under -> k, k - 0.5 -> k (upward, towards +inf), just under -> k - 1.
  task automatic rounding_cases();
    longint integer_parts[$];
    integer_parts = {
      0, 1, 2, 3, -1, -2, -3, 5, -5, SAMPLE_MAX - 1, SAMPLE_MIN + 1, SAMPLE_MAX / 2, SAMPLE_MIN / 2
    };
    foreach (integer_parts[index]) begin
      longint k = integer_parts[index];
      output_sample(k * ONE + HALF);
      expect_output(k + 1, $sformatf("%0d + 0.5", k));
      output_sample(k * ONE + HALF - 1);
      expect_output(k, $sformatf("%0d + just under 0.5", k));
      output_sample(k * ONE);
      expect_output(k, $sformatf("%0d exactly", k));
      output_sample(k * ONE - HALF);
      expect_output(k, $sformatf("%0d - 0.5", k));
      output_sample(k * ONE - HALF - 1);
      expect_output(k - 1, $sformatf("%0d - just over 0.5", k));
      output_sample(k * ONE + 1);
      expect_output(k, $sformatf("%0d + one fraction LSB", k));
    end
    // The range ends: +max.0 and -2^(DATA_W-1).0 round to themselves, no overflow.
    output_sample(Y_MAX);
    expect_output(SAMPLE_MAX, "+max.0");
    output_sample(Y_MAX - HALF);
    expect_output(SAMPLE_MAX, "+max - 0.5");
    output_sample(Y_MAX - 1);
    expect_output(SAMPLE_MAX, "+max - one fraction LSB");
    output_sample(Y_MIN);
    expect_output(SAMPLE_MIN, "-2^(DATA_W-1).0");
    output_sample(Y_MIN + 1);
    expect_output(SAMPLE_MIN, "-2^(DATA_W-1) + one fraction LSB");
    output_sample(Y_MIN + HALF);
    expect_output(SAMPLE_MIN + 1, "-2^(DATA_W-1) + 0.5");
    output_sample(Y_MIN + HALF - 1);
    expect_output(SAMPLE_MIN, "-2^(DATA_W-1) + just under 0.5");
  endtask

  task automatic output_flag_cases();
    // Flags travel with their sample; empty slots hold data and flags whatever their payload.
    output_sample(7 * ONE, 1, 1, 0);
    #0;
    if (out_ovr !== 1 || out_sat !== 0) fail("ovr not aligned with its sample");
    output_sample(-9 * ONE, 0, 0, 1);
    #0;
    if (out_valid !== 0 || out_data !== DATA_W'(7) || out_ovr !== 1 || out_sat !== 0)
      fail("empty slot changed the output pins");
    output_sample(-9 * ONE, 1, 0, 1);
    #0;
    if (out_data !== DATA_W'(-9) || out_ovr !== 0 || out_sat !== 1)
      fail("sat not aligned with its sample");
    // Flush: the sample in the flush cycle never appears, the pins hold.
    output_sample(3 * ONE, 1, 1, 0, 1);
    #0;
    if (out_valid !== 0 || out_data !== DATA_W'(-9) || out_ovr !== 0 || out_sat !== 1)
      fail("a flushed sample reached the output pins");
    output_sample(4 * ONE, 1, 0, 0);
    expect_output(4, "first sample after a flush");
  endtask

  task automatic input_cases();
    // Registration with GUARD_W zero fraction bits, at the ends of the range and in between.
    input_sample(SAMPLE_MAX, 1, 1);
    #0;
    if (input_section_slot_s1.data !== {DATA_W'(SAMPLE_MAX), {GUARD_W{1'b0}}} ||
        !input_section_slot_s1.valid || !input_section_slot_s1.ovr || input_section_slot_s1.sat)
      fail("input stage: +max sample");
    input_sample(SAMPLE_MIN);
    #0;
    if (input_section_slot_s1.data !== {DATA_W'(SAMPLE_MIN), {GUARD_W{1'b0}}} ||
        input_section_slot_s1.ovr)
      fail("input stage: -2^(DATA_W-1) sample");
    // Empty slots: valid low, payload held, swap still registered every clock.
    input_sample(-1, 0, 1, 1);
    #0;
    if (input_section_slot_s1.valid || !input_section_slot_s1.swap ||
        input_section_slot_s1.data !== {DATA_W'(SAMPLE_MIN), {GUARD_W{1'b0}}} ||
        input_section_slot_s1.ovr)
      fail("input stage: empty slot with a marker");
    input_sample(5, 1, 0, 0);
    #0;
    if (input_section_slot_s1.swap) fail("input stage: marker held for a second clock");
    // Flush: the slot is empty, the marker is still registered.
    input_sample(6, 1, 1, 1, 1);
    #0;
    if (input_section_slot_s1.valid || !input_section_slot_s1.swap)
      fail("input stage: flush with a sample and a marker");
    input_sample(6, 0, 0, 1, 1);
    input_sample(-6, 1, 1, 0, 0);
    #0;
    if (!input_section_slot_s1.valid || input_section_slot_s1.swap ||
        input_section_slot_s1.data !== {DATA_W'(-6), {GUARD_W{1'b0}}})
      fail("input stage: sample after a flush");
  endtask

  task automatic sticky_cases();
    stim_t stim = idle_stim();
    stim.sticky_set = 1;
    run_cycle(stim);
    stim = idle_stim();
    run_cycle(stim);
    #0;
    if (sticky_flags !== STICKY_W'(1)) fail("sticky: flag did not stay set");
    // Clear racing a new set on the same bit and on another bit: each set wins.
    stim.sticky_clear = 1;
    stim.sticky_set   = STICKY_W'(1) << (STICKY_W - 1);
    run_cycle(stim);
    #0;
    if (sticky_flags !== STICKY_W'(1) << (STICKY_W - 1)) fail("sticky: set lost to a clear");
    stim.sticky_set = STICKY_W'(1) << (STICKY_W - 1);
    run_cycle(stim);
    #0;
    if (sticky_flags !== STICKY_W'(1) << (STICKY_W - 1))
      fail("sticky: set on an already set bit lost to a clear");
    stim.sticky_set = '0;
    run_cycle(stim);
    #0;
    if (sticky_flags !== '0) fail("sticky: clear did not clear");
  endtask

  task automatic reset_cases();
    stim_t stim = idle_stim();
    // Load every unit with non-zero state, then assert reset mid-cycle: all outputs clear at once.
    stim.adc_data = -3;
    stim.adc_valid = 1;
    stim.adc_ovr = 1;
    stim.swap_in = 1;
    stim.slot_valid = 1;
    stim.slot_ovr = 1;
    stim.slot_sat = 1;
    stim.slot_data = -5 * ONE;
    stim.sticky_set = '1;
    run_cycle(stim);
    stim.rst_event = 1;
    run_cycle(stim);
    stim.rst_event = 0;
    run_cycle(stim);
    stim.rst_event = 2;
    run_cycle(stim);
    stim = idle_stim();
    run_cycle(stim);
  endtask

  // Random traffic on every unit: samples near the half-LSB points and the range ends, valid
  // gaps, flushes, markers, sticky sets and clears, and the odd reset.
  task automatic random_cases();
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      stim_t stim = idle_stim();
      int pick = rng.next() % 8;
      longint k = rng.between_wide(SAMPLE_MIN, SAMPLE_MAX);
      stim.adc_data = (pick == 0) ? SAMPLE_MAX : (pick == 1) ? SAMPLE_MIN : k;
      stim.adc_valid = rng.next() % 4 != 0;
      stim.adc_ovr = rng.next() % 8 == 0;
      stim.swap_in = rng.next() % 16 == 0;
      stim.in_flush = rng.next() % 32 == 0;
      pick = rng.next() % 8;
      if (pick < 3)
        stim.slot_data = k * ONE + ((pick == 0) ? HALF : (pick == 1) ? -HALF : HALF - 1);
      else if (pick == 3) stim.slot_data = rng.flip() ? Y_MAX : Y_MIN;
      else stim.slot_data = rng.between_wide(Y_MIN, Y_MAX);
      if (stim.slot_data > Y_MAX) stim.slot_data = Y_MAX;
      if (stim.slot_data < Y_MIN) stim.slot_data = Y_MIN;
      stim.slot_valid = rng.next() % 4 != 0;
      stim.slot_swap  = rng.next() % 16 == 0;
      stim.slot_ovr   = rng.next() % 4 == 0;
      stim.slot_sat   = rng.next() % 4 == 0;
      stim.out_flush  = rng.next() % 32 == 0;
      for (int flag = 0; flag < STICKY_W; flag++) stim.sticky_set[flag] = rng.next() % 16 == 0;
      stim.sticky_clear = rng.next() % 8 == 0;
      if (!rst_n) stim.rst_event = 2;
      else if (rng.next() % 2000 == 0) stim.rst_event = 1;
      run_cycle(stim);
    end
  endtask

  // Reset synchronizer: its own reset, toggled at random points inside the cycle, against a
  // count of rising edges seen with rst_n high. Release: high at edges r and r+1, out after r+1.
  int sync_edges_high = 0;
  bit sync_done = 0;
  int sync_release_count = 0;
  int sync_short_release_count = 0;

  always @(posedge clk) begin
    if (sync_rst_n === 1'b1) sync_edges_high <= sync_edges_high + 1;
    else sync_edges_high <= 0;
  end

  task automatic check_sync(string when);
    bit expected = (sync_rst_n === 1'b1) && sync_edges_high >= 2;
    if (rst_sync_n !== expected)
      fail($sformatf(
           "reset sync %s: rst_sync_n %b, expected %b (rst_n %b, %0d edges high)",
           when,
           rst_sync_n,
           expected,
           sync_rst_n,
           sync_edges_high
           ));
  endtask

  initial begin : reset_sync_driver
    int high_run;
    int low_run;
    sync_rst_n = 1'b0;
    @(posedge clk);
    #1;
    check_sync("held at start");
    for (int round = 0; round < 400; round++) begin
      low_run  = 1 + rng.next() % 4;
      high_run = rng.next() % 7;
      // Assert at a random point inside the cycle; the output must fall at once.
      #(1 + rng.next() % (2 * HALF_PERIOD - 3));
      sync_rst_n = 1'b0;
      #1;
      check_sync("right after assert");
      repeat (low_run) begin
        @(posedge clk);
        #1;
        check_sync("in reset");
      end
      // Release at a random point inside the cycle.
      #(1 + rng.next() % (2 * HALF_PERIOD - 3));
      sync_rst_n = 1'b1;
      #1;
      check_sync("right after release");
      if (high_run >= 2) sync_release_count++;
      else sync_short_release_count++;
      repeat (high_run) begin
        @(posedge clk);
        #1;
        check_sync("after release, cycle start");
        #(HALF_PERIOD);
        check_sync("after release, mid-cycle");
      end
      @(posedge clk);
      #1;
    end
    sync_done = 1;
  end

  initial begin
    in_model   = new();
    out_model  = new();
    flag_model = new();
    in_model.reset();
    out_model.reset();
    flag_model.reset();
    rst_n = 1'b0;
    current_stim = idle_stim();
    #(3 * HALF_PERIOD);
    @(posedge clk);
    #1;
    begin
      automatic stim_t stim = idle_stim();
      run_cycle(stim);
      stim.rst_event = 2;
      run_cycle(stim);
    end
    rounding_cases();
    output_flag_cases();
    input_cases();
    sticky_cases();
    reset_cases();
    random_cases();
    wait (sync_done);
    if (flushed_sample_count < 100 || half_case_count < 1000 || race_count < 50 || reset_count < 5
        || sync_release_count < 100 || sync_short_release_count < 50)
      fail($sformatf(
           "stimulus too thin: %0d %0d %0d %0d %0d %0d",
           flushed_sample_count,
           half_case_count,
           race_count,
           reset_count,
           sync_release_count,
           sync_short_release_count
           ));
    verdict.require_full_run();
    $display("%s", {
             $sformatf("PASS tb_opah_stages: DATA_W %0d GUARD_W %0d seed %0d: %0d cycles, ",
                       DATA_W, GUARD_W, SEED, cycle_count),
             $sformatf
             ("%0d half-LSB samples, %0d flushed samples (payload held %0d, taken %0d), ",
              half_case_count, flushed_sample_count, flushed_hold_count, flushed_take_count),
             $sformatf("%0d sticky races, %0d unit resets, %0d sync releases, %0d short releases",
                       race_count, reset_count, sync_release_count, sync_short_release_count)});
    $finish;
  end

endmodule
