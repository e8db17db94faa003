// tb_opah_trapezoid_delay_line: unit bench of one delay line against a reference queue written from
// the specification (Delay lines): in every clock that writes a sample the partner is the value
// written delay samples earlier since the last restart, or 0 before that; the RAM's ports are
// compared with the bench's own pointers (write at n mod DEPTH, prefetch read at n + 1 - delay,
// no read for delay 1, for an ignored partner or in a clock without a write), and the bound RAM
// checker stops any read of the address written in the same clock.
module tb_opah_trapezoid_delay_line #(
    parameter int DELAY_MAX = 8,
    parameter int WIDTH = 8,
    // 1: every delay 1 .. DELAY_MAX in the sweep; 0: a spread of delays.
    parameter bit EVERY_DELAY = 1,
    parameter int SEED = 1
);

  import tb_xorshift_pkg::*;
  import tb_verdict_pkg::*;

  localparam int DEPTH = opah_trapezoid_pkg::line_depth(DELAY_MAX);
  localparam int DELAY_W = opah_trapezoid_pkg::value_w(DELAY_MAX);
  // The RAM wrapper's own rule: flops at 4,096 bits or fewer, macro tiles above.
  localparam bit RAM_FLOPS = DEPTH * WIDTH <= 4096;
  localparam int HALF_PERIOD = 5;
  localparam int DRIVE_DELAY = 1;
  localparam int CHECK_DELAY = 2 * HALF_PERIOD - 2;
  localparam int SPREAD_RANDOM_DELAYS = 10;
  localparam int RANDOM_CYCLES = 30000;
  localparam longint WATCHDOG_CYCLES = 400000;

  logic               clk;
  logic               rst_n;
  logic               line_restart;
  logic               line_write;
  logic [  WIDTH-1:0] line_wr_data;
  logic [DELAY_W-1:0] line_delay;
  logic [  WIDTH-1:0] line_partner;

  opah_trapezoid_delay_line #(
      .DELAY_MAX(DELAY_MAX),
      .WIDTH    (WIDTH)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .line_restart(line_restart),
      .line_write  (line_write),
      .line_wr_data(line_wr_data),
      .line_delay  (line_delay),
      .line_partner(line_partner)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // The cycle watchdog: clocks since time 0, whatever the stimulus is waiting for.
  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL tb_opah_trapezoid_delay_line: watchdog after %0d clocks", WATCHDOG_CYCLES);
  end

  xorshift32 rng = new(32'h5d3a_17c1 ^ SEED);
  bench_verdict verdict = new("tb_opah_trapezoid_delay_line");

  // The reference: the values written since the last restart or reset (the last DELAY_MAX of
  // them), the count n of samples written, and the working delay.
  logic [WIDTH-1:0] written[$];
  longint written_count = 0;
  int working_delay = 1;

  longint cycle_count = 0;
  longint partners_checked = 0;
  longint zero_partners = 0;
  longint stale_zero_partners = 0;
  longint ram_partners = 0;
  longint bypass_partners = 0;
  longint ram_reads_checked = 0;
  longint ram_writes_checked = 0;
  longint gap_cycles = 0;
  longint long_gaps = 0;
  longint restart_count = 0;
  longint reset_count = 0;
  longint reset_delay_changes = 0;
  longint wraps_checked = 0;
  bit delay_seen[int];
  // Whether some word of the RAM was written before the last restart or reset: a partner read as
  // zero then shows the fill counter at work, not an empty RAM.
  bit ram_has_old_words = 1'b0;

  function automatic void fail(string what);
    verdict.fail(cycle_count, what);
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [63:0] word = {rng.next(), rng.next()};
    // Now and then a range end or zero, the rest uniform.
    case (rng.below(
        16
    ))
      0: return '0;
      1: return '1;
      2: return {1'b1, {(WIDTH - 1) {1'b0}}};
      default: return word[WIDTH-1:0];
    endcase
  endfunction

  // A delay of the directed cases, within this line's range.
  function automatic int legal_delay(int delay);
    return (delay > DELAY_MAX) ? DELAY_MAX : delay;
  endfunction

  function automatic int random_delay();
    case (rng.below(
        8
    ))
      0: return 1;
      1: return legal_delay(2);
      2: return DELAY_MAX;
      default: return 1 + int'(rng.below(DELAY_MAX));
    endcase
  endfunction

  // The partner the specification gives for sample n = written_count: y(n - delay), or 0.
  function automatic logic [WIDTH-1:0] expected_partner();
    if (written_count < longint'(working_delay)) return '0;
    return written[written.size()-working_delay];
  endfunction

  task automatic check_ram_ports(bit write, logic [WIDTH-1:0] data);
    bit read_expected;
    longint unsigned read_address;
    longint unsigned write_address;
    write_address = longint'(written_count % DEPTH);
    // In the clock that writes sample n, the partner of n + 1 is read, unless delay 1 serves it
    // from the bypass register or it is still to be 0 (n + 1 < delay).
    read_expected = write && working_delay >= 2 && written_count + 1 >= longint'(working_delay);
    read_address  = longint'((written_count + 1 - working_delay + DEPTH) % DEPTH);
    if (tb_delay_ram_probe_pkg::probe_wr_en !== write)
      fail($sformatf("RAM wr_en %b, expected %b", tb_delay_ram_probe_pkg::probe_wr_en, write));
    if (write) begin
      ram_writes_checked++;
      if (tb_delay_ram_probe_pkg::probe_wr_addr != write_address)
        fail($sformatf(
             "RAM wr_addr %0d for sample %0d, expected %0d",
             tb_delay_ram_probe_pkg::probe_wr_addr,
             written_count,
             write_address
             ));
      if (tb_delay_ram_probe_pkg::probe_wr_data != 64'(data))
        fail($sformatf("RAM wr_data %h, expected %h", tb_delay_ram_probe_pkg::probe_wr_data, data));
    end
    if (tb_delay_ram_probe_pkg::probe_rd_en !== read_expected)
      fail($sformatf(
           "RAM rd_en %b, expected %b (write %b, sample %0d, delay %0d)",
           tb_delay_ram_probe_pkg::probe_rd_en,
           read_expected,
           write,
           written_count,
           working_delay
           ));
    if (read_expected) begin
      ram_reads_checked++;
      if (tb_delay_ram_probe_pkg::probe_rd_addr != read_address)
        fail($sformatf(
             "RAM rd_addr %0d in the clock writing sample %0d at delay %0d, expected %0d",
             tb_delay_ram_probe_pkg::probe_rd_addr,
             written_count,
             working_delay,
             read_address
             ));
    end
  endtask

  // One clock: inputs just after the edge, outputs compared just before the next edge, then the
  // reference takes the edge. A restart carries no sample: the input stage discards the sample of
  // a flush's clock, so the line never sees both.
  task automatic run_cycle(bit restart, bit write, int new_delay);
    logic [WIDTH-1:0] data = random_word();
    logic [WIDTH-1:0] expected;
    if (restart && write) fail("bench: a restart and a write in one clock");
    @(posedge clk);
    #(DRIVE_DELAY);
    line_restart = restart;
    line_write   = write;
    line_wr_data = data;
    // The settings unit hands the new delay out in the clock of the capture.
    if (restart) begin
      working_delay = new_delay;
      line_delay = DELAY_W'(new_delay);
    end
    #(CHECK_DELAY - DRIVE_DELAY);
    check_ram_ports(write, data);
    if (write) begin
      expected = expected_partner();
      partners_checked++;
      if (line_partner !== expected)
        fail($sformatf(
             "partner %h of sample %0d at delay %0d, expected %h",
             line_partner,
             written_count,
             working_delay,
             expected
             ));
      if (written_count < longint'(working_delay)) begin
        zero_partners++;
        if (ram_has_old_words) stale_zero_partners++;
      end else if (working_delay == 1) bypass_partners++;
      else ram_partners++;
      if (written_count >= DEPTH) wraps_checked++;
      delay_seen[working_delay] = 1'b1;
    end else begin
      gap_cycles++;
    end
    if (restart) begin
      restart_count++;
      written.delete();
      written_count = 0;
    end else if (write) begin
      written.push_back(data);
      if (written.size() > DELAY_MAX) void'(written.pop_front());
      written_count++;
      ram_has_old_words = 1'b1;
    end
    cycle_count++;
  endtask

  // Reset asserted in the middle of a clock with a write on the line, held for some clocks; the
  // line is empty after it. The delay takes its new value during the reset or, as the settings
  // unit does after a reset, in the clock of the first write.
  task automatic run_reset(int cycles, int new_delay, bit delay_at_first_write);
    reset_count++;
    @(posedge clk);
    #(DRIVE_DELAY);
    line_restart = 1'b0;
    line_write   = 1'b1;
    line_wr_data = random_word();
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    #(HALF_PERIOD / 2);
    line_write = 1'b0;
    if (!delay_at_first_write) line_delay = DELAY_W'(new_delay);
    repeat (cycles) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    written.delete();
    written_count = 0;
    working_delay = new_delay;
    // The flop array clears its words in reset; the macro keeps them.
    if (RAM_FLOPS) ram_has_old_words = 1'b0;
    cycle_count += cycles + 1;
    if (delay_at_first_write) begin
      reset_delay_changes++;
      // The first write after the release, with the delay handed out in its clock.
      @(posedge clk);
      #(DRIVE_DELAY);
      line_delay   = DELAY_W'(new_delay);
      line_write   = 1'b1;
      line_wr_data = random_word();
      #(CHECK_DELAY - DRIVE_DELAY);
      check_ram_ports(1'b1, line_wr_data);
      partners_checked++;
      zero_partners++;
      if (line_partner !== '0)
        fail($sformatf("partner %h of the first sample after reset", line_partner));
      written.push_back(line_wr_data);
      written_count = 1;
      cycle_count++;
    end
  endtask

  // Samples with gaps: in each clock a write with probability write_permille, now and then a long
  // gap.
  task automatic stream(longint samples, int write_permille);
    longint done = 0;
    while (done < samples) begin
      if (rng.below(200) == 0) begin
        long_gaps++;
        repeat (20 + int'(rng.below(60))) run_cycle(1'b0, 1'b0, 0);
      end
      if (int'(rng.below(1000)) < write_permille) begin
        run_cycle(1'b0, 1'b1, 0);
        done++;
      end else begin
        run_cycle(1'b0, 1'b0, 0);
      end
    end
  endtask

  // One delay after a restart: enough samples to pass the fill, wrap the pointers twice and read
  // every word, with gaps; back-to-back writes for a stretch too.
  task automatic one_delay(int delay);
    run_cycle(1'b1, 1'b0, delay);
    stream(longint'(delay) + 8, 1000);
    stream(2 * DEPTH + 8, 600);
  endtask

  task automatic sweep();
    if (EVERY_DELAY) begin
      for (int delay = 1; delay <= DELAY_MAX; delay++) one_delay(delay);
      for (int delay = DELAY_MAX; delay >= 1; delay--) one_delay(delay);
    end else begin
      one_delay(1);
      one_delay(legal_delay(2));
      one_delay(legal_delay(3));
      if (DEPTH / 2 >= 1 && DEPTH / 2 <= DELAY_MAX) one_delay(DEPTH / 2);
      if (DELAY_MAX > 1) one_delay(DELAY_MAX - 1);
      one_delay(DELAY_MAX);
      for (int index = 0; index < SPREAD_RANDOM_DELAYS; index++) one_delay(random_delay());
    end
  endtask

  task automatic directed_cases();
    // Restart with a write in the clock right after it, and two restarts back to back.
    stream(DEPTH + 4, 1000);
    run_cycle(1'b1, 1'b0, DELAY_MAX);
    run_cycle(1'b1, 1'b0, 1);
    stream(4, 1000);
    run_cycle(1'b1, 1'b0, legal_delay(2));
    stream(4, 1000);
    // A restart in the middle of a fill, to a longer and to a shorter delay: the RAM holds old
    // words, the partners are 0 all the same until the new fill.
    run_cycle(1'b1, 1'b0, DELAY_MAX);
    stream(DELAY_MAX / 2 + 1, 1000);
    run_cycle(1'b1, 1'b0, DELAY_MAX);
    stream(DELAY_MAX + 3, 1000);
    run_cycle(1'b1, 1'b0, (DELAY_MAX + 1) / 2);
    stream(DELAY_MAX + 3, 500);
    // The same delay again after a restart.
    run_cycle(1'b1, 1'b0, (DELAY_MAX + 1) / 2);
    stream(DELAY_MAX + 3, 1000);
    // A gap of many clocks just before the fill ends and just after.
    run_cycle(1'b1, 1'b0, DELAY_MAX);
    stream(DELAY_MAX - 1, 1000);
    repeat (100) run_cycle(1'b0, 1'b0, 0);
    stream(1, 1000);
    repeat (100) run_cycle(1'b0, 1'b0, 0);
    stream(DEPTH + 2, 1000);
    // Reset with the delay changed during it and in the first write after it.
    run_reset(2, 1, 1'b0);
    stream(DEPTH + 2, 800);
    run_reset(3, DELAY_MAX, 1'b1);
    stream(2 * DEPTH + 2, 800);
    run_reset(1, legal_delay(2), 1'b1);
    stream(DEPTH + 2, 1000);
  endtask

  // Random restarts with random delays, random gap patterns and now and then a reset.
  task automatic random_cases();
    int write_permille = 700;
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      if (index % 500 == 0) begin
        case (rng.below(
            4
        ))
          0: write_permille = 1000;
          1: write_permille = 100;
          default: write_permille = 200 + int'(rng.below(801));
        endcase
      end
      if (rng.below(5000) == 0) run_reset(1 + int'(rng.below(3)), random_delay(), rng.flip());
      else if (rng.below(400) == 0) run_cycle(1'b1, 1'b0, random_delay());
      else if (rng.below(1000) == 0) begin
        long_gaps++;
        repeat (20 + int'(rng.below(60))) run_cycle(1'b0, 1'b0, 0);
      end else run_cycle(1'b0, int'(rng.below(1000)) < write_permille, 0);
    end
  endtask

  initial begin
    int delays_covered;
    string ram_kind;
    line_restart = 1'b0;
    line_write = 1'b0;
    line_wr_data = '0;
    line_delay = DELAY_W'(1);
    // From random initial state: reset asserted at once, released after a few clocks.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    if (tb_delay_ram_probe_pkg::probes != 1)
      $fatal(
          1,
          "FAIL tb_opah_trapezoid_delay_line: %0d RAM probes bound, expected 1",
          tb_delay_ram_probe_pkg::probes
      );
    // The first samples after reset, at the reset's delay, then the sweep.
    stream(4, 1000);
    sweep();
    directed_cases();
    random_cases();
    delays_covered = delay_seen.num();
    if (EVERY_DELAY && delays_covered != DELAY_MAX)
      fail($sformatf("only %0d of the %0d delays were checked", delays_covered, DELAY_MAX));
    if (!delay_seen.exists(1)) fail("stimulus too thin: delay 1 never checked");
    if (!delay_seen.exists(DELAY_MAX)) fail("stimulus too thin: the largest delay never checked");
    // A line of largest delay 1 serves every partner from its bypass register.
    if (bypass_partners == 0 || (DELAY_MAX >= 2 && ram_partners == 0) || stale_zero_partners == 0)
      fail("stimulus too thin: no bypass, RAM or zeroed partner over old words");
    if (wraps_checked == 0) fail("stimulus too thin: the pointers never wrapped");
    if (long_gaps < 10 || reset_count < 3 || restart_count < 20)
      fail($sformatf(
           "stimulus too thin: %0d long gaps, %0d resets, %0d restarts",
           long_gaps,
           reset_count,
           restart_count
           ));
    verdict.require_full_run();
    if (RAM_FLOPS) ram_kind = "flops";
    else ram_kind = "macro tiles";
    $display("%s", {
             $sformatf
             ("PASS tb_opah_trapezoid_delay_line: DELAY_MAX %0d, %0d x %0d on %s, seed %0d: ",
              DELAY_MAX, DEPTH, WIDTH, ram_kind, SEED),
             $sformatf("%0d cycles, %0d delays, %0d partners checked (%0d zero, %0d of them ",
                       cycle_count, delays_covered, partners_checked, zero_partners,
                       stale_zero_partners),
             $sformatf("with old words in the RAM; %0d from the RAM, %0d from the bypass), ",
                       ram_partners, bypass_partners),
             $sformatf("%0d after the pointers wrapped, %0d RAM writes and %0d reads checked, ",
                       wraps_checked, ram_writes_checked, ram_reads_checked),
             $sformatf("%0d gap cycles (%0d long gaps), %0d restarts, %0d resets (%0d with the ",
                       gap_cycles, long_gaps, restart_count, reset_count, reset_delay_changes),
             "delay set in the first write)"});
    $finish;
  end

endmodule
