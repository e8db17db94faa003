// tb_opah_pileup_line: unit bench of the record line against a plain queue of the records written
// since reset (Record line): after a write with POST >= 1 the output is the record written POST
// writes before, with POST = 0 the one just written (the bypass); it holds without a write; reset
// clears it. Every POST 0 .. WINDOW_MAX, POST changed between a read and its data, the pointer
// wrapping, reset mid-run and the restart after it.
module tb_opah_pileup_line #(
    parameter int WINDOW_MAX = opah_pileup_pkg::WINDOW_MAX_DEFAULT,
    parameter int SEED       = 1
) (
    // High once this parameter set's run has passed; the set bench ends the simulation.
    output bit done
);

  import tb_xorshift_pkg::*;
  import tb_verdict_pkg::*;

  localparam int WINDOW_W = opah_pileup_pkg::value_w(WINDOW_MAX);
  localparam int LINE_DEPTH = WINDOW_MAX + 1;
  localparam int RECORD_W = opah_pileup_pkg::RECORD_W;
  localparam int HALF_PERIOD = 5;
  localparam int DRIVE_DELAY = 1;
  localparam int SETTLE_DELAY = 1;
  localparam int CHECK_DELAY = 2 * HALF_PERIOD - 2;
  // Enough clocks for every POST to be read many times after the pointer has wrapped.
  localparam int RANDOM_CYCLES = 20000 + 40 * LINE_DEPTH;
  localparam longint WATCHDOG_CYCLES = 40 * RANDOM_CYCLES;
  // Clocks each POST is held in the sweep: past a wrap of a short line, a few dozen reads of a
  // long one.
  localparam int HOLD_CLOCKS = (LINE_DEPTH <= 64) ? LINE_DEPTH + 3 : 40;

  logic                                    clk;
  logic                                    rst_n;
  logic                                    write;
  opah_pileup_pkg::record_t                record_in;
  logic                     [WINDOW_W-1:0] post;
  opah_pileup_pkg::record_t                record_out;

  opah_pileup_line #(
      .WINDOW_MAX(WINDOW_MAX)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .inspect_line_write_s2 (write),
      .inspect_line_record_s2(record_in),
      .settings_all_post     (post),
      .line_decide_record_s3 (record_out)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  xorshift32 rng = new(32'h11e5_0a7d ^ SEED);
  bench_verdict verdict = new($sformatf("tb_opah_pileup_line (WINDOW_MAX %0d)", WINDOW_MAX));

  // The reference: every record written since reset, in write order, and the output expected in
  // this cycle (known: a record the specification names; unknown after a read of a record never
  // written since reset).
  logic [RECORD_W-1:0] written[$];
  logic [RECORD_W-1:0] expected;
  bit expected_known;
  int post_now;

  longint cycle_count = 0;
  longint write_count = 0;
  longint hold_count = 0;
  longint reset_count = 0;
  longint post_changes_in_flight = 0;
  longint source_switches = 0;
  longint checks = 0;
  longint unknown_reads = 0;
  longint wraps = 0;
  longint checks_per_post[WINDOW_MAX+1];
  int last_post_read;

  function automatic void fail(string what);
    verdict.fail(cycle_count, what);
  endfunction

  task automatic check_output(string when);
    if (expected_known && record_out !== expected)
      fail($sformatf(
           "%s: line output %b, expected %b (POST %0d)", when, record_out, expected, post_now));
  endtask

  // POST at the ends of its range, next to them, or anywhere.
  function automatic int random_post();
    case (rng.below(
        6
    ))
      0: return 0;
      1: return 1;
      2: return WINDOW_MAX;
      3: return (WINDOW_MAX > 1) ? WINDOW_MAX - 1 : WINDOW_MAX;
      default: return int'(rng.below(WINDOW_MAX + 1));
    endcase
  endfunction

  // One clock: inputs just after the edge, the output compared at once and again just before the
  // next edge (it must come from registers only), then the reference takes the edge.
  task automatic run_cycle(bit write_now, int post_value);
    logic [RECORD_W-1:0] record_value = RECORD_W'(rng.next());
    @(posedge clk);
    #(DRIVE_DELAY);
    write = write_now;
    record_in = record_value;
    post = WINDOW_W'(post_value);
    #(SETTLE_DELAY);
    check_output("after the inputs");
    #(CHECK_DELAY - DRIVE_DELAY - SETTLE_DELAY);
    check_output("before the edge");
    if (expected_known) checks++;
    if (expected_known && write_now == 1'b0) hold_count++;
    if (post_value != post_now) post_changes_in_flight++;
    if ((post_value == 0) != (post_now == 0)) source_switches++;
    post_now = post_value;
    if (write_now) begin
      written.push_back(record_value);
      write_count++;
      if (write_count % LINE_DEPTH == 0) wraps++;
      if (post_value == 0) begin
        expected = record_value;
        expected_known = 1'b1;
      end else if (written.size() > post_value) begin
        expected = written[written.size()-1-post_value];
        expected_known = 1'b1;
      end else begin
        expected_known = 1'b0;
        unknown_reads++;
      end
      if (expected_known) checks_per_post[post_value]++;
      // Only the last WINDOW_MAX + 1 records can ever be read.
      if (written.size() > LINE_DEPTH) void'(written.pop_front());
    end
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "FAIL tb_opah_pileup_line: cycle watchdog");
  endtask

  // Reset in the middle of a clock: the output 0 at once; released in the middle of a later clock.
  task automatic run_reset(int cycles);
    reset_count++;
    @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b0;
    written.delete();
    expected = '0;
    expected_known = 1'b1;
    for (int index = 0; index < cycles; index++) begin
      write = rng.flip();
      record_in = RECORD_W'(rng.next());
      post = WINDOW_W'(random_post());
      #(SETTLE_DELAY);
      check_output("in reset");
      cycle_count++;
      @(posedge clk);
      #(DRIVE_DELAY);
    end
    write = 1'b0;
    rst_n = 1'b1;
    #(SETTLE_DELAY);
    check_output("reset release");
  endtask

  task automatic directed_cases();
    // Every POST in turn, each held long enough to wrap the pointer, changed as a capture would
    // change it (the block writes every clock).
    for (int post_value = 0; post_value <= WINDOW_MAX; post_value++) begin
      repeat (HOLD_CLOCKS) run_cycle(1'b1, post_value);
    end
    for (int post_value = WINDOW_MAX; post_value >= 0; post_value--) begin
      repeat (3) run_cycle(1'b1, post_value);
    end
    // POST to and from 0 on consecutive clocks: the source is registered with each read.
    for (int index = 0; index < 4 * LINE_DEPTH; index++) begin
      run_cycle(1'b1, (index % 2 == 0) ? 0 : WINDOW_MAX);
      run_cycle(1'b1, (index % 3 == 0) ? 1 : 0);
    end
    // Clocks without a write hold the output, then writing resumes at the same place.
    run_cycle(1'b1, WINDOW_MAX);
    repeat (5) run_cycle(1'b0, random_post());
    repeat (LINE_DEPTH + 2) run_cycle(1'b1, WINDOW_MAX);
    run_cycle(1'b1, 0);
    repeat (3) run_cycle(1'b0, random_post());
    // Reset mid-run, then the restart: the block's first clocks without a write, then a write
    // every clock with the captured POST.
    run_reset(2);
    repeat (2) run_cycle(1'b0, 0);
    repeat (2 * LINE_DEPTH + 2) run_cycle(1'b1, WINDOW_MAX);
    run_reset(1);
    repeat (2) run_cycle(1'b0, 0);
    repeat (LINE_DEPTH + 2) run_cycle(1'b1, 0);
  endtask

  // Random runs: POST changes at random captures (rarely, or in one phase kind every clock), a
  // few clocks without a write, resets.
  task automatic random_cases();
    int post_value = random_post();
    bit free_post = 1'b0;
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      if (index % 400 == 0) free_post = rng.below(4) == 0;
      if (free_post || rng.below(50) == 0) post_value = random_post();
      if (rng.below(5000) == 0) begin
        run_reset(1 + int'(rng.below(3)));
        repeat (2) run_cycle(1'b0, 0);
      end else begin
        run_cycle(rng.below(100) != 0, post_value);
      end
    end
  endtask

  initial begin
    string missing;
    rst_n = 1'b0;
    done = 1'b0;
    write = 1'b0;
    record_in = '0;
    post = '0;
    post_now = 0;
    expected = '0;
    expected_known = 1'b0;
    for (int index = 0; index <= WINDOW_MAX; index++) checks_per_post[index] = 0;
    // Out of the random initial state: two edges in reset, released mid-clock.
    repeat (2) @(posedge clk);
    run_reset(1);
    directed_cases();
    random_cases();
    missing = "";
    for (int index = 0; index <= WINDOW_MAX; index++)
    if (checks_per_post[index] < 20) missing = {missing, $sformatf(" POST=%0d", index)};
    if (missing != "") fail({"stimulus too thin: too few checked reads at", missing});
    if (hold_count < 100 || reset_count < 3 || wraps < 20 || source_switches < 50 ||
        post_changes_in_flight < 200)
      fail("stimulus too thin: a corner case was not reached often enough");
    verdict.require_full_run();
    $display("%s", {$sformatf
                    ("PASS tb_opah_pileup_line: WINDOW_MAX %0d (LINE_DEPTH %0d) seed %0d: ",
                     WINDOW_MAX, LINE_DEPTH, SEED),
                    $sformatf("%0d cycles, %0d writes, %0d outputs checked (every POST 0 .. %0d, ",
                              cycle_count, write_count, checks, WINDOW_MAX),
                    $sformatf("each at least 20 times), %0d pointer wraps, %0d held outputs, ",
                              wraps, hold_count),
                    $sformatf("%0d POST changes between a read and its data (%0d to or from 0), ",
                              post_changes_in_flight, source_switches),
                    $sformatf("%0d reads of unwritten records not checked, %0d resets",
                              unknown_reads, reset_count)});
    done = 1'b1;
  end

endmodule
