// tb_opah_trigger_disc: unit bench of the threshold discriminator against a reference written from
// the specification (Output stage and discriminator), trig_pulse compared every cycle.
module tb_opah_trigger_disc #(
    parameter int DATA_W = opah_pkg::DATA_W_DEFAULT,
    parameter int SEED   = 1
);

  localparam int HALF_PERIOD = 5;
  localparam int RANDOM_CYCLES = 60000;
  localparam longint WATCHDOG_CYCLES = 200000;
  localparam int SAMPLE_MAX = (1 << (DATA_W - 1)) - 1;
  localparam int SAMPLE_MIN = -(1 << (DATA_W - 1));
  localparam int HYST_MAX = (1 << DATA_W) - 1;

  typedef struct {
    int sample;
    bit valid;
    bit flush;
    int threshold;
    int hysteresis;
    bit negative;
  } stim_t;

  logic                     clk;
  logic                     rst_n;
  logic                     flush;
  logic signed [DATA_W-1:0] output_disc_sample_s4;
  logic                     output_disc_valid_s4;
  logic signed [DATA_W-1:0] trig_threshold;
  logic        [DATA_W-1:0] trig_hysteresis;
  logic                     trig_negative;
  logic                     trig_pulse;

  opah_trigger_disc #(
      .DATA_W(DATA_W)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flush                (flush),
      .output_disc_sample_s4(output_disc_sample_s4),
      .output_disc_valid_s4 (output_disc_valid_s4),
      .trig_threshold       (trig_threshold),
      .trig_hysteresis      (trig_hysteresis),
      .trig_negative        (trig_negative),
      .trig_pulse           (trig_pulse)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // Fixed-seed xorshift32 stream: the same draws on every run and every simulator.
  tb_xorshift_pkg::xorshift32 rng = new(32'h2468_ace1 ^ SEED);

  // Reference: settings registered every clock, armed flag, registered pulse. Plain integers, so
  // the negation and thr - hyst cannot wrap.
  class disc_model;
    int threshold_q;
    int hysteresis_q;
    bit negative_q;
    bit settings_known;
    bit armed;
    bit pulse;

    function void reset();
      settings_known = 0;
      armed = 0;
      pulse = 0;
    endfunction

    function int level(int sample);
      int value = negative_q ? -sample : sample;
      return (value > SAMPLE_MAX) ? SAMPLE_MAX : value;
    endfunction

    function bit fires(stim_t stim);
      return stim.valid && !stim.flush && armed && level(stim.sample) >= threshold_q;
    endfunction

    function bit rearms(stim_t stim);
      return stim.valid && !stim.flush && !armed && level(stim.sample) < threshold_q - hysteresis_q;
    endfunction

    function void clock(stim_t stim);
      bit fire = fires(stim);
      bit rearm = rearms(stim);
      pulse = fire;
      if (stim.flush || fire) armed = 0;
      else if (rearm) armed = 1;
      threshold_q = stim.threshold;
      hysteresis_q = stim.hysteresis;
      negative_q = stim.negative;
      settings_known = 1;
    endfunction
  endclass

  disc_model model;
  stim_t request_stim;
  int request_rst_event;
  bit request_pending = 0;
  stim_t settings;
  longint cycle_count = 0;
  int pulse_count = 0;
  int rearm_count = 0;
  int suppressed_count = 0;
  int flush_disarm_count = 0;
  int reset_count = 0;

  // Bench mismatches end the run; +checkers_only counts them instead (tb_verdict_pkg).
  tb_verdict_pkg::bench_verdict verdict = new("tb_opah_trigger_disc");
  function automatic void fail(string what);
    verdict.fail(cycle_count, what);
  endfunction

  task automatic check_outputs();
    if (trig_pulse !== model.pulse)
      fail($sformatf(
           "trig_pulse %b, expected %b (sample %0d, thr %0d, hyst %0d, neg %0b)",
           trig_pulse,
           model.pulse,
           request_stim.sample,
           model.threshold_q,
           model.hysteresis_q,
           model.negative_q
           ));
  endtask

  // One cycle per request, handled by one driver process; rst_event 1 asserts rst_n mid-cycle,
  // 2 releases it mid-cycle.
  task automatic run_cycle(input stim_t stim, input int rst_event = 0);
    request_stim = stim;
    request_rst_event = rst_event;
    request_pending = 1;
    wait (!request_pending);
  endtask

  initial begin : cycle_driver
    forever begin
      wait (request_pending);
      output_disc_sample_s4 = DATA_W'(request_stim.sample);
      output_disc_valid_s4 = request_stim.valid;
      flush = request_stim.flush;
      trig_threshold = DATA_W'(request_stim.threshold);
      trig_hysteresis = DATA_W'(request_stim.hysteresis);
      trig_negative = request_stim.negative;
      #1;
      if (request_rst_event == 1) begin
        rst_n = 1'b0;
        model.reset();
        reset_count++;
      end else if (request_rst_event == 2) begin
        rst_n = 1'b1;
      end
      #1;
      check_outputs();
      #(2 * HALF_PERIOD - 4);
      check_outputs();
      if (rst_n) begin
        // The reference's settings are unknown until one edge out of reset; no sample may need them.
        if (request_stim.valid && !request_stim.flush && !model.settings_known)
          fail("bench: a sample in the first cycle out of reset");
        if (model.fires(request_stim)) pulse_count++;
        if (model.rearms(request_stim)) rearm_count++;
        if (request_stim.valid && !model.armed && model.level(
                request_stim.sample
            ) >= model.threshold_q)
          suppressed_count++;
        if (request_stim.flush && model.armed) flush_disarm_count++;
      end
      @(posedge clk);
      #1;
      if (rst_n) model.clock(request_stim);
      cycle_count++;
      if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "FAIL tb_opah_trigger_disc: cycle watchdog");
      request_pending = 0;
    end
  end

  task automatic set_settings(int threshold, int hysteresis, bit negative);
    settings.threshold  = threshold;
    settings.hysteresis = hysteresis;
    settings.negative   = negative;
  endtask

  // A valid sample with the current settings; the settings reach the reference one edge later,
  // as they reach the unit.
  task automatic sample (int value, bit valid = 1, bit flush_now = 0, int rst_event = 0);
    stim_t stim = settings;
    stim.sample = value;
    stim.valid  = valid;
    stim.flush  = flush_now;
    run_cycle(stim, rst_event);
  endtask

  task automatic expect_pulse(bit expected, string what);
    #0;
    if (trig_pulse !== expected)
      fail($sformatf("%s: trig_pulse %b, expected %b", what, trig_pulse, expected));
  endtask

  // Directed values stay within 8-bit samples so both parameter sets run the same cases.
  task automatic directed_cases();
    int pulses_before;
    // Disarmed start: a signal already above threshold gives no trigger.
    set_settings(100, 10, 0);
    sample (0, 0);
    repeat (5) begin
      sample (120);
      expect_pulse(0, "above threshold right after reset");
    end
    sample (95);  // not below thr - hyst = 90: still disarmed
    sample (120);
    expect_pulse(0, "re-arm above thr - hyst");
    sample (89);  // re-arms
    expect_pulse(0, "re-arm sample");
    sample (100);  // v >= thr fires, exactly at threshold
    expect_pulse(1, "crossing at threshold");
    sample (100);
    expect_pulse(0, "second sample at threshold");
    sample (120);
    expect_pulse(0, "disarmed after a pulse");

    // Valid gaps: samples without valid neither re-arm nor fire.
    sample (-100, 0);
    sample (120, 0);
    expect_pulse(0, "sample without valid");
    sample (80);
    sample (-5, 0);
    sample (120, 0);
    expect_pulse(0, "armed, sample without valid");
    sample (120);
    expect_pulse(1, "armed, first valid sample after a gap");

    // Hysteresis 0: re-arm strictly below thr, fire at thr.
    set_settings(0, 0, 0);
    sample (0, 0);
    pulses_before = pulse_count;
    repeat (4) begin
      sample (-1);
      sample (0);
      expect_pulse(1, "hysteresis 0: back at threshold");
    end
    if (pulse_count != pulses_before + 4) fail("hysteresis 0: pulses missing");

    // Large hysteresis: thr - hyst below the range, no re-arm possible.
    set_settings(SAMPLE_MAX, HYST_MAX, 0);
    sample (0, 0);
    sample (SAMPLE_MIN);
    sample (SAMPLE_MAX);
    expect_pulse(0, "re-arm level below the range");
    set_settings(0, 1 << (DATA_W - 1), 0);
    sample (0, 0);
    sample (SAMPLE_MIN);
    sample (SAMPLE_MAX);
    expect_pulse(0, "re-arm level -2^(DATA_W-1) exactly");
    set_settings(0, (1 << (DATA_W - 1)) - 1, 0);
    sample (0, 0);
    sample (SAMPLE_MIN);
    sample (SAMPLE_MAX);
    expect_pulse(1, "re-arm level one above the range end");

    // Threshold +max fires only at +max; threshold -2^(DATA_W-1) never re-arms, never fires.
    set_settings(SAMPLE_MAX, 0, 0);
    sample (0, 0);
    sample (0);
    sample (SAMPLE_MAX - 1);
    expect_pulse(0, "below the top threshold");
    sample (SAMPLE_MAX);
    expect_pulse(1, "at the top threshold");
    set_settings(SAMPLE_MIN, 0, 0);
    sample (0, 0);
    pulses_before = pulse_count;
    for (int index = 0; index < 40; index++) begin
      sample (index[0] ? SAMPLE_MIN : SAMPLE_MAX);
      expect_pulse(0, "bottom threshold never fires");
    end

    // Negative polarity: fires on -sample >= thr.
    set_settings(60, 10, 1);
    sample (0, 0);
    sample (0);  // -0 = 0 < 50: re-arms
    sample (-59);
    expect_pulse(0, "negative polarity below threshold");
    sample (-60);
    expect_pulse(1, "negative polarity at threshold");
    sample (60);  // -60: re-arms
    sample (-100);
    expect_pulse(1, "negative polarity after re-arm by a positive sample");
    // Negation of the most negative sample saturates to +max.
    set_settings(SAMPLE_MAX, 0, 1);
    sample (0, 0);
    sample (0);
    sample (SAMPLE_MIN);
    expect_pulse(1, "negated -2^(DATA_W-1) saturates to the top threshold");
    sample (SAMPLE_MIN);
    expect_pulse(0, "disarmed");
    sample (-SAMPLE_MAX + 1);  // -> max - 1: re-arms
    sample (-SAMPLE_MAX);
    expect_pulse(1, "negated -max at the top threshold");
    // Settings are registered: a change is seen by the next clock's sample, not this one.
    set_settings(120, 0, 0);
    sample (0, 0);
    sample (0);  // re-arms
    set_settings(0, 0, 0);
    sample (10);  // still compared against 120
    expect_pulse(0, "threshold change seen one clock late");
    sample (10);
    expect_pulse(1, "new threshold applies one clock after the change");

    // Flush disarms; a sample in a flush cycle neither fires nor re-arms.
    set_settings(100, 0, 0);
    sample (0, 0);
    sample (0);
    sample (0, 0, 1);
    sample (120);
    expect_pulse(0, "flushed, then above threshold");
    sample (0);
    sample (120, 1, 1);
    expect_pulse(0, "sample in the flush cycle");
    sample (120);
    expect_pulse(0, "after the flush");
    sample (0, 1, 1);
    sample (120);
    expect_pulse(0, "re-arm sample in the flush cycle");

    // Reset mid-stream while armed: disarmed and silent at once.
    sample (0);
    sample (0, 1, 0, 1);
    expect_pulse(0, "in reset");
    sample (120, 1);
    sample (120, 0, 0, 2);
    sample (120, 0);
    sample (120);
    expect_pulse(0, "above threshold after reset");
    // Reset asserted in the cycle of a firing sample: the pulse never appears.
    sample (0);
    sample (120, 1, 0, 1);
    expect_pulse(0, "firing sample cut by reset");
    sample (0, 0, 0, 2);
    sample (0, 0);
  endtask

  // Random streams near the threshold, with gaps, flushes, polarity and setting changes, resets.
  task automatic random_cases();
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      int value;
      int pick;
      int rst_event = 0;
      if (rng.next() % 500 == 0) begin
        pick = rng.next() % 8;
        if (pick == 0) set_settings(SAMPLE_MIN, rng.next() % 4, rng.flip());
        else if (pick == 1) set_settings(SAMPLE_MAX, rng.next() % 4, rng.flip());
        else if (pick == 2) set_settings(rng.between(SAMPLE_MIN, SAMPLE_MAX), HYST_MAX, rng.flip());
        else
          set_settings(rng.between(SAMPLE_MIN / 2, SAMPLE_MAX / 2), rng.between(
                       0, (1 << (DATA_W - 2)) - 1) >> (rng.next() % DATA_W), rng.flip());
      end
      pick = rng.next() % 16;
      if (pick < 2) value = rng.flip() ? SAMPLE_MIN : SAMPLE_MAX;
      else if (pick < 8) begin
        value = (settings.negative ? -settings.threshold : settings.threshold) +
            rng.between(-settings.hysteresis - 3, 3);
        value = (value > SAMPLE_MAX) ? SAMPLE_MAX : (value < SAMPLE_MIN) ? SAMPLE_MIN : value;
      end else value = rng.between(SAMPLE_MIN, SAMPLE_MAX);
      if (!rst_n) rst_event = 2;
      else if (rng.next() % 3000 == 0) rst_event = 1;
      // No sample in the cycle of a reset release: the settings registers are then still at reset.
      sample (value, (rng.next() % 4 != 0) && rst_event != 2, rng.next() % 200 == 0, rst_event);
    end
  endtask

  initial begin
    model = new();
    model.reset();
    settings = '{default: 0};
    output_disc_sample_s4 = '0;
    output_disc_valid_s4 = 1'b0;
    flush = 1'b0;
    trig_threshold = '0;
    trig_hysteresis = '0;
    trig_negative = 1'b0;
    rst_n = 1'b0;
    #(3 * HALF_PERIOD);
    @(posedge clk);
    #1;
    set_settings(100, 10, 0);
    sample (120, 1);
    sample (120, 0, 0, 2);
    directed_cases();
    random_cases();
    if (pulse_count < 100 || rearm_count < 100 || suppressed_count < 100 || flush_disarm_count < 5)
      fail($sformatf(
           "stimulus too thin: %0d pulses, %0d re-arms, %0d suppressed, %0d flushes",
           pulse_count,
           rearm_count,
           suppressed_count,
           flush_disarm_count
           ));
    verdict.require_full_run();
    $display("%s", {$sformatf("PASS tb_opah_trigger_disc: DATA_W %0d seed %0d: %0d cycles, ",
                              DATA_W, SEED, cycle_count),
                    $sformatf
                    ("%0d pulses, %0d re-arms, %0d suppressed while disarmed, %0d flush disarms, ",
                     pulse_count, rearm_count, suppressed_count, flush_disarm_count),
                    $sformatf("%0d resets", reset_count)});
    $finish;
  end

endmodule
