// tb_opah_shaper: top-level bench of opah_shaper. Plays one case's per-cycle pin vectors from the
// reference model, compares every expected output every cycle, measures latency and throughput on
// the pins against the specification and the requirement, and writes out_data for the accuracy
// check. With +reset_pulses, a one-cycle reset of the vectors is played as a reset pulse inside the
// next cycle instead, between its clock edges.
module tb_opah_shaper #(
    parameter int DATA_W    = opah_pkg::DATA_W_DEFAULT,
    parameter int COEF_W    = opah_pkg::COEF_W_DEFAULT,
    parameter int COEF_FRAC = opah_pkg::COEF_FRAC_DEFAULT,
    parameter int SECTIONS  = opah_pkg::SECTIONS_DEFAULT,
    parameter int GUARD_W   = opah_pkg::GUARD_W_DEFAULT
);
  import tb_opah_shaper_pkg::*;

  localparam int LATENCY = opah_pkg::latency(SECTIONS);
  // The requirement: no more than six clocks from adc_valid to the cascade output and trigger.
  localparam int REQUIRED_LATENCY_MAX = 6;
  localparam realtime ClkPeriod = 40ns;
  localparam realtime ClkHalf = ClkPeriod / 2;
  // Inputs change this long after the rising edge; outputs are sampled this long before the next.
  localparam realtime DriveSkew = 1ns;
  localparam realtime SampleSkew = 1ns;
  localparam int WATCHDOG_MARGIN = 64;
  // A reset pulse falls this long after the falling clock edge and lasts one of these widths in
  // turn, so it rises 13 to 3 ns before the next rising edge and the pins are sampled after it.
  localparam realtime PulseDelay = 2ns;
  localparam int PULSE_WIDTHS = 5;
  localparam int PULSE_WIDTH_NS[PULSE_WIDTHS] = '{5, 15, 10, 7, 12};
  localparam int PRINT_LIMIT_DEFAULT = 10;

  logic clk;
  tb_opah_shaper_if #(
      .DATA_W  (DATA_W),
      .SECTIONS(SECTIONS)
  ) pins (
      .clk(clk)
  );

  opah_shaper #(
      .DATA_W   (DATA_W),
      .COEF_W   (COEF_W),
      .COEF_FRAC(COEF_FRAC),
      .SECTIONS (SECTIONS),
      .GUARD_W  (GUARD_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (pins.rst_n),
      .adc_data       (pins.adc_data),
      .adc_valid      (pins.adc_valid),
      .adc_ovr        (pins.adc_ovr),
      .coef_load      (pins.coef_load),
      .coef_data      (pins.coef_data),
      .coef_commit    (pins.coef_commit),
      .coef_sdo       (pins.coef_sdo),
      .coef_busy      (pins.coef_busy),
      .coef_error     (pins.coef_error),
      .trig_threshold (pins.trig_threshold),
      .trig_hysteresis(pins.trig_hysteresis),
      .trig_negative  (pins.trig_negative),
      .flush          (pins.flush),
      .status_clear   (pins.status_clear),
      .sat_sticky     (pins.sat_sticky),
      .out_data       (pins.out_data),
      .out_valid      (pins.out_valid),
      .out_ovr        (pins.out_ovr),
      .out_sat        (pins.out_sat),
      .trig_pulse     (pins.trig_pulse)
  );

  initial clk = 1'b0;
  always #(ClkHalf) clk = ~clk;

  // A derived reset that starts low in simulation sees no falling edge, so edge-triggered flops
  // would keep their random start values until the first clock edge, where in silicon a held reset
  // clears them at once. One pulse on the synchronized reset before the first edge, while rst_n is
  // already low, gives every flop that falling edge.
  localparam realtime PowerOnPulse = 2ns;
  initial begin
    force u_dut.reset_all_rst_n = 1'b1;
    #(PowerOnPulse);
    force u_dut.reset_all_rst_n = 1'b0;
    #(PowerOnPulse);
    release u_dut.reset_all_rst_n;
  end

  // Cycle watchdog: the case must end within its own length plus a margin.
  int unsigned watchdog_cycles;
  int unsigned watchdog_limit;
  initial begin
    watchdog_cycles = 0;
    watchdog_limit  = WATCHDOG_MARGIN;
  end
  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles > watchdog_limit) begin
      $fatal(1, "watchdog: %0d cycles without the end of the case", watchdog_cycles);
    end
  end

  initial begin
    string vec_path;
    string out_path;
    string case_name;
    int unsigned print_limit;
    int unsigned throughput_min;
    int unsigned run_cycles;
    int unsigned run_outputs;
    int unsigned window_cycles;
    bit failed;
    string throughput_text;
    string summary;
    bit trigger_latency_ok;
    bit reset_pulses;
    bit pulse_pending;
    int unsigned pulse_row;
    int unsigned pulse_count;
    realtime pulse_width;
    string pulse_text;
    vector_file vectors;
    pin_driver #(
        .DATA_W  (DATA_W),
        .SECTIONS(SECTIONS)
    ) driver;
    pin_monitor #(
        .DATA_W  (DATA_W),
        .SECTIONS(SECTIONS)
    ) monitor;
    scoreboard board;
    target_meter meter;
    pin_vector_t observed;

    if (!$value$plusargs("vec=%s", vec_path)) $fatal(1, "no +vec=<case>.vec given");
    if (!$value$plusargs("out=%s", out_path)) out_path = "";
    if (!$value$plusargs("case=%s", case_name)) case_name = vec_path;
    if (!$value$plusargs("max_print=%d", print_limit)) print_limit = PRINT_LIMIT_DEFAULT;
    if (!$value$plusargs("throughput_min=%d", throughput_min)) throughput_min = 0;
    reset_pulses = $test$plusargs("reset_pulses");

    vectors = new();
    vectors.load(vec_path, DATA_W, SECTIONS);
    driver = new(pins);
    monitor = new(pins);
    board = new(print_limit);
    meter = new(LATENCY, DATA_W, out_path, print_limit);
    watchdog_limit = vectors.cycles.size() + WATCHDOG_MARGIN;

    driver.power_on();
    pulse_pending = 1'b0;
    pulse_row = 0;
    pulse_count = 0;
    pulse_text = "";
    foreach (vectors.cycles[cycle]) begin
      // To the model a reset pulse is a reset of one cycle of its own; on the pins it takes no
      // clock edge: it lies inside the next cycle, where the block's flops take it at once and
      // rst_n is high at both edges. Its expected outputs, the reset values, are compared in the
      // middle of the pulse.
      if (reset_pulses && vectors.single_reset(cycle)) begin
        pulse_pending = 1'b1;
        pulse_row = cycle;
        continue;
      end
      @(posedge clk);
      driver.drive(vectors.cycles[cycle], DriveSkew, ClkHalf);
      if (pulse_pending) begin
        pulse_width = 1ns * PULSE_WIDTH_NS[pulse_count%PULSE_WIDTHS];
        #(PulseDelay);
        driver.pulse_start();
        #(pulse_width / 2);
        observed = monitor.sample();
        board.compare(pulse_row, vectors.line_numbers[pulse_row], vectors.cycles[pulse_row],
                      observed);
        meter.observe(pulse_row, observed);
        #(pulse_width - pulse_width / 2);
        driver.pulse_end();
        #(ClkHalf - SampleSkew - PulseDelay - pulse_width);
        pulse_pending = 1'b0;
        pulse_count++;
      end else begin
        #(ClkHalf - SampleSkew);
      end
      observed = monitor.sample();
      board.compare(cycle, vectors.line_numbers[cycle], vectors.cycles[cycle], observed);
      meter.observe(cycle, observed);
    end
    meter.finish();
    if (reset_pulses) begin
      if (pulse_count == 0)
        $fatal(1, "top/%s: +reset_pulses given, but no one-cycle reset", case_name);
      pulse_text = $sformatf(", %0d reset pulses inside a cycle", pulse_count);
    end

    failed = 1'b0;
    if (board.mismatches != 0) begin
      $display("FAIL top/%s: %0d mismatching fields in %0d of %0d cycles", case_name,
               board.mismatches, board.mismatch_cycles, board.checked_cycles);
      failed = 1'b1;
    end
    if (meter.errors != 0) begin
      $display("FAIL top/%s: %0d sample accounting errors on the pins", case_name, meter.errors);
      failed = 1'b1;
    end
    if (meter.outputs == 0) begin
      $display("FAIL top/%s: no output sample, latency not measured", case_name);
      failed = 1'b1;
    end else if (meter.latency_min != LATENCY || meter.latency_max != LATENCY
                 || meter.latency_max > REQUIRED_LATENCY_MAX) begin
      $display("FAIL top/%s: latency adc_valid to out_valid %0d..%0d clocks, spec %0d, limit %0d",
               case_name, meter.latency_min, meter.latency_max, LATENCY, REQUIRED_LATENCY_MAX);
      failed = 1'b1;
    end
    trigger_latency_ok = meter.trigger_latency_min == LATENCY;
    trigger_latency_ok &= meter.trigger_latency_max == LATENCY;
    trigger_latency_ok &= meter.trigger_latency_max <= REQUIRED_LATENCY_MAX;
    if (meter.triggers != 0 && !trigger_latency_ok) begin
      $display("FAIL top/%s: latency adc_valid to trig_pulse %0d..%0d clocks, spec %0d, limit %0d",
               case_name, meter.trigger_latency_min, meter.trigger_latency_max, LATENCY,
               REQUIRED_LATENCY_MAX);
      failed = 1'b1;
    end
    throughput_text = "";
    if (throughput_min != 0) begin
      meter.throughput(run_cycles, run_outputs, window_cycles);
      if (run_cycles < throughput_min || window_cycles != run_cycles
          || run_outputs != window_cycles) begin
        $display(
            "FAIL top/%s: throughput %0d outputs in %0d cycles, adc_valid run %0d (%0d wanted)",
            case_name, run_outputs, window_cycles, run_cycles, throughput_min);
        failed = 1'b1;
      end
      throughput_text = $sformatf(
          ", throughput %0d outputs / %0d cycles = %0.3f samples/clock",
          run_outputs,
          window_cycles,
          window_cycles == 0 ? 0.0 : real'(run_outputs) / window_cycles
      );
    end
    if (failed) $fatal(1, "top/%s failed", case_name);
    summary = $sformatf(
        "%0d cycles compared, %0d samples in, %0d out",
        board.checked_cycles,
        meter.inputs,
        meter.outputs
    );
    summary = {
      summary, $sformatf(", latency to out_valid %0d..%0d", meter.latency_min, meter.latency_max)
    };
    summary = {
      summary,
      $sformatf(
          ", to trig_pulse %0d..%0d over %0d pulses",
          meter.triggers == 0 ? 0 : meter.trigger_latency_min,
          meter.trigger_latency_max,
          meter.triggers
      )
    };
    summary = {
      summary,
      $sformatf(" (spec %0d, limit %0d)", LATENCY, REQUIRED_LATENCY_MAX),
      throughput_text,
      pulse_text
    };
    $display("PASS top/%s: %s", case_name, summary);
    $finish;
  end

endmodule
