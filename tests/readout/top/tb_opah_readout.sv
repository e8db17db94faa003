// tb_opah_readout: top-level bench of opah_readout. Plays one case's per-cycle pin vectors from the
// reference model, compares every output every cycle, and measures the specification's targets:
// every input sample accounted for, the readout rate, the trigger-to-header latency and the event
// counts, each against the model's summary of the case.
module tb_opah_readout #(
    parameter int DATA_W      = opah_readout_pkg::DATA_W_DEFAULT,
    parameter int BUF_SAMPLES = opah_readout_pkg::BUF_SAMPLES_DEFAULT,
    parameter int PRE_MAX     = opah_readout_pkg::PRE_MAX_DEFAULT,
    parameter int POST_MAX    = opah_readout_pkg::POST_MAX_DEFAULT,
    parameter int MAX_EVENT   = opah_readout_pkg::MAX_EVENT_DEFAULT,
    parameter int DESC_DEPTH  = opah_readout_pkg::DESC_DEPTH_DEFAULT,
    parameter int COUNT_W     = opah_readout_pkg::COUNT_W_DEFAULT,
    parameter int TIME_W      = opah_readout_pkg::TIME_W_DEFAULT
);
  import tb_text_pkg::*;
  import tb_vector_pkg::*;
  import tb_opah_readout_pkg::*;

  localparam int SETTING_W = opah_readout_pkg::setting_w(MAX_EVENT);
  // The specification's latency from a trigger's sample to its header: POST + 4 clocks.
  localparam int LATENCY_OFFSET = 4;

  logic clk;
  tb_opah_readout_if #(
      .DATA_W   (DATA_W),
      .SETTING_W(SETTING_W),
      .COUNT_W  (COUNT_W)
  ) pins (
      .clk(clk)
  );

  opah_readout #(
      .DATA_W     (DATA_W),
      .BUF_SAMPLES(BUF_SAMPLES),
      .PRE_MAX    (PRE_MAX),
      .POST_MAX   (POST_MAX),
      .MAX_EVENT  (MAX_EVENT),
      .DESC_DEPTH (DESC_DEPTH),
      .COUNT_W    (COUNT_W),
      .TIME_W     (TIME_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (pins.rst_n),
      .in_data       (pins.in_data),
      .in_valid      (pins.in_valid),
      .in_trig       (pins.in_trig),
      .flush         (pins.flush),
      .status_clear  (pins.status_clear),
      .time_clear    (pins.time_clear),
      .window_pre    (pins.window_pre),
      .window_post   (pins.window_post),
      .out_data      (pins.out_data),
      .out_valid     (pins.out_valid),
      .out_ready     (pins.out_ready),
      .out_last      (pins.out_last),
      .overflow      (pins.overflow),
      .config_error  (pins.config_error),
      .trig_orphan   (pins.trig_orphan),
      .events_stored (pins.events_stored),
      .events_dropped(pins.events_dropped)
  );

  // The clock, the power-on pulse on u_dut's synchronized reset and the cycle watchdog.
  tb_bench_clock u_clock (.clk(clk));

  // The block's write-side decisions, read by name for the sample accounting only.
  function automatic probe_t probe_sample();
    probe_t probe;
    probe.running  = u_dut.reset_all_rst_n;
    probe.write    = u_dut.writer_window_write_s1;
    probe.lost     = u_dut.u_writer.writer_sample_lost;
    probe.flush_s1 = u_dut.input_all_flush_s1;
    probe.drop     = u_dut.window_status_drop_s1;
    probe.push     = u_dut.window_fifo_push_s1;
    return probe;
  endfunction

  // One figure against the model's; a difference is a failure.
  function automatic bit figure_differs(string case_name, string name, int unsigned measured,
                                        int unsigned expected);
    if (measured == expected) return 1'b0;
    $display("FAIL readout-top/%s: %s %0d, the model's %0d", case_name, name, measured, expected);
    return 1'b1;
  endfunction

  initial begin
    string vec_path;
    string sum_path;
    string case_name;
    int unsigned print_limit;
    bit failed;
    string summary;
    params_t params;
    vector_file vectors;
    summary_file model;
    pin_driver #(
        .DATA_W   (DATA_W),
        .SETTING_W(SETTING_W),
        .COUNT_W  (COUNT_W)
    ) driver;
    pin_monitor #(
        .DATA_W   (DATA_W),
        .SETTING_W(SETTING_W),
        .COUNT_W  (COUNT_W)
    ) monitor;
    scoreboard board;
    target_meter meter;
    pin_vector_t observed;
    int unsigned pulses_driven;

    vec_path = required_plusarg("vec", "<case>.vec");
    sum_path = required_plusarg("sum", "<case>.sum");
    case_name = required_plusarg("case", "<name>");
    print_limit = plusarg_count("max_print", PRINT_LIMIT_DEFAULT);

    params = '{
        data_w: DATA_W,
        buf_samples: BUF_SAMPLES,
        pre_max: PRE_MAX,
        post_max: POST_MAX,
        max_event: MAX_EVENT,
        desc_depth: DESC_DEPTH,
        count_w: COUNT_W,
        time_w: TIME_W,
        setting_w: SETTING_W
    };
    vectors = new();
    vectors.load(vec_path, params);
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
      meter.observe(cycle, observed, probe_sample());
    end
    meter.finish();

    failed = 1'b0;
    if (board.mismatches != 0) begin
      $display("FAIL readout-top/%s: %0d mismatching fields in %0d of %0d cycles", case_name,
               board.mismatches, board.mismatch_cycles, board.checked_cycles);
      failed = 1'b1;
    end
    if (meter.errors != 0) begin
      $display("FAIL readout-top/%s: %0d errors in the stream or the accounting", case_name,
               meter.errors);
      failed = 1'b1;
    end
    // Input never refused: every valid sample written, lost to a full ring or flushed, or on the
    // pins while the block did not register its inputs, or registered and cut by a reset, as the
    // model counts them; and the classes add up to the samples.
    if (meter.written + meter.lost + meter.flushed + meter.unregistered + meter.cut
        != meter.samples) begin
      $display("FAIL readout-top/%s: %0d valid samples, %0d accounted for", case_name,
               meter.samples,
               meter.written + meter.lost + meter.flushed + meter.unregistered + meter.cut);
      failed = 1'b1;
    end
    failed |= figure_differs(case_name, "valid samples", meter.samples, model.number("samples"));
    failed |= figure_differs(case_name, "written", meter.written, model.number("written"));
    failed |= figure_differs(case_name, "lost", meter.lost, model.number("lost"));
    failed |= figure_differs(case_name, "flushed", meter.flushed, model.number("flushed"));
    failed |= figure_differs(
        case_name, "samples in reset", meter.unregistered, model.number("in_reset")
    );
    failed |= figure_differs(
        case_name, "samples cut by reset", meter.cut, model.number("cut_by_reset")
    );
    failed |= figure_differs(case_name, "events read", meter.events_read, model.number("read"));
    failed |= figure_differs(case_name, "words", meter.words, model.number("words"));
    failed |= figure_differs(case_name, "dropped events", meter.dropped, model.number("dropped"));
    failed |= figure_differs(case_name, "stored events", meter.stored, model.number("stored"));
    failed |= figure_differs(case_name, "reset pulses seen", meter.reset_pulses, pulses_driven);
    if (meter.latency_count != 0 && (meter.latency_offset_min != LATENCY_OFFSET
                                     || meter.latency_offset_max != LATENCY_OFFSET)) begin
      $display("FAIL readout-top/%s: latency POST + %0d..%0d clocks, the specification POST + %0d",
               case_name, meter.latency_offset_min, meter.latency_offset_max, LATENCY_OFFSET);
      failed = 1'b1;
    end
    if (failed) $fatal(1, "readout-top/%s failed", case_name);

    summary = $sformatf(
        "%0d cycles compared; samples %0d = written %0d + lost %0d + flushed %0d + %s",
        board.checked_cycles,
        meter.samples,
        meter.written,
        meter.lost,
        meter.flushed,
        $sformatf(
            "in reset %0d + cut by reset %0d", meter.unregistered, meter.cut
        )
    );
    summary = {
      summary,
      $sformatf(
          "; events read %0d, words %0d, stored %0d, dropped %0d (each as the model)",
          meter.events_read,
          meter.words,
          meter.stored,
          meter.dropped
      )
    };
    if (pulses_driven != 0) begin
      summary = {summary, $sformatf("; %0d reset pulses between edges", pulses_driven)};
    end
    if (meter.latency_count != 0) begin
      summary = {
        summary,
        $sformatf(
            "; latency %0d..%0d clocks = POST + %0d..%0d over %0d isolated triggers (model %s)",
            meter.latency_min,
            meter.latency_max,
            meter.latency_offset_min,
            meter.latency_offset_max,
            meter.latency_count,
            model.text(
                "latency_events"
            )
        )
      };
    end
    if (meter.rate_clocks != 0) begin
      summary = {
        summary,
        $sformatf(
            "; %0d sample words (%0d samples) in %0d clocks over %0d events read with out_ready high",
            meter.rate_words,
            meter.rate_samples,
            meter.rate_clocks,
            meter.rate_events
        )
      };
    end
    $display("PASS readout-top/%s: %s", case_name, summary);
    $display(
        "FIGURES case=%s rate_words=%0d rate_samples=%0d rate_clocks=%0d even_samples=%0d %s",
        case_name, meter.rate_words, meter.rate_samples, meter.rate_clocks, meter.rate_even_samples,
        $sformatf("even_clocks=%0d latency_count=%0d latency_min=%0d latency_max=%0d %s",
                  meter.rate_even_clocks, meter.latency_count, meter.latency_min, meter.latency_max,
                  $sformatf("offset_min=%0d offset_max=%0d read=%0d words=%0d dropped=%0d",
                            meter.latency_offset_min, meter.latency_offset_max, meter.events_read,
                            meter.words, meter.dropped)));
    $finish;
  end

endmodule
