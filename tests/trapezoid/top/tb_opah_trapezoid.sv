// tb_opah_trapezoid: top-level bench of opah_trapezoid. Plays one case's per-cycle pin vectors from
// the reference model, compares every output every cycle, and measures the specification's targets
// from the pins: throughput, trapezoid and energy latency, the error to the float64 reference and,
// in a matched-M case, the flat top and the tail; the sample and event counts against the model.
module tb_opah_trapezoid #(
    parameter int DATA_W     = opah_trapezoid_pkg::DATA_W_DEFAULT,
    parameter int RISE_MAX   = opah_trapezoid_pkg::RISE_MAX_DEFAULT,
    parameter int FLAT_MAX   = opah_trapezoid_pkg::FLAT_MAX_DEFAULT,
    parameter int DECAY_W    = opah_trapezoid_pkg::DECAY_W_DEFAULT,
    parameter int DECAY_FRAC = opah_trapezoid_pkg::DECAY_FRAC_DEFAULT,
    parameter int ENERGY_W   = opah_trapezoid_pkg::ENERGY_W_DEFAULT,
    parameter int PEAK_MAX   = opah_trapezoid_pkg::PEAK_MAX_DEFAULT
);
  import tb_text_pkg::*;
  import tb_vector_pkg::*;
  import tb_opah_trapezoid_pkg::*;

  localparam int S_W = opah_trapezoid_pkg::s_w(DATA_W, RISE_MAX, FLAT_MAX, DECAY_W, DECAY_FRAC);
  localparam int SHIFT_MAX = opah_trapezoid_pkg::shift_max(
      DATA_W, RISE_MAX, FLAT_MAX, DECAY_W, DECAY_FRAC
  );
  localparam int RISE_PIN_W = opah_trapezoid_pkg::pin_w(RISE_MAX);
  localparam int FLAT_PIN_W = opah_trapezoid_pkg::pin_w(FLAT_MAX);
  localparam int SHIFT_PIN_W = opah_trapezoid_pkg::pin_w(SHIFT_MAX);
  localparam int PEAK_PIN_W = opah_trapezoid_pkg::pin_w(PEAK_MAX);
  // The specification's targets: accuracy and flat top within 1 LSB.
  localparam real ACCURACY_TARGET_LSB = 1.0;
  localparam longint FLAT_TARGET_LSB = 1;

  logic clk;
  tb_opah_trapezoid_if #(
      .DATA_W     (DATA_W),
      .DECAY_W    (DECAY_W),
      .ENERGY_W   (ENERGY_W),
      .RISE_PIN_W (RISE_PIN_W),
      .FLAT_PIN_W (FLAT_PIN_W),
      .SHIFT_PIN_W(SHIFT_PIN_W),
      .PEAK_PIN_W (PEAK_PIN_W)
  ) pins (
      .clk(clk)
  );

  opah_trapezoid #(
      .DATA_W    (DATA_W),
      .RISE_MAX  (RISE_MAX),
      .FLAT_MAX  (FLAT_MAX),
      .DECAY_W   (DECAY_W),
      .DECAY_FRAC(DECAY_FRAC),
      .ENERGY_W  (ENERGY_W),
      .PEAK_MAX  (PEAK_MAX)
  ) u_dut (
      .clk          (clk),
      .rst_n        (pins.rst_n),
      .in_data      (pins.in_data),
      .in_valid     (pins.in_valid),
      .in_trig      (pins.in_trig),
      .flush        (pins.flush),
      .status_clear (pins.status_clear),
      .rise         (pins.rise),
      .flat         (pins.flat),
      .decay        (pins.decay),
      .trap_shift   (pins.trap_shift),
      .energy_shift (pins.energy_shift),
      .peak_delay   (pins.peak_delay),
      .trap_data    (pins.trap_data),
      .trap_valid   (pins.trap_valid),
      .trap_sat     (pins.trap_sat),
      .energy_valid (pins.energy_valid),
      .energy       (pins.energy),
      .energy_sat   (pins.energy_sat),
      .energy_pileup(pins.energy_pileup),
      .config_error (pins.config_error),
      .trig_orphan  (pins.trig_orphan)
  );

  // The clock, the power-on pulse on u_dut's synchronized reset and the cycle watchdog.
  tb_bench_clock u_clock (.clk(clk));

  // One count against the model's; a difference is a failure.
  function automatic bit count_differs(string case_name, string name, int unsigned measured,
                                       int unsigned expected);
    if (measured == expected) return 1'b0;
    $display("FAIL trapezoid-top/%s: %s %0d, the model's %0d", case_name, name, measured, expected);
    return 1'b1;
  endfunction

  initial begin
    string vec_path;
    string ref_path;
    string sum_path;
    string case_name;
    int unsigned print_limit;
    bit flat_top;
    bit checkers_only;
    bit failed;
    string summary;
    params_t params;
    vector_file vectors;
    reference_file ref_lines;
    summary_file model;
    pin_driver #(
        .DATA_W     (DATA_W),
        .DECAY_W    (DECAY_W),
        .ENERGY_W   (ENERGY_W),
        .RISE_PIN_W (RISE_PIN_W),
        .FLAT_PIN_W (FLAT_PIN_W),
        .SHIFT_PIN_W(SHIFT_PIN_W),
        .PEAK_PIN_W (PEAK_PIN_W)
    ) driver;
    pin_monitor #(
        .DATA_W     (DATA_W),
        .DECAY_W    (DECAY_W),
        .ENERGY_W   (ENERGY_W),
        .RISE_PIN_W (RISE_PIN_W),
        .FLAT_PIN_W (FLAT_PIN_W),
        .SHIFT_PIN_W(SHIFT_PIN_W),
        .PEAK_PIN_W (PEAK_PIN_W)
    ) monitor;
    scoreboard board;
    target_meter meter;
    pin_vector_t observed;
    int unsigned pulses_driven;

    vec_path = required_plusarg("vec", "<case>.vec");
    ref_path = required_plusarg("ref", "<case>.ref");
    sum_path = required_plusarg("sum", "<case>.sum");
    case_name = required_plusarg("case", "<name>");
    print_limit = plusarg_count("max_print", PRINT_LIMIT_DEFAULT);
    // +flat_top: a matched-M case whose every trigger starts a pulse: flat top and tail measured.
    flat_top = $test$plusargs("flat_top");
    // +checkers_only: mismatches are counted, not fatal, so a planted fault shows whether the
    // bound checkers alone catch it; such a run never ends in PASS.
    checkers_only = $test$plusargs("checkers_only");

    params = '{
        data_w: DATA_W,
        rise_max: RISE_MAX,
        flat_max: FLAT_MAX,
        decay_w: DECAY_W,
        decay_frac: DECAY_FRAC,
        energy_w: ENERGY_W,
        peak_max: PEAK_MAX,
        s_w: S_W,
        shift_max: SHIFT_MAX,
        rise_pin_w: RISE_PIN_W,
        flat_pin_w: FLAT_PIN_W,
        shift_pin_w: SHIFT_PIN_W,
        peak_pin_w: PEAK_PIN_W
    };
    vectors = new();
    vectors.load(vec_path, params);
    ref_lines = new();
    ref_lines.load(ref_path);
    model = new();
    model.load(sum_path, case_name);
    driver  = new(pins);
    monitor = new(pins);
    board   = new(print_limit);
    meter   = new(params, print_limit);
    u_clock.expect_cycles(vectors.cycles.size());

    driver.power_on();
    pulses_driven = 0;
    foreach (vectors.cycles[cycle]) begin
      @(posedge clk);
      driver.drive(vectors.cycles[cycle], DriveSkew, ClkHalf);
      if (vectors.cycles[cycle].rst_pulse[0]) begin
        // A reset pulse between the falling clock edge and the next rising edge: every output is
        // 0 while rst_n is still low, and the cycle's outputs are compared after its rise.
        pulses_driven++;
        driver.reset_pulse_fall(ResetPulseDelay);
        #(ResetPulseWidth / 2);
        board.compare_quiet(cycle, vectors.line_numbers[cycle], monitor.sample(1'b0));
        #(ResetPulseWidth / 2);
        driver.reset_pulse_rise();
        #(ClkHalf - ResetPulseDelay - ResetPulseWidth - SampleSkew);
      end else begin
        #(ClkHalf - SampleSkew);
      end
      observed = monitor.sample();
      board.compare(cycle, vectors.line_numbers[cycle], vectors.cycles[cycle], observed);
      meter.observe(cycle, observed);
    end
    meter.finish(ref_lines, flat_top);

    failed = 1'b0;
    if (board.mismatches != 0) begin
      $display("FAIL trapezoid-top/%s: %0d mismatching fields in %0d of %0d cycles", case_name,
               board.mismatches, board.mismatch_cycles, board.checked_cycles);
      failed = 1'b1;
    end
    if (meter.errors != 0) begin
      $display("FAIL trapezoid-top/%s: %0d errors in the stream, the events or the figures",
               case_name, meter.errors);
      failed = 1'b1;
    end
    failed |= count_differs(case_name, "cycles", vectors.cycles.size(), model.number("cycles"));
    failed |= count_differs(case_name, "reset pulses seen", meter.reset_pulses, pulses_driven);
    failed |= count_differs(case_name, "valid samples", meter.samples, model.number("samples"));
    failed |= count_differs(case_name, "trap_valid clocks", meter.outputs, model.number("outputs"));
    failed |= count_differs(
        case_name, "samples in a flush clock", meter.discarded, model.number("discarded")
    );
    failed |= count_differs(
        case_name, "samples dropped in flight", meter.dropped, model.number("dropped")
    );
    failed |= count_differs(
        case_name, "samples cut by a reset or the end", meter.cut, model.number("cut")
    );
    failed |= count_differs(
        case_name, "samples not registered", meter.in_reset, model.number("in_reset")
    );
    failed |= count_differs(case_name, "captures", meter.captures, model.number("captures"));
    failed |= count_differs(case_name, "clamping captures", meter.clamps, model.number("clamps"));
    failed |= count_differs(case_name, "triggers", meter.triggers, model.number("triggers"));
    failed |= count_differs(case_name, "energy events", meter.events, model.number("events"));
    failed |= count_differs(case_name, "pile-up events", meter.pileups, model.number("pileups"));
    failed |= count_differs(case_name, "orphan triggers", meter.orphans, model.number("orphans"));
    failed |= count_differs(
        case_name, "saturated trapezoid samples", meter.trap_sats, model.number("trap_sat")
    );
    failed |= count_differs(
        case_name, "saturated energies", meter.energy_sats, model.number("energy_sat")
    );
    // Every output that samples a registered sample is counted: the stream is the samples in order.
    if (meter.samples != meter.outputs + meter.discarded + meter.dropped + meter.cut
        + meter.in_reset) begin
      $display("FAIL trapezoid-top/%s: %0d valid samples, %0d accounted for", case_name,
               meter.samples,
               meter.outputs + meter.discarded + meter.dropped + meter.cut + meter.in_reset);
      failed = 1'b1;
    end
    if (meter.latency_count != 0 && (meter.latency_min != SPEC_LATENCY
                                     || meter.latency_max != SPEC_LATENCY)) begin
      $display("FAIL trapezoid-top/%s: trapezoid latency %0d..%0d clocks, the specification %0d",
               case_name, meter.latency_min, meter.latency_max, SPEC_LATENCY);
      failed = 1'b1;
    end
    if (meter.stretch_outputs != meter.stretch_samples) begin
      $display("FAIL trapezoid-top/%s: %0d trap_valid clocks for %0d consecutive samples",
               case_name, meter.stretch_outputs, meter.stretch_samples);
      failed = 1'b1;
    end
    if (meter.energy_count != 0 && (meter.energy_pipeline_min != SPEC_LATENCY
                                    || meter.energy_pipeline_max != SPEC_LATENCY)) begin
      $display("FAIL trapezoid-top/%s: energy sample to event %0d..%0d clocks, the spec %0d",
               case_name, meter.energy_pipeline_min, meter.energy_pipeline_max, SPEC_LATENCY);
      failed = 1'b1;
    end
    if (meter.gapless_count != 0 && (meter.gapless_offset_min != SPEC_LATENCY
                                     || meter.gapless_offset_max != SPEC_LATENCY)) begin
      $display("FAIL trapezoid-top/%s: trigger to event = peak_delay + %0d..%0d, the spec + %0d",
               case_name, meter.gapless_offset_min, meter.gapless_offset_max, SPEC_LATENCY);
      failed = 1'b1;
    end
    if (meter.trap_error_count != 0 && meter.trap_error_max > ACCURACY_TARGET_LSB) begin
      $display("FAIL trapezoid-top/%s: trapezoid %.4f LSB from the float64 reference (target %.1f)",
               case_name, meter.trap_error_max, ACCURACY_TARGET_LSB);
      failed = 1'b1;
    end
    if (meter.energy_error_count != 0 && meter.energy_error_max > ACCURACY_TARGET_LSB) begin
      $display("FAIL trapezoid-top/%s: energy %.4f LSB from the float64 reference (target %.1f)",
               case_name, meter.energy_error_max, ACCURACY_TARGET_LSB);
      failed = 1'b1;
    end
    failed |= count_differs(
        case_name, "accuracy samples", meter.trap_error_count, model.number("trap_error_samples")
    );
    failed |= count_differs(
        case_name, "accuracy events", meter.energy_error_count, model.number("energy_error_events")
    );
    if (flat_top) begin
      failed |= count_differs(
          case_name, "flat-top pulses", meter.flat_pulses, model.number("flat_pulses")
      );
      if (meter.flat_pulses == 0) begin
        $display("FAIL trapezoid-top/%s: no flat top measured", case_name);
        failed = 1'b1;
      end
      if (meter.flat_span_max > FLAT_TARGET_LSB || meter.tail_max > FLAT_TARGET_LSB) begin
        $display("FAIL trapezoid-top/%s: flat-top span %0d, tail %0d LSB (target %0d)", case_name,
                 meter.flat_span_max, meter.tail_max, FLAT_TARGET_LSB);
        failed = 1'b1;
      end
      failed |= count_differs(
          case_name, "flat-top span", int'(meter.flat_span_max), model.number("flat_span")
      );
      failed |= count_differs(case_name, "tail", int'(meter.tail_max), model.number("tail"));
    end
    if (failed && !checkers_only) $fatal(1, "trapezoid-top/%s failed", case_name);
    if (checkers_only) begin
      $fatal(1, "FAIL trapezoid-top/%s: no assertion fired (checkers only), %0d mismatching %s",
             case_name, board.mismatches, "fields");
    end

    summary = $sformatf(
        "%0d cycles compared; latency %0d..%0d over %0d samples; %0d of %0d consecutive %s",
        board.checked_cycles,
        meter.latency_min,
        meter.latency_max,
        meter.latency_count,
        meter.stretch_outputs,
        meter.stretch_samples,
        "samples out"
    );
    if (pulses_driven != 0) begin
      summary = {summary, $sformatf("; %0d reset pulses between edges", pulses_driven)};
    end
    if (meter.energy_count != 0) begin
      summary = {
        summary,
        $sformatf(
            "; %0d events, trigger to event %0d..%0d clocks, energy sample to event %0d..%0d",
            meter.energy_count,
            meter.energy_latency_min,
            meter.energy_latency_max,
            meter.energy_pipeline_min,
            meter.energy_pipeline_max
        )
      };
    end
    summary = {
      summary,
      $sformatf(
          "; error to float64 trap %.4f LSB over %0d, energy %.4f over %0d",
          meter.trap_error_max,
          meter.trap_error_count,
          meter.energy_error_max,
          meter.energy_error_count
      )
    };
    if (flat_top) begin
      summary = {
        summary,
        $sformatf(
            "; flat top span %0d, tail %0d LSB over %0d pulses",
            meter.flat_span_max,
            meter.tail_max,
            meter.flat_pulses
        )
      };
    end
    $display("PASS trapezoid-top/%s: %s", case_name, summary);
    $display(
        "FIGURES case=%s cycles=%0d latency_count=%0d latency_min=%0d latency_max=%0d %s",
        case_name, board.checked_cycles, meter.latency_count, meter.latency_min, meter.latency_max,
        $sformatf(
            "stretch_samples=%0d stretch_outputs=%0d stretch_longest=%0d %s",
            meter.stretch_samples, meter.stretch_outputs, meter.stretch_longest,
            $sformatf(
                "energy_count=%0d energy_latency_min=%0d energy_latency_max=%0d %s",
                meter.energy_count, meter.energy_latency_min, meter.energy_latency_max,
                $sformatf(
                    "pipeline_min=%0d pipeline_max=%0d gapless=%0d offset_min=%0d %s",
                    meter.energy_pipeline_min, meter.energy_pipeline_max, meter.gapless_count,
                    meter.gapless_offset_min,
                    $sformatf(
                        "offset_max=%0d trap_error=%.4f trap_error_count=%0d %s",
                        meter.gapless_offset_max, meter.trap_error_max, meter.trap_error_count,
                        $sformatf(
                            "energy_error=%.4f energy_error_count=%0d flat=%0d span=%0d tail=%0d",
                            meter.energy_error_max, meter.energy_error_count, meter.flat_pulses,
                            meter.flat_span_max, meter.tail_max))))));
    $finish;
  end

endmodule
