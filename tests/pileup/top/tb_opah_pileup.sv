// tb_opah_pileup: top-level bench of opah_pileup. Plays one case's per-cycle pin vectors from the
// reference model, compares every output every cycle, rebuilds the specification's rules from the
// input pins to check every decision, its latency (POST + 4), its stamp and the counters, pairs the
// decisions with the model's trigger list, and prints the accepted fraction. With +checkers_only a
// mismatch is counted instead of fatal, so a planted fault shows whether the bound checkers alone
// catch it; such a run never ends in PASS.
module tb_opah_pileup #(
    parameter int WINDOW_MAX  = opah_pileup_pkg::WINDOW_MAX_DEFAULT,
    parameter int HOLDOFF_MAX = opah_pileup_pkg::HOLDOFF_MAX_DEFAULT,
    parameter int COUNT_W     = opah_pileup_pkg::COUNT_W_DEFAULT,
    parameter int TIME_W      = opah_pileup_pkg::TIME_W_DEFAULT
);
  import tb_text_pkg::*;
  import tb_vector_pkg::*;
  import tb_opah_pileup_pkg::*;

  localparam int WINDOW_PIN_W = opah_pileup_pkg::pin_w(WINDOW_MAX);
  localparam int HOLDOFF_PIN_W = opah_pileup_pkg::pin_w(HOLDOFF_MAX);
  // The specification's constant L: a decision is on the pins POST + 4 clocks after its trigger.
  localparam int DECISION_LAT = 4;

  logic clk;
  tb_opah_pileup_if #(
      .WINDOW_PIN_W (WINDOW_PIN_W),
      .HOLDOFF_PIN_W(HOLDOFF_PIN_W),
      .COUNT_W      (COUNT_W),
      .TIME_W       (TIME_W)
  ) pins (
      .clk(clk)
  );

  opah_pileup #(
      .WINDOW_MAX (WINDOW_MAX),
      .HOLDOFF_MAX(HOLDOFF_MAX),
      .COUNT_W    (COUNT_W),
      .TIME_W     (TIME_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (pins.rst_n),
      .in_trig        (pins.in_trig),
      .veto           (pins.veto),
      .flush          (pins.flush),
      .status_clear   (pins.status_clear),
      .counters_clear (pins.counters_clear),
      .time_clear     (pins.time_clear),
      .pre_window     (pins.pre_window),
      .post_window    (pins.post_window),
      .veto_holdoff   (pins.veto_holdoff),
      .decision_valid (pins.decision_valid),
      .decision_pileup(pins.decision_pileup),
      .decision_vetoed(pins.decision_vetoed),
      .decision_stamp (pins.decision_stamp),
      .real_time      (pins.real_time),
      .live_time      (pins.live_time),
      .trig_count     (pins.trig_count),
      .accepted_count (pins.accepted_count),
      .pileup_count   (pins.pileup_count),
      .vetoed_count   (pins.vetoed_count),
      .config_error   (pins.config_error)
  );

  // The clock, the power-on pulse on u_dut's synchronized reset and the cycle watchdog.
  tb_bench_clock u_clock (.clk(clk));

  // One figure against the model's; a difference is a failure.
  function automatic bit figure_differs(string case_name, string name, int unsigned measured,
                                        int unsigned expected);
    if (measured == expected) return 1'b0;
    $display("FAIL pileup-top/%s: %s %0d, the model's %0d", case_name, name, measured, expected);
    return 1'b1;
  endfunction

  initial begin
    string vec_path;
    string sum_path;
    string trig_path;
    string case_name;
    int unsigned print_limit;
    bit checkers_only;
    bit failed;
    bit cycle_ok;
    int unsigned pins_decisions;
    int unsigned pins_accepted;
    int unsigned pins_vetoed;
    string fraction_text;
    string model_fraction;
    string model_theory;
    string model_p;
    string live_text;
    string model_live;
    string theory_text;
    string summary;
    real p;
    real windows;
    real theory;
    real theory_tolerance;
    real model_theory_value;
    params_t params;
    vector_file vectors;
    summary_file model;
    trig_file trig_list;
    pin_driver #(
        .WINDOW_PIN_W (WINDOW_PIN_W),
        .HOLDOFF_PIN_W(HOLDOFF_PIN_W),
        .COUNT_W      (COUNT_W),
        .TIME_W       (TIME_W)
    ) driver;
    pin_monitor #(
        .WINDOW_PIN_W (WINDOW_PIN_W),
        .HOLDOFF_PIN_W(HOLDOFF_PIN_W),
        .COUNT_W      (COUNT_W),
        .TIME_W       (TIME_W)
    ) monitor;
    scoreboard board;
    target_meter meter;
    pin_vector_t observed;
    bit pulse_cycles[int unsigned];

    vec_path = required_plusarg("vec", "<case>.vec");
    sum_path = required_plusarg("sum", "<case>.sum");
    trig_path = required_plusarg("trig", "<case>.trig");
    case_name = required_plusarg("case", "<name>");
    print_limit = plusarg_count("max_print", PRINT_LIMIT_DEFAULT);
    checkers_only = $test$plusargs("checkers_only");

    params = '{
        window_max: WINDOW_MAX,
        holdoff_max: HOLDOFF_MAX,
        count_w: COUNT_W,
        time_w: TIME_W,
        window_pin_w: WINDOW_PIN_W,
        holdoff_pin_w: HOLDOFF_PIN_W,
        decision_lat: DECISION_LAT
    };
    vectors = new();
    vectors.load(vec_path, params);
    model = new();
    model.load(sum_path, case_name);
    trig_list = new();
    trig_list.load(trig_path, params);
    driver  = new(pins);
    monitor = new(pins);
    board   = new(print_limit);
    meter   = new(params, print_limit, trig_list.triggers);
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

    pins_decisions = 0;
    pins_accepted = 0;
    pins_vetoed = 0;
    driver.power_on();
    foreach (vectors.cycles[cycle]) begin
      @(posedge clk);
      if (pulse_cycles.exists(cycle)) begin
        // rst_n low between the edges of this cycle; every output 0 one skew after it fell.
        driver.drive_pulse(vectors.cycles[cycle], DriveSkew, ClkHalf, ResetPulseDelay);
        #(SampleSkew);
        cycle_ok = board.compare_in_pulse(cycle, vectors.line_numbers[cycle], monitor.sample());
        if (!cycle_ok && !checkers_only) $fatal(1, "%s", board.first_mismatch);
        #(ResetPulseWidth - SampleSkew);
        driver.end_pulse();
        #(ClkHalf - SampleSkew - ResetPulseDelay - ResetPulseWidth);
        meter.reset_pulse();
      end else begin
        driver.drive(vectors.cycles[cycle], DriveSkew, ClkHalf);
        #(ClkHalf - SampleSkew);
      end
      observed = monitor.sample();
      cycle_ok = board.compare(cycle, vectors.line_numbers[cycle], vectors.cycles[cycle], observed);
      if (!cycle_ok && !checkers_only) $fatal(1, "%s", board.first_mismatch);
      meter.observe(cycle, observed);
      if (meter.errors != 0 && !checkers_only) $fatal(1, "%s", meter.first_error);
      if (observed.decision_valid[0]) begin
        pins_decisions++;
        if (!observed.decision_pileup[0] && !observed.decision_vetoed[0]) pins_accepted++;
        if (observed.decision_vetoed[0]) pins_vetoed++;
      end
    end
    meter.finish(vectors.cycles.size());

    failed = 1'b0;
    if (board.mismatches != 0) begin
      $display("FAIL pileup-top/%s: %0d mismatching fields in %0d of %0d cycles", case_name,
               board.mismatches, board.mismatch_cycles, board.checked_cycles);
      failed = 1'b1;
    end
    if (meter.errors != 0) begin
      $display("FAIL pileup-top/%s: %0d errors against the rules on the pins (first: %s)",
               case_name, meter.errors, meter.first_error);
      failed = 1'b1;
    end
    failed |= figure_differs(case_name, "cycles", vectors.cycles.size(), model.number("cycles"));
    failed |= figure_differs(case_name, "triggers", meter.triggers, model.number("triggers"));
    failed |= figure_differs(case_name, "decided", meter.decided, model.number("decided"));
    failed |= figure_differs(
        case_name, "decisions on the pins", pins_decisions, model.number("decided")
    );
    failed |= figure_differs(case_name, "accepted", meter.accepted, model.number("accepted"));
    failed |= figure_differs(case_name, "piled up", meter.piled, model.number("pileup"));
    failed |= figure_differs(case_name, "vetoed", meter.vetoed, model.number("vetoed"));
    failed |= figure_differs(
        case_name, "dropped by a flush", meter.dropped_flush, model.number("dropped_flush")
    );
    failed |= figure_differs(
        case_name, "dropped by a reset", meter.dropped_reset, model.number("dropped_reset")
    );
    failed |= figure_differs(
        case_name, "live clocks", meter.live_clocks, model.number("live_clocks")
    );
    failed |= figure_differs(
        case_name, "real clocks", meter.real_clocks, model.number("real_clocks")
    );
    if (meter.triggers != meter.decided + meter.dropped_flush + meter.dropped_reset) begin
      $display("FAIL pileup-top/%s: %0d triggers, %0d decided + %0d + %0d dropped", case_name,
               meter.triggers, meter.decided, meter.dropped_flush, meter.dropped_reset);
      failed = 1'b1;
    end
    if (meter.measured != pins_decisions || meter.listed != trig_list.triggers.size()) begin
      $display("FAIL pileup-top/%s: %0d of %0d decisions measured, %0d of %0d listed triggers",
               case_name, meter.measured, pins_decisions, meter.listed, trig_list.triggers.size());
      failed = 1'b1;
    end
    if (meter.measured != 0 &&
        (meter.offset_min != DECISION_LAT || meter.offset_max != DECISION_LAT)) begin
      $display(
          "FAIL pileup-top/%s: decision latency POST + %0d .. POST + %0d, the specification %s",
          case_name, meter.offset_min, meter.offset_max, "POST + 4");
      failed = 1'b1;
    end

    // The accepted fraction on the pins, beside the model's and, for a Poisson train, the
    // expectation (1 - p)^(PRE + POST) of a train without veto at the case's one setting.
    fraction_text = pins_decisions == 0 ? "none" :
        $sformatf("%.4f", real'(pins_accepted) / real'(pins_decisions));
    model_fraction = model.text("accepted_fraction");
    if (fraction_text != model_fraction) begin
      $display("FAIL pileup-top/%s: accepted fraction %s, the model's %s", case_name,
               fraction_text, model_fraction);
      failed = 1'b1;
    end
    // Among the decisions not vetoed, the figure the expectation of a train without veto speaks
    // of.
    live_text = pins_decisions == pins_vetoed ? "none" :
        $sformatf("%.4f", real'(pins_accepted) / real'(pins_decisions - pins_vetoed));
    model_p = model.text("p");
    model_theory = model.text("accepted_fraction_theory");
    theory_text = "none";
    model_live = "none";
    if (model_p != "none") begin
      void'(model.real_number("p", p));
      model_live = model.text("accepted_fraction_live");
      if (live_text != model_live) begin
        $display("FAIL pileup-top/%s: accepted fraction of the decisions not vetoed %s, %s %s",
                 case_name, live_text, "the model's", model_live);
        failed = 1'b1;
      end
      if (meter.captures != 1) begin
        $display("FAIL pileup-top/%s: a Poisson case with %0d captures, the expectation needs one",
                 case_name, meter.captures);
        failed = 1'b1;
      end
      failed |= figure_differs(
          case_name, "PRE of the Poisson train", meter.last_pre, model.number("pre_window")
      );
      failed |= figure_differs(
          case_name, "POST of the Poisson train", meter.last_post, model.number("post_window")
      );
      windows = real'(meter.last_pre + meter.last_post);
      theory = (1.0 - p) ** windows;
      theory_text = $sformatf("%.4f", theory);
      // p is printed to 4 decimals: the expectation here may differ from the model's by that
      // rounding times its slope, plus the rounding of both printed figures.
      void'(model.real_number("accepted_fraction_theory", model_theory_value));
      theory_tolerance = windows * ((1.0 - p) ** (windows - 1.0)) * 0.5e-4 + 1.0e-4;
      if (model_theory_value - theory > theory_tolerance ||
          theory - model_theory_value > theory_tolerance) begin
        $display("FAIL pileup-top/%s: (1 - p)^(PRE + POST) %s here, the model's %s", case_name,
                 theory_text, model_theory);
        failed = 1'b1;
      end
    end

    if (failed) begin
      if (!checkers_only) $fatal(1, "pileup-top/%s failed", case_name);
      $fatal(1, "FAIL pileup-top/%s: no assertion fired (checkers only); the comparison failed",
             case_name);
    end
    if (checkers_only) begin
      $fatal(1, "FAIL pileup-top/%s: no assertion fired (checkers only), nothing differed",
             case_name);
    end

    summary = $sformatf(
        "%0d cycles compared, every output as the model%s; %0d triggers: %0d decided %s",
        board.checked_cycles,
        pulse_cycles.size() == 0 ? "" : $sformatf(
            " (%0d reset pulses between two edges, every output 0 within each)", pulse_cycles.size()
        ),
        meter.triggers,
        meter.decided,
        $sformatf(
            "once each in order (%0d accepted, %0d piled up, %0d vetoed), %0d + %0d dropped %s",
            meter.accepted,
            meter.piled,
            meter.vetoed,
            meter.dropped_flush,
            meter.dropped_reset,
            "by flush + reset, each as the model's trigger list"
        )
    );
    if (meter.measured != 0) begin
      summary = {
        summary,
        $sformatf(
            "; decision latency POST + %0d .. POST + %0d (%0d .. %0d clocks) over %0d decisions",
            meter.offset_min,
            meter.offset_max,
            meter.latency_min,
            meter.latency_max,
            meter.measured
        )
      };
    end
    summary = {
      summary, $sformatf("; accepted fraction %s (model %s", fraction_text, model_fraction)
    };
    if (model_p != "none") begin
      summary = {
        summary,
        $sformatf(
            "; %s of the decisions not vetoed, model %s; (1 - p)^(PRE + POST) %s at p %s",
            live_text,
            model_live,
            theory_text,
            model_p
        )
      };
    end
    summary = {summary, ")"};
    $display("PASS pileup-top/%s: %s", case_name, summary);
    $display("FIGURES case=%s triggers=%0d decided=%0d dropped_flush=%0d dropped_reset=%0d %s",
             case_name, meter.triggers, meter.decided, meter.dropped_flush, meter.dropped_reset,
             $sformatf(
                 "measured=%0d offset_min=%0d offset_max=%0d latency_min=%0d latency_max=%0d %s",
                 meter.measured, meter.offset_min, meter.offset_max, meter.latency_min,
                 meter.latency_max,
                 $sformatf("fraction=%s model_fraction=%s live=%s model_live=%s theory=%s p=%s",
                           fraction_text, model_fraction, live_text, model_live, theory_text,
                           model_p)));
    $finish;
  end

endmodule
