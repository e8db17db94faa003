// tb_opah_trapezoid_peak: unit bench of the peak capture against a reference written from the
// specification's table (Peak capture): idle or pending with a remaining count and a pile-up
// mark, decided from the s3 slot of each clock; the energy scale's load compared in every clock,
// the registered energy_valid and energy_pileup in every clock (the pile-up holds between
// events). The specification's cycle table is replayed with its literal outputs; then directed
// cases at peak_delay 0, 1 and PEAK_MAX, triggers on the energy sample and after it, gaps and
// flushes while pending, resets, and random traffic.
module tb_opah_trapezoid_peak #(
    parameter int PEAK_MAX = 1023,
    parameter int SEED = 1
);

  import tb_xorshift_pkg::*;
  import tb_verdict_pkg::*;

  localparam int PEAK_COUNT_W = opah_trapezoid_pkg::value_w(PEAK_MAX);
  localparam int HALF_PERIOD = 5;
  localparam int DRIVE_DELAY = 1;
  localparam int CHECK_DELAY = 2 * HALF_PERIOD - 2;
  localparam int RANDOM_CYCLES = 150000;
  localparam longint WATCHDOG_CYCLES = 400000;

  logic                    clk;
  logic                    rst_n;
  logic                    input_all_flush_s1;
  logic [PEAK_COUNT_W-1:0] settings_peak_delay;
  logic                    mult_peak_valid_s3;
  logic                    mult_peak_trig_s3;
  logic                    peak_scale_load_s3;
  logic                    peak_out_valid_s4;
  logic                    peak_out_pileup_s4;

  opah_trapezoid_peak #(
      .PEAK_MAX(PEAK_MAX)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .input_all_flush_s1 (input_all_flush_s1),
      .settings_peak_delay(settings_peak_delay),
      .mult_peak_valid_s3 (mult_peak_valid_s3),
      .mult_peak_trig_s3  (mult_peak_trig_s3),
      .peak_scale_load_s3 (peak_scale_load_s3),
      .peak_out_valid_s4  (peak_out_valid_s4),
      .peak_out_pileup_s4 (peak_out_pileup_s4)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // The cycle watchdog: clocks since time 0, whatever the stimulus is waiting for.
  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL tb_opah_trapezoid_peak: watchdog after %0d clocks", WATCHDOG_CYCLES);
  end

  xorshift32 rng = new(32'h0b5e_55ed ^ SEED);
  bench_verdict verdict = new("tb_opah_trapezoid_peak");

  // The reference: the capture state at the start of the clock, the working peak_delay, and the
  // registered outputs the last edge should have left.
  bit pending = 1'b0;
  int remaining = 0;
  bit mark = 1'b0;
  int working_delay = 0;
  bit expect_valid = 1'b0;
  bit expect_pileup = 1'b0;
  // The decision of the current clock, for the directed cases.
  bit last_event = 1'b0;
  bit gap_while_pending = 1'b0;

  longint cycle_count = 0;
  longint events = 0;
  longint pileup_events = 0;
  longint zero_delay_events = 0;
  longint max_delay_events = 0;
  longint triggers_while_pending = 0;
  longint trig_on_energy_sample = 0;
  longint trig_after_energy_sample = 0;
  longint events_after_gap = 0;
  longint flush_while_pending = 0;
  longint flush_on_energy_sample = 0;
  longint flush_held = 0;
  longint reset_while_pending = 0;
  longint reset_count = 0;
  bit energy_sample_last = 1'b0;

  function automatic void fail(string what);
    verdict.fail(cycle_count, what);
  endfunction

  function automatic int legal_delay(int delay);
    return (delay > PEAK_MAX) ? PEAK_MAX : delay;
  endfunction

  // One clock: the s3 slot and flush just after the edge (a new peak_delay only with a flush, as
  // the settings capture it), the load and the registered outputs compared just before the next
  // edge, then the reference takes the edge.
  task automatic run_cycle(bit valid, bit trig, bit flush, int new_delay);
    bit event_now;
    bit event_pileup;
    @(posedge clk);
    #(DRIVE_DELAY);
    mult_peak_valid_s3 = valid;
    mult_peak_trig_s3  = trig;
    input_all_flush_s1 = flush;
    if (flush) begin
      working_delay = legal_delay(new_delay);
      settings_peak_delay = PEAK_COUNT_W'(working_delay);
    end
    #(CHECK_DELAY - DRIVE_DELAY);
    event_now = 1'b0;
    event_pileup = 1'b0;
    if (flush) begin
      if (pending) flush_while_pending++;
      if (pending && remaining == 1 && valid) flush_on_energy_sample++;
      pending = 1'b0;
      energy_sample_last = 1'b0;
    end else if (valid) begin
      if (!pending) begin
        if (trig && working_delay == 0) begin
          event_now = 1'b1;
          zero_delay_events++;
          if (working_delay == PEAK_MAX) max_delay_events++;
        end else if (trig) begin
          pending           = 1'b1;
          remaining         = working_delay;
          mark              = 1'b0;
          gap_while_pending = 1'b0;
          if (energy_sample_last) trig_after_energy_sample++;
        end
      end else if (remaining > 1) begin
        remaining--;
        if (trig) begin
          mark = 1'b1;
          triggers_while_pending++;
        end
      end else begin
        event_now = 1'b1;
        event_pileup = mark || trig;
        if (trig) trig_on_energy_sample++;
        if (gap_while_pending) events_after_gap++;
        if (working_delay == PEAK_MAX) max_delay_events++;
        pending = 1'b0;
      end
    end else if (pending) begin
      gap_while_pending = 1'b1;
    end
    if (valid && !flush) energy_sample_last = event_now && working_delay > 0;
    if (peak_scale_load_s3 !== event_now)
      fail($sformatf("energy scale load %b, expected %b", peak_scale_load_s3, event_now));
    if (peak_out_valid_s4 !== expect_valid)
      fail($sformatf("energy_valid %b, expected %b", peak_out_valid_s4, expect_valid));
    if (peak_out_pileup_s4 !== expect_pileup)
      fail($sformatf("energy_pileup %b, expected %b", peak_out_pileup_s4, expect_pileup));
    expect_valid = event_now;
    if (event_now) begin
      expect_pileup = event_pileup;
      events++;
      if (event_pileup) pileup_events++;
    end
    last_event = event_now;
    cycle_count++;
  endtask

  // Reset in the middle of a clock with a valid trigger in: outputs 0 at once, no capture after;
  // the peak_delay takes its new value during the reset.
  task automatic run_reset(int cycles, int new_delay);
    reset_count++;
    if (pending) reset_while_pending++;
    @(posedge clk);
    #(DRIVE_DELAY);
    mult_peak_valid_s3 = 1'b1;
    mult_peak_trig_s3  = 1'b1;
    input_all_flush_s1 = 1'b0;
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    #(1);
    if (peak_out_valid_s4 !== 1'b0 || peak_out_pileup_s4 !== 1'b0) fail("outputs not 0 in reset");
    mult_peak_valid_s3 = 1'b0;
    mult_peak_trig_s3 = 1'b0;
    working_delay = legal_delay(new_delay);
    settings_peak_delay = PEAK_COUNT_W'(working_delay);
    repeat (cycles) begin
      @(posedge clk);
      #(CHECK_DELAY);
      if (peak_out_valid_s4 !== 1'b0 || peak_out_pileup_s4 !== 1'b0) fail("outputs not 0 in reset");
      cycle_count++;
    end
    @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    pending = 1'b0;
    expect_valid = 1'b0;
    expect_pileup = 1'b0;
    energy_sample_last = 1'b0;
    #(CHECK_DELAY - DRIVE_DELAY);
    cycle_count++;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) run_cycle(1'b0, 1'b0, 1'b0, 0);
  endtask

  task automatic samples(int count);
    repeat (count) run_cycle(1'b1, 1'b0, 1'b0, 0);
  endtask

  task automatic set_delay(int delay);
    run_cycle(1'b0, 1'b0, 1'b1, delay);
  endtask

  // The specification's example at peak_delay 3, from the clock sample 0 is in s3: triggers on
  // samples 2, 4 and 6, a gap after sample 4; energy_valid and energy_pileup as its table lists
  // them (the clocks 3 to 14 of the table).
  task automatic specification_table();
    bit table_valid[12] = '{1, 1, 1, 1, 1, 0, 1, 1, 1, 1, 1, 1};
    bit table_trig[12] = '{0, 0, 1, 0, 1, 0, 0, 1, 0, 0, 0, 0};
    bit table_energy_valid[12] = '{0, 0, 0, 0, 0, 0, 0, 1, 0, 0, 0, 1};
    bit table_energy_pileup[12] = '{0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 0};
    if (PEAK_MAX < 3) return;
    run_reset(1, 3);
    for (int index = 0; index < 12; index++) begin
      run_cycle(table_valid[index], table_trig[index], 1'b0, 0);
      // run_cycle compared the outputs of this clock against the reference; the table must agree.
      if (peak_out_valid_s4 !== table_energy_valid[index] ||
          peak_out_pileup_s4 !== table_energy_pileup[index])
        fail($sformatf(
             "specification table, clock %0d: energy_valid %b energy_pileup %b, the table %b %b",
             index + 3,
             peak_out_valid_s4,
             peak_out_pileup_s4,
             table_energy_valid[index],
             table_energy_pileup[index]
             ));
    end
    samples(2);
  endtask

  task automatic directed_cases();
    specification_table();
    // peak_delay 0: every trigger is its own event, back to back, never piled up.
    set_delay(0);
    run_cycle(1'b1, 1'b1, 1'b0, 0);
    run_cycle(1'b1, 1'b1, 1'b0, 0);
    run_cycle(1'b0, 1'b1, 1'b0, 0);
    run_cycle(1'b1, 1'b1, 1'b0, 0);
    samples(2);
    // peak_delay 1: a trigger on the energy sample piles up and starts nothing; one on the
    // sample after starts a new capture.
    set_delay(1);
    run_cycle(1'b1, 1'b1, 1'b0, 0);
    run_cycle(1'b1, 1'b1, 1'b0, 0);
    run_cycle(1'b1, 1'b1, 1'b0, 0);
    run_cycle(1'b1, 1'b0, 1'b0, 0);
    samples(2);
    // peak_delay 2: a trigger on the energy sample, then one on the sample after it.
    set_delay(2);
    run_cycle(1'b1, 1'b1, 1'b0, 0);
    samples(1);
    run_cycle(1'b1, 1'b1, 1'b0, 0);
    run_cycle(1'b1, 1'b1, 1'b0, 0);
    samples(3);
    // PEAK_MAX, with long gaps and triggers while pending.
    set_delay(PEAK_MAX);
    run_cycle(1'b1, 1'b1, 1'b0, 0);
    for (int index = 0; index < PEAK_MAX + 2; index++) begin
      if (index % 97 == 5) idle(30);
      run_cycle(1'b1, index % 211 == 7, 1'b0, 0);
    end
    samples(2);
    // A flush while pending drops the capture, the next trigger starts a new one.
    set_delay(3);
    run_cycle(1'b1, 1'b1, 1'b0, 0);
    samples(1);
    run_cycle(1'b1, 1'b0, 1'b1, 3);
    samples(4);
    run_cycle(1'b1, 1'b1, 1'b0, 0);
    samples(4);
    // A flush in the clock of the energy sample: no event.
    run_cycle(1'b1, 1'b1, 1'b0, 0);
    samples(2);
    run_cycle(1'b1, 1'b0, 1'b1, 3);
    samples(4);
    // A flush held for three clocks with triggers in them, and a trigger in the clock after.
    run_cycle(1'b1, 1'b1, 1'b0, 0);
    repeat (3) begin
      run_cycle(1'b1, 1'b1, 1'b1, 2);
      flush_held++;
    end
    run_cycle(1'b1, 1'b1, 1'b0, 0);
    samples(3);
    // Reset while pending: no event after it.
    set_delay(PEAK_MAX);
    run_cycle(1'b1, 1'b1, 1'b0, 0);
    idle(2);
    run_reset(2, 2);
    samples(4);
  endtask

  function automatic int random_delay();
    case (rng.below(
        6
    ))
      0: return 0;
      1: return 1;
      2: return PEAK_MAX;
      default: return int'(rng.below(PEAK_MAX + 1));
    endcase
  endfunction

  task automatic random_cases();
    int valid_permille = 800;
    int trig_permille = 50;
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      if (index % 2000 == 0) begin
        valid_permille = 200 + int'(rng.below(801));
        trig_permille  = 1 + int'(rng.below(300));
      end
      if (rng.below(30000) == 0) run_reset(1 + int'(rng.below(3)), random_delay());
      else if (rng.below(1000) == 0) begin
        idle(20 + int'(rng.below(100)));
      end else
        run_cycle(int'(rng.below(1000)) < valid_permille, int'(rng.below(1000)) < trig_permille,
                  rng.below(600) == 0, random_delay());
    end
  endtask

  initial begin
    input_all_flush_s1 = 1'b0;
    settings_peak_delay = '0;
    mult_peak_valid_s3 = 1'b0;
    mult_peak_trig_s3 = 1'b0;
    // From random initial state: reset asserted at once, released after a few clocks.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    directed_cases();
    random_cases();
    directed_cases();
    if (events < 100 || zero_delay_events == 0 || max_delay_events == 0 || reset_count < 3 ||
        flush_held == 0)
      fail("stimulus too thin: too few events, none at peak_delay 0 or PEAK_MAX, or few resets");
    // With PEAK_MAX 0 nothing is ever pending; with 1 the energy sample is the only one pending.
    if (PEAK_MAX >= 1 && (pileup_events == 0 || trig_on_energy_sample == 0 ||
        trig_after_energy_sample == 0 || events_after_gap == 0 || flush_while_pending == 0 ||
        flush_on_energy_sample == 0 || reset_while_pending == 0))
      fail("stimulus too thin: a pending-capture corner case was not reached");
    if (PEAK_MAX >= 2 && triggers_while_pending == 0)
      fail("stimulus too thin: no trigger before the energy sample while pending");
    verdict.require_full_run();
    $display("%s", {
             $sformatf("PASS tb_opah_trapezoid_peak: PEAK_MAX %0d, seed %0d: %0d cycles, ",
                       PEAK_MAX, SEED, cycle_count),
             $sformatf("%0d events (%0d piled up, %0d at peak_delay 0, %0d at PEAK_MAX, ", events,
                       pileup_events, zero_delay_events, max_delay_events),
             $sformatf("%0d after a gap while pending), %0d triggers while pending, %0d on the ",
                       events_after_gap, triggers_while_pending, trig_on_energy_sample),
             $sformatf("energy sample, %0d captures started on the sample after one, ",
                       trig_after_energy_sample),
             $sformatf("%0d flushes while pending (%0d on the energy sample, %0d held), ",
                       flush_while_pending, flush_on_energy_sample, flush_held),
             $sformatf("%0d resets (%0d while pending)", reset_count, reset_while_pending)});
    $finish;
  end

endmodule
