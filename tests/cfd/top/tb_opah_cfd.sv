// tb_opah_cfd: top-level bench of opah_cfd. Plays one case's per-cycle pin vectors from the
// reference model, compares every output every cycle, and measures the specification's targets:
// every sample judged one a clock, the cfd_trig and time event latencies, the fine time against the
// float64 interpolation of the samples on the pins, the walk, and the event and miss counts, each
// against the model's summary of the case. With +checkers_only a mismatch or missed target is
// counted instead of fatal, so a planted fault shows whether the bound checkers alone catch it;
// such a run never ends in PASS.
module tb_opah_cfd #(
    parameter int DATA_W     = opah_cfd_pkg::DATA_W_DEFAULT,
    parameter int DELAY_MAX  = opah_cfd_pkg::DELAY_MAX_DEFAULT,
    parameter int FRACTION_W = opah_cfd_pkg::FRACTION_W_DEFAULT,
    parameter int FINE_W     = opah_cfd_pkg::FINE_W_DEFAULT,
    parameter int WINDOW_MAX = opah_cfd_pkg::WINDOW_MAX_DEFAULT,
    parameter int MISSED_W   = opah_cfd_pkg::MISSED_W_DEFAULT,
    parameter int TIME_W     = opah_cfd_pkg::TIME_W_DEFAULT
);
  import tb_text_pkg::*;
  import tb_vector_pkg::*;
  import tb_opah_cfd_pkg::*;

  localparam int DELAY_PIN_W = opah_cfd_pkg::pin_w(DELAY_MAX);
  localparam int WINDOW_PIN_W = opah_cfd_pkg::pin_w(WINDOW_MAX);
  // The specification's latencies: crossing sample on the pins to cfd_trig (at most 3, the design
  // 3) and cfd_trig to time_valid (FINE_W).
  localparam int TRIG_LATENCY = opah_cfd_pkg::TRIG_LATENCY;
  localparam int TRIG_LATENCY_LIMIT = 3;
  localparam int TIME_LATENCY = opah_cfd_pkg::time_latency(FINE_W);
  // Within 1 LSB of the float64 interpolation; the bench's float64 reference and the model's agree
  // to far better than this.
  localparam real FineErrorLimit = 1.0;
  localparam real ReferenceAgreement = 1.0e-6;

  logic clk;
  tb_opah_cfd_if #(
      .DATA_W      (DATA_W),
      .DELAY_PIN_W (DELAY_PIN_W),
      .FRACTION_W  (FRACTION_W),
      .FINE_W      (FINE_W),
      .WINDOW_PIN_W(WINDOW_PIN_W),
      .MISSED_W    (MISSED_W),
      .TIME_W      (TIME_W)
  ) pins (
      .clk(clk)
  );

  opah_cfd #(
      .DATA_W    (DATA_W),
      .DELAY_MAX (DELAY_MAX),
      .FRACTION_W(FRACTION_W),
      .FINE_W    (FINE_W),
      .WINDOW_MAX(WINDOW_MAX),
      .MISSED_W  (MISSED_W),
      .TIME_W    (TIME_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (pins.rst_n),
      .in_data       (pins.in_data),
      .in_valid      (pins.in_valid),
      .flush         (pins.flush),
      .status_clear  (pins.status_clear),
      .time_clear    (pins.time_clear),
      .cfd_delay     (pins.cfd_delay),
      .cfd_fraction  (pins.cfd_fraction),
      .cfd_negative  (pins.cfd_negative),
      .arm_threshold (pins.arm_threshold),
      .arm_hysteresis(pins.arm_hysteresis),
      .cross_window  (pins.cross_window),
      .cfd_trig      (pins.cfd_trig),
      .time_valid    (pins.time_valid),
      .time_coarse   (pins.time_coarse),
      .time_fine     (pins.time_fine),
      .time_gap      (pins.time_gap),
      .cfd_missed    (pins.cfd_missed),
      .missed_count  (pins.missed_count),
      .config_error  (pins.config_error)
  );

  // The clock, the power-on pulse on u_dut's synchronized reset and the cycle watchdog.
  tb_bench_clock u_clock (.clk(clk));

  // The block's s2 slot and its missed decision, read by name for the throughput check and the
  // miss count only.
  function automatic probe_t probe_slot();
    probe_t probe;
    probe.running = u_dut.reset_all_rst_n;
    probe.judged  = u_dut.input_all_slot_s2.valid && !u_dut.input_all_slot_s2.flush;
    probe.missed  = u_dut.arming_status_missed_s2;
    return probe;
  endfunction

  // One figure against the model's; a difference is a failure.
  function automatic bit figure_differs(string case_name, string name, int unsigned measured,
                                        int unsigned expected);
    if (measured == expected) return 1'b0;
    $display("FAIL cfd-top/%s: %s %0d, the model's %0d", case_name, name, measured, expected);
    return 1'b1;
  endfunction

  initial begin
    string vec_path;
    string sum_path;
    string ref_path;
    string case_name;
    int unsigned print_limit;
    bit checkers_only;
    bit failed;
    bit has_walk;
    bit model_has_walk;
    real walk_spread;
    real jitter_rms;
    real jitter_pp;
    real model_walk;
    string summary;
    string walk_text;
    params_t params;
    vector_file vectors;
    summary_file model;
    ref_file references;
    pin_driver #(
        .DATA_W      (DATA_W),
        .DELAY_PIN_W (DELAY_PIN_W),
        .FRACTION_W  (FRACTION_W),
        .FINE_W      (FINE_W),
        .WINDOW_PIN_W(WINDOW_PIN_W),
        .MISSED_W    (MISSED_W),
        .TIME_W      (TIME_W)
    ) driver;
    pin_monitor #(
        .DATA_W      (DATA_W),
        .DELAY_PIN_W (DELAY_PIN_W),
        .FRACTION_W  (FRACTION_W),
        .FINE_W      (FINE_W),
        .WINDOW_PIN_W(WINDOW_PIN_W),
        .MISSED_W    (MISSED_W),
        .TIME_W      (TIME_W)
    ) monitor;
    scoreboard board;
    target_meter meter;
    pin_vector_t observed;
    bit pulse_cycles[int unsigned];

    vec_path = required_plusarg("vec", "<case>.vec");
    sum_path = required_plusarg("sum", "<case>.sum");
    ref_path = required_plusarg("ref", "<case>.ref");
    case_name = required_plusarg("case", "<name>");
    print_limit = plusarg_count("max_print", PRINT_LIMIT_DEFAULT);
    checkers_only = $test$plusargs("checkers_only");

    params = '{
        data_w: DATA_W,
        delay_max: DELAY_MAX,
        fraction_w: FRACTION_W,
        fine_w: FINE_W,
        window_max: WINDOW_MAX,
        missed_w: MISSED_W,
        time_w: TIME_W,
        delay_pin_w: DELAY_PIN_W,
        window_pin_w: WINDOW_PIN_W
    };
    vectors = new();
    vectors.load(vec_path, params);
    model = new();
    model.load(sum_path, case_name);
    references = new();
    references.load(ref_path, params);
    driver  = new(pins);
    monitor = new(pins);
    board   = new(print_limit);
    meter   = new(params, print_limit, references.events);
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
      meter.observe(cycle, observed, probe_slot());
    end
    meter.finish(vectors.cycles.size());

    failed = 1'b0;
    if (board.mismatches != 0) begin
      $display("FAIL cfd-top/%s: %0d mismatching fields in %0d of %0d cycles", case_name,
               board.mismatches, board.mismatch_cycles, board.checked_cycles);
      failed = 1'b1;
    end
    if (meter.errors != 0) begin
      $display("FAIL cfd-top/%s: %0d errors in the measurements", case_name, meter.errors);
      failed = 1'b1;
    end
    failed |= figure_differs(case_name, "valid samples", meter.samples, model.number("samples"));
    failed |= figure_differs(case_name, "samples judged", meter.judged, model.number("judged"));
    failed |= figure_differs(case_name, "cfd_trig pulses", meter.trigs, model.number("trigs"));
    failed |= figure_differs(case_name, "time events", meter.events, model.number("events"));
    failed |= figure_differs(case_name, "misses", meter.misses, model.number("misses"));
    failed |= figure_differs(
        case_name, "cfd_trig cut by reset", meter.trigs_cut, model.number("events_lost")
    );
    if (meter.measured != meter.events) begin
      $display("FAIL cfd-top/%s: %0d of %0d time events measured", case_name, meter.measured,
               meter.events);
      failed = 1'b1;
    end
    if (meter.measured != 0) begin
      if (meter.trig_latency_min != TRIG_LATENCY || meter.trig_latency_max != TRIG_LATENCY
          || meter.trig_latency_max > TRIG_LATENCY_LIMIT) begin
        $display("FAIL cfd-top/%s: cfd_trig latency %0d..%0d clocks, the specification %0d fixed",
                 case_name, meter.trig_latency_min, meter.trig_latency_max, TRIG_LATENCY);
        failed = 1'b1;
      end
      if (meter.time_latency_min != TIME_LATENCY || meter.time_latency_max != TIME_LATENCY) begin
        $display("FAIL cfd-top/%s: time event latency %0d..%0d clocks, the specification %0d",
                 case_name, meter.time_latency_min, meter.time_latency_max, TIME_LATENCY);
        failed = 1'b1;
      end
      if (meter.error_abs_max > FineErrorLimit) begin
        $display("FAIL cfd-top/%s: |time_fine - float64 interpolation| up to %.6f LSB, target %.1f",
                 case_name, meter.error_abs_max, FineErrorLimit);
        failed = 1'b1;
      end
      if (meter.reference_diff_max > ReferenceAgreement) begin
        $display(
            "FAIL cfd-top/%s: the bench's float64 interpolation differs from the model's by %g",
            case_name, meter.reference_diff_max);
        failed = 1'b1;
      end
    end
    // The walk, on the design's own outputs and the case's true starts.
    has_walk = meter.walk(walk_spread, jitter_rms, jitter_pp);
    model_has_walk = model.real_number("walk", model_walk);
    if (has_walk != model_has_walk) begin
      $display("FAIL cfd-top/%s: walk measured %0b, in the model's summary %0b", case_name,
               has_walk, model_has_walk);
      failed = 1'b1;
    end
    if (has_walk) begin
      failed |=
          figure_differs(case_name, "walk pulses", meter.walk_pulses, model.number("walk_pulses"));
    end
    if (failed) begin
      if (!checkers_only) $fatal(1, "cfd-top/%s failed", case_name);
      $fatal(1, "FAIL cfd-top/%s: no assertion fired (checkers only); the comparison failed",
             case_name);
    end
    if (checkers_only) begin
      $fatal(1, "FAIL cfd-top/%s: no assertion fired (checkers only), nothing differed", case_name);
    end

    summary = $sformatf(
        "%0d cycles compared%s; %0d samples judged one a clock (longest run %0d clocks); %s",
        board.checked_cycles,
        pulse_cycles.size() == 0 ? "" : $sformatf(
            " (%0d reset pulses between two edges, every output 0 within each)", pulse_cycles.size()
        ),
        meter.judged,
        meter.judged_run_max,
        $sformatf(
            "cfd_trig %0d, time events %0d, misses %0d (each as the model)",
            meter.trigs,
            meter.events,
            meter.misses
        )
    );
    if (meter.measured != 0) begin
      summary = {
        summary,
        $sformatf(
            "; cfd_trig latency %0d..%0d, time event latency %0d..%0d clocks; %s",
            meter.trig_latency_min,
            meter.trig_latency_max,
            meter.time_latency_min,
            meter.time_latency_max,
            $sformatf(
                "time_fine - float64 interpolation %.6f..%.6f LSB (model's reference within %.1e)",
                meter.error_min,
                meter.error_max,
                meter.reference_diff_max
            )
        )
      };
    end
    walk_text = "none";
    if (has_walk) begin
      walk_text = $sformatf("%.6f", walk_spread);
      summary = {
        summary,
        $sformatf(
            "; walk %.6f sample over %0d pulses (model %.6f), jitter %.6f rms, %.6f p-p",
            walk_spread,
            meter.walk_pulses,
            model_walk,
            jitter_rms,
            jitter_pp
        )
      };
    end
    $display("PASS cfd-top/%s: %s", case_name, summary);
    $display("FIGURES case=%s judged=%0d run=%0d trigs=%0d events=%0d misses=%0d measured=%0d %s",
             case_name, meter.judged, meter.judged_run_max, meter.trigs, meter.events,
             meter.misses, meter.measured,
             $sformatf(
                 "trig_min=%0d trig_max=%0d time_min=%0d time_max=%0d err_min=%.6f err_max=%.6f %s",
                 meter.trig_latency_min, meter.trig_latency_max, meter.time_latency_min,
                 meter.time_latency_max, meter.error_min, meter.error_max,
                 $sformatf("err_abs=%.6f ref_diff=%.3e closest=%0d walk=%s jitter_rms=%.6f",
                           meter.error_abs_max, meter.reference_diff_max, meter.closest, walk_text,
                           jitter_rms)));
    $finish;
  end

endmodule
