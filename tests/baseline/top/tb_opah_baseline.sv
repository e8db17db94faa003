// tb_opah_baseline: top-level bench of opah_baseline. Plays one case's pin vectors from the model,
// compares every output every cycle and measures the targets from the pins (one sample per clock,
// latency G + 3, the drift deviation, the recovery after a shut) with pin-level checks of the
// restore, window, gate and flags and the summary's counts. With +checkers_only a mismatch is
// counted instead of fatal, so a planted fault shows whether the bound checkers alone catch it;
// such a run never passes.
module tb_opah_baseline #(
    parameter int DATA_W        = opah_baseline_pkg::DATA_W_DEFAULT,
    parameter int AVG_LOG2_MAX  = opah_baseline_pkg::AVG_LOG2_MAX_DEFAULT,
    parameter int PRE_GUARD_MAX = opah_baseline_pkg::PRE_GUARD_MAX_DEFAULT,
    parameter int HOLD_MAX      = opah_baseline_pkg::HOLD_MAX_DEFAULT,
    parameter int SHUT_LIMIT    = opah_baseline_pkg::SHUT_LIMIT_DEFAULT
);
  import tb_text_pkg::*;
  import tb_vector_pkg::*;
  import tb_opah_baseline_pkg::*;

  // The specification's widths, from its definitions (value_w(v) = clog2(v + 1)).
  localparam int S_W = DATA_W + AVG_LOG2_MAX;
  localparam int AVG_PIN_W = $clog2(AVG_LOG2_MAX + 1) + 1;
  localparam int HOLD_PIN_W = $clog2(HOLD_MAX + 1) + 1;
  localparam int GUARD_PIN_W = $clog2(PRE_GUARD_MAX + 1) + 1;
  // The model's deviation figure has four decimals.
  localparam real DeviationAgreement = 0.00005;

  logic clk;
  tb_opah_baseline_if #(
      .DATA_W     (DATA_W),
      .S_W        (S_W),
      .AVG_PIN_W  (AVG_PIN_W),
      .HOLD_PIN_W (HOLD_PIN_W),
      .GUARD_PIN_W(GUARD_PIN_W)
  ) pins (
      .clk(clk)
  );

  opah_baseline #(
      .DATA_W       (DATA_W),
      .AVG_LOG2_MAX (AVG_LOG2_MAX),
      .PRE_GUARD_MAX(PRE_GUARD_MAX),
      .HOLD_MAX     (HOLD_MAX),
      .SHUT_LIMIT   (SHUT_LIMIT)
  ) u_dut (
      .clk           (clk),
      .rst_n         (pins.rst_n),
      .in_data       (pins.in_data),
      .in_valid      (pins.in_valid),
      .in_trig       (pins.in_trig),
      .flush         (pins.flush),
      .status_clear  (pins.status_clear),
      .avg_log2      (pins.avg_log2),
      .gate_threshold(pins.gate_threshold),
      .gate_hold     (pins.gate_hold),
      .pre_guard     (pins.pre_guard),
      .out_data      (pins.out_data),
      .out_valid     (pins.out_valid),
      .out_sat       (pins.out_sat),
      .out_trig      (pins.out_trig),
      .out_admitted  (pins.out_admitted),
      .restored_ok   (pins.restored_ok),
      .baseline_valid(pins.baseline_valid),
      .baseline_value(pins.baseline_value),
      .sat_sticky    (pins.sat_sticky),
      .config_error  (pins.config_error)
  );

  // The clock, the power-on pulse on u_dut's synchronized reset and the cycle watchdog.
  tb_bench_clock u_clock (.clk(clk));

  // One count against the model's; a difference is a failure.
  function automatic bit count_differs(string case_name, string name, int unsigned measured,
                                       int unsigned expected);
    if (measured == expected) return 1'b0;
    $display("FAIL baseline-top/%s: %s %0d, the model's %0d", case_name, name, measured, expected);
    return 1'b1;
  endfunction

  // A count figure of the summary that may be "none" (returns 0 then); a missing figure or any
  // other text is fatal.
  function automatic bit optional_count(summary_file model, string key, output int unsigned value);
    value = 0;
    if (!model.values.exists(key)) $fatal(1, "%s: no figure '%s'", model.path, key);
    if (model.values[key] == "none") return 1'b0;
    value = model.number(key);
    return 1'b1;
  endfunction

  // A range figure "<min>..<max>" against the model's.
  function automatic bit range_differs(string case_name, string name, string measured,
                                       string expected);
    if (measured == expected) return 1'b0;
    $display("FAIL baseline-top/%s: %s %s, the model's %s", case_name, name, measured, expected);
    return 1'b1;
  endfunction

  initial begin
    string vec_path;
    string ref_path;
    string sum_path;
    string case_name;
    int unsigned print_limit;
    bit checkers_only;
    bit failed;
    bit model_has_deviation;
    bit has_recovery;
    int unsigned recover_from;
    int unsigned recover_band;
    string recovery_text;
    string settled_text;
    string largest_text;
    string excluded_text;
    string bound_text;
    int ref_probe;
    real model_deviation;
    real deviation;
    string latency_text;
    string guard_text;
    string deviation_text;
    string summary;
    string figures;
    params_t params;
    vector_file vectors;
    reference_file ref_lines;
    summary_file model;
    pin_driver #(
        .DATA_W     (DATA_W),
        .S_W        (S_W),
        .AVG_PIN_W  (AVG_PIN_W),
        .HOLD_PIN_W (HOLD_PIN_W),
        .GUARD_PIN_W(GUARD_PIN_W)
    ) driver;
    pin_monitor #(
        .DATA_W     (DATA_W),
        .S_W        (S_W),
        .AVG_PIN_W  (AVG_PIN_W),
        .HOLD_PIN_W (HOLD_PIN_W),
        .GUARD_PIN_W(GUARD_PIN_W)
    ) monitor;
    scoreboard board;
    target_meter meter;
    pin_vector_t observed;
    bit pulse_cycles[int unsigned];

    vec_path = required_plusarg("vec", "<case>.vec");
    ref_path = required_plusarg("ref", "<case>.ref");
    sum_path = required_plusarg("sum", "<case>.sum");
    case_name = required_plusarg("case", "<name>");
    print_limit = plusarg_count("max_print", PRINT_LIMIT_DEFAULT);
    checkers_only = $test$plusargs("checkers_only");

    params = '{
        data_w: DATA_W,
        avg_log2_max: AVG_LOG2_MAX,
        pre_guard_max: PRE_GUARD_MAX,
        hold_max: HOLD_MAX,
        shut_limit: SHUT_LIMIT,
        s_w: S_W,
        avg_pin_w: AVG_PIN_W,
        hold_pin_w: HOLD_PIN_W,
        guard_pin_w: GUARD_PIN_W
    };
    vectors = new();
    vectors.load(vec_path, params);
    model = new();
    model.load(sum_path, case_name);
    // The shut cases give the Shut limit's bound and the band; every other case gives none.
    has_recovery = optional_count(model, "recover_from", recover_from);
    if (optional_count(model, "recover_band", recover_band) != has_recovery) begin
      $fatal(1, "%s: recover_from %s with recover_band %s", sum_path, model.text("recover_from"),
             model.text("recover_band"));
    end
    driver  = new(pins);
    monitor = new(pins);
    board   = new(print_limit, checkers_only, has_recovery);
    meter   = new(params, print_limit);
    if (has_recovery) meter.set_recovery(recover_from, longint'(recover_band));
    // The drift cases have a true baseline per output sample, exactly those whose summary has a
    // deviation figure.
    model_has_deviation = model.real_number("max_baseline_dev", model_deviation);
    ref_probe = $fopen(ref_path, "r");
    if (ref_probe != 0) $fclose(ref_probe);
    if (model_has_deviation != (ref_probe != 0)) begin
      $fatal(1, "%s: %s, yet the summary's max_baseline_dev is %s", ref_path,
             ref_probe != 0 ? "present" : "missing", model.text("max_baseline_dev"));
    end
    if (model_has_deviation) begin
      ref_lines = new();
      ref_lines.load(ref_path);
      meter.set_references(ref_lines.values);
    end
    u_clock.expect_cycles(vectors.cycles.size());
    // The cycles whose rst_n low is a pulse inside the cycle, each between two with rst_n high.
    cycle_list(sum_path, "rst_pulses", model.text("rst_pulses"), pulse_cycles);
    foreach (pulse_cycles[cycle]) begin
      if (cycle == 0 || cycle + 1 >= vectors.cycles.size() || vectors.cycles[cycle].rst_n != 0
          || vectors.cycles[cycle-1].rst_n != 1 || vectors.cycles[cycle+1].rst_n != 1) begin
        $fatal(1, "%s: the reset pulse of cycle %0d is not a low rst_n between two high ones",
               vec_path, cycle);
      end
    end

    driver.power_on();
    foreach (vectors.cycles[cycle]) begin
      @(posedge clk);
      if (pulse_cycles.exists(cycle)) begin
        // rst_n low between the edges of this cycle; every output 0 one skew after it fell.
        driver.drive_pulse(vectors.cycles[cycle], DriveSkew, ClkHalf, ResetPulseDelay);
        #(SampleSkew);
        board.compare_in_pulse(cycle, vectors.line_numbers[cycle], monitor.sample());
        #(ResetPulseWidth - SampleSkew);
        driver.end_pulse();
        #(ClkHalf - SampleSkew - ResetPulseDelay - ResetPulseWidth);
        meter.reset_pulse();
      end else begin
        driver.drive(vectors.cycles[cycle], DriveSkew, ClkHalf);
        #(ClkHalf - SampleSkew);
      end
      observed = monitor.sample();
      board.compare(cycle, vectors.line_numbers[cycle], vectors.cycles[cycle], observed);
      meter.observe(cycle, observed);
    end
    meter.finish();

    // The recovery, from the design's outputs, reported whatever the comparison gave.
    failed = 1'b0;
    recovery_text = "none";
    settled_text = "none";
    largest_text = "none";
    excluded_text = "none";
    if (has_recovery) begin
      settled_text = meter.recovery_settled < 0 ? "none" : $sformatf("%0d", meter.recovery_settled);
      recovery_text = meter.recovery_settled < 0 ? "the last output not restored within the band" :
          {"every output outside the trigger spans restored within the band from pins cycle ",
           settled_text, " on"};
      recovery_text = $sformatf(
          "from pins cycle %0d (the Shut limit's bound), band %0d LSB: %0d samples %s, %0d %s",
          recover_from,
          recover_band,
          meter.recovery_count,
          $sformatf(
              "outside the trigger spans (%0d in them left out)", meter.recovery_excluded
          ),
          meter.recovery_restored,
          $sformatf(
              "restored, %0d within the band, %0d admitted, largest abs(out_data) %0d LSB; %s",
              meter.recovery_within,
              meter.recovery_admitted,
              meter.recovery_largest,
              recovery_text
          )
      );
      largest_text = $sformatf("%0d", meter.recovery_largest);
      excluded_text = $sformatf("%0d", meter.recovery_excluded);
      $display("RECOVERY baseline-top/%s: %s", case_name, recovery_text);
      if (meter.recovery_count == 0) begin
        $display(
            "FAIL baseline-top/%s: recovery: no output sample from the bound on outside the %s",
            case_name, "trigger spans");
        failed = 1'b1;
      end else if (!meter.recovered()) begin
        $display(
            "FAIL baseline-top/%s: recovery: %0d of %0d output samples from pins cycle %0d %s",
            case_name, meter.recovery_count - meter.recovery_restored, meter.recovery_count,
            recover_from,
            $sformatf(
                "outside the trigger spans not restored, %0d beyond %0d LSB (the first miss of %s",
                meter.recovery_count - meter.recovery_within, recover_band,
                $sformatf("pins cycle %0d), %0d admitted", meter.recovery_first_miss,
                          meter.recovery_admitted)));
        failed = 1'b1;
      end
    end
    if (board.mismatches != 0) begin
      $display("FAIL baseline-top/%s: %0d mismatching fields in %0d of %0d cycles", case_name,
               board.mismatches, board.mismatch_cycles, board.checked_cycles);
      failed = 1'b1;
    end
    if (meter.errors != 0) begin
      $display("FAIL baseline-top/%s: %0d errors in the pin-level checks and figures", case_name,
               meter.errors);
      failed = 1'b1;
    end
    failed |= count_differs(case_name, "cycles", vectors.cycles.size(), model.number("cycles"));
    failed |= count_differs(case_name, "out_valid samples", meter.outputs, model.number("samples"));
    failed |= count_differs(
        case_name, "admitted samples", meter.admitted, model.number("admitted")
    );
    failed |= count_differs(
        case_name, "restored samples", meter.restored, model.number("restored")
    );
    failed |= count_differs(
        case_name, "saturated samples", meter.saturated, model.number("saturated")
    );
    failed |= count_differs(
        case_name, "out_trig samples", meter.out_trigs, model.number("out_trig")
    );
    failed |= count_differs(case_name, "valid samples", meter.samples, model.number("inputs"));
    failed |= count_differs(case_name, "captures", meter.captures, model.number("captures"));
    failed |= count_differs(case_name, "clamping captures", meter.clamps, model.number("clamps"));
    failed |= count_differs(
        case_name, "shut limit restarts", meter.restarts, model.number("restarts")
    );
    failed |= count_differs(case_name, "triggers", meter.triggers, model.number("triggers"));
    failed |= count_differs(
        case_name, "triggers without a sample", meter.gap_triggers, model.number("trig_in_gap")
    );
    failed |= count_differs(
        case_name, "samples dropped in flight", meter.dropped, model.number("dropped")
    );
    failed |= count_differs(
        case_name, "samples in a flush clock", meter.discarded, model.number("discarded")
    );
    failed |= count_differs(
        case_name, "samples cut by a reset or the end", meter.cut, model.number("cut")
    );
    failed |= count_differs(
        case_name, "samples not registered", meter.in_reset, model.number("in_reset")
    );
    // Every registered sample is output, dropped by a flush or cut by a reset or the end.
    if (meter.taken != meter.outputs + meter.dropped + meter.cut) begin
      $display("FAIL baseline-top/%s: %0d samples taken, %0d out, %0d dropped, %0d cut", case_name,
               meter.taken, meter.outputs, meter.dropped, meter.cut);
      failed = 1'b1;
    end
    latency_text = meter.latency_count == 0 ? "none" :
        $sformatf("%0d..%0d", meter.extra_min, meter.extra_max);
    guard_text = meter.latency_count == 0 ? "none" :
        $sformatf("%0d..%0d", meter.guard_min, meter.guard_max);
    if (meter.latency_count != 0) begin
      failed |= range_differs(case_name, "latency beyond G", latency_text, model.text("latency"));
      failed |= range_differs(
          case_name, "G of the output samples", guard_text, model.text("guard")
      );
      if (meter.extra_min != LATENCY_EXTRA || meter.extra_max != LATENCY_EXTRA) begin
        $display("FAIL baseline-top/%s: latency G + %s clocks, the specification G + %0d",
                 case_name, latency_text, LATENCY_EXTRA);
        failed = 1'b1;
      end
    end
    deviation = 0.0;
    deviation_text = "none";
    if (model_has_deviation) begin
      deviation = real'(meter.deviation_max) / real'(longint'(1) << AVG_LOG2_MAX);
      deviation_text = $sformatf("%.4f", deviation);
      if (meter.deviation_count == 0) begin
        $display("FAIL baseline-top/%s: no restored sample to measure the deviation on", case_name);
        failed = 1'b1;
      end
      if (deviation - model_deviation > DeviationAgreement
          || model_deviation - deviation > DeviationAgreement) begin
        $display("FAIL baseline-top/%s: largest baseline deviation %.4f LSB, the model's %s",
                 case_name, deviation, model.text("max_baseline_dev"));
        failed = 1'b1;
      end
    end
    if (failed) begin
      if (!checkers_only) $fatal(1, "baseline-top/%s failed", case_name);
      $fatal(1, "FAIL baseline-top/%s: no assertion fired (checkers only); the comparison failed",
             case_name);
    end
    if (checkers_only) begin
      $fatal(1, "FAIL baseline-top/%s: no assertion fired (checkers only), nothing differed",
             case_name);
    end

    summary = $sformatf(
        "%0d cycles compared%s; %0d of %0d samples out (%0d dropped by a flush, %0d cut), %s",
        board.checked_cycles,
        pulse_cycles.size() == 0 ? "" : $sformatf(
            " (%0d reset pulses between two edges, every output 0 within each)", pulse_cycles.size()
        ),
        meter.outputs,
        meter.taken,
        meter.dropped,
        meter.cut,
        $sformatf(
            "longest run %0d clocks; latency G + %s (G %s) over %0d; %0d admitted, %0d %s",
            meter.run_longest,
            latency_text,
            guard_text,
            meter.latency_count,
            meter.admitted,
            meter.restored,
            $sformatf(
                "restored, %0d saturated", meter.saturated
            )
        )
    );
    if (has_recovery) summary = {summary, "; recovery ", recovery_text};
    if (model_has_deviation) begin
      summary = {
        summary,
        $sformatf(
            "; largest baseline deviation %s LSB over %0d restored samples (model %s)",
            deviation_text,
            meter.deviation_count,
            model.text(
                "max_baseline_dev"
            )
        )
      };
    end
    $display("PASS baseline-top/%s: %s", case_name, summary);
    bound_text = model.text("recover_from");
    figures = $sformatf(
        "case=%s cycles=%0d taken=%0d outputs=%0d dropped=%0d cut=%0d run=%0d",
        case_name,
        board.checked_cycles,
        meter.taken,
        meter.outputs,
        meter.dropped,
        meter.cut,
        meter.run_longest
    );
    figures = {
      figures,
      $sformatf(
          " latency_count=%0d extra_min=%0d extra_max=%0d guard_min=%0d guard_max=%0d",
          meter.latency_count,
          meter.extra_min,
          meter.extra_max,
          meter.guard_min,
          meter.guard_max
      )
    };
    figures = {
      figures,
      $sformatf(" deviation=%s model_deviation=%s", deviation_text, model.text("max_baseline_dev"))
    };
    figures = {
      figures,
      $sformatf(
          " recover_from=%s settled=%s largest=%s excluded=%s",
          bound_text,
          settled_text,
          largest_text,
          excluded_text
      )
    };
    $display("FIGURES %s", figures);
    $finish;
  end

endmodule
