// tb_opah_readout_desc_fifo: unit bench of the descriptor FIFO against a reference queue written
// from the specification (Descriptor FIFO): count, empty, full and, while not empty, the head are
// compared twice in every cycle, just after the inputs change and just before the edge, so they
// must come from the state the edges left (fall-through: pushed at edge e, the head from cycle e).
module tb_opah_readout_desc_fifo #(
    parameter int DESC_DEPTH = opah_readout_pkg::DESC_DEPTH_DEFAULT,
    parameter int ADDR_W     = opah_readout_pkg::ADDR_W_DEFAULT,
    parameter int TIME_W     = opah_readout_pkg::TIME_W_DEFAULT,
    parameter int SEED       = 1
);

  import tb_xorshift_pkg::*;
  import tb_verdict_pkg::*;

  localparam int LEN_W = opah_readout_pkg::LEN_W;
  localparam int TRIG_W = opah_readout_pkg::TRIG_COUNT_W;
  localparam int COUNT_W = $clog2(DESC_DEPTH) + 1;
  localparam int HALF_PERIOD = 5;
  localparam int DRIVE_DELAY = 1;
  localparam int SETTLE_DELAY = 1;
  localparam int CHECK_DELAY = 2 * HALF_PERIOD - 2;
  localparam int RANDOM_CYCLES = 40000;
  localparam longint WATCHDOG_CYCLES = 100000;

  typedef struct packed {
    logic [ADDR_W-1:0] start;
    logic [LEN_W-1:0]  length;
    logic [TIME_W-1:0] stamp;
    logic [TRIG_W-1:0] trig_count;
    logic              truncated;
    logic              short_history;
  } desc_t;

  logic                clk;
  logic                rst_n;
  logic                flush;
  logic                push;
  desc_t               push_desc;
  logic                pop;
  desc_t               head_desc;
  logic                empty;
  logic                full;
  logic  [COUNT_W-1:0] count;

  opah_readout_desc_fifo #(
      .DESC_DEPTH(DESC_DEPTH),
      .desc_t    (desc_t)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (push),
      .push_desc(push_desc),
      .pop      (pop),
      .head_desc(head_desc),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  xorshift32 rng = new(32'hf1f0_d35c ^ SEED);
  bench_verdict verdict = new("tb_opah_readout_desc_fifo");

  // The reference: the descriptors pushed and not yet popped, oldest first.
  desc_t model[$];

  longint cycle_count = 0;
  longint push_count = 0;
  longint pop_count = 0;
  longint push_pop_count = 0;
  longint full_cycles = 0;
  longint empty_cycles = 0;
  longint flush_count = 0;
  longint flush_nonempty_count = 0;
  longint flush_with_push_count = 0;
  longint fall_through_count = 0;
  longint reset_count = 0;
  longint head_checks = 0;

  function automatic void fail(string what);
    verdict.fail(cycle_count, what);
  endfunction

  function automatic desc_t random_desc();
    desc_t desc;
    desc.start = ADDR_W'(rng.next());
    desc.length = LEN_W'(rng.next());
    desc.stamp = TIME_W'({rng.next(), rng.next()});
    desc.trig_count = TRIG_W'(rng.next());
    desc.truncated = rng.flip();
    desc.short_history = rng.flip();
    return desc;
  endfunction

  task automatic check_outputs(string when);
    int size = model.size();
    if (count !== COUNT_W'(size)) fail($sformatf("%s: count %0d, expected %0d", when, count, size));
    if (empty !== (size == 0)) fail($sformatf("%s: empty %b with %0d entries", when, empty, size));
    if (full !== (size == DESC_DEPTH))
      fail($sformatf("%s: full %b with %0d entries", when, full, size));
    // The head is defined only while the FIFO is not empty.
    if (size > 0) begin
      head_checks++;
      if (head_desc !== model[0])
        fail($sformatf("%s: head %h, expected %h (%0d entries)", when, head_desc, model[0], size));
    end
  endtask

  // One clock: inputs just after the edge, outputs compared at once and again just before the
  // next edge, then the reference takes the edge: a flush empties the FIFO, else pop and push.
  task automatic run_cycle(bit push_now, bit pop_now, bit flush_now);
    desc_t desc = random_desc();
    int size = model.size();
    if (push_now && size == DESC_DEPTH && !flush_now) fail("bench: a push into a full FIFO");
    if (pop_now && size == 0 && !flush_now) fail("bench: a pop of an empty FIFO");
    @(posedge clk);
    #(DRIVE_DELAY);
    push = push_now;
    push_desc = desc;
    pop = pop_now;
    flush = flush_now;
    #(SETTLE_DELAY);
    check_outputs("after the inputs");
    #(CHECK_DELAY - DRIVE_DELAY - SETTLE_DELAY);
    check_outputs("before the edge");
    if (size == DESC_DEPTH) full_cycles++;
    if (size == 0) empty_cycles++;
    if (flush_now) begin
      flush_count++;
      if (size > 0) flush_nonempty_count++;
      if (push_now) flush_with_push_count++;
      model.delete();
    end else begin
      if (pop_now) begin
        void'(model.pop_front());
        pop_count++;
      end
      if (push_now) begin
        if (model.size() == 0) fall_through_count++;
        model.push_back(desc);
        push_count++;
      end
      if (push_now && pop_now) push_pop_count++;
    end
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "FAIL tb_opah_readout_desc_fifo: cycle watchdog");
  endtask

  // Reset in the middle of a clock: empty at once; released in the middle of a later clock.
  task automatic run_reset(int cycles);
    reset_count++;
    @(posedge clk);
    #(DRIVE_DELAY);
    push  = 1'b0;
    pop   = 1'b0;
    flush = 1'b0;
    rst_n = 1'b0;
    model.delete();
    #(SETTLE_DELAY);
    check_outputs("in reset");
    for (int index = 0; index < cycles; index++) begin
      @(posedge clk);
      #(DRIVE_DELAY);
      if (index == cycles - 1) rst_n = 1'b1;
      #(SETTLE_DELAY);
      check_outputs("reset release");
      cycle_count++;
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) run_cycle(1'b0, 1'b0, 1'b0);
  endtask

  task automatic directed_cases();
    // Fall-through: a push into the empty FIFO is the head from the next cycle.
    run_reset(2);
    idle(2);
    run_cycle(1'b1, 1'b0, 1'b0);
    run_cycle(1'b0, 1'b1, 1'b0);
    idle(1);
    // Fill to full, then a pop and a push together at every fill level on the way down.
    repeat (DESC_DEPTH) run_cycle(1'b1, 1'b0, 1'b0);
    idle(2);
    for (int level = DESC_DEPTH; level > 0; level--) begin
      run_cycle(1'b0, 1'b1, 1'b0);
      if (level > 1) run_cycle(1'b1, 1'b1, 1'b0);
    end
    idle(1);
    // Push and pop together with one entry: the pushed one becomes the head.
    run_cycle(1'b1, 1'b0, 1'b0);
    repeat (3) run_cycle(1'b1, 1'b1, 1'b0);
    run_cycle(1'b0, 1'b1, 1'b0);
    // Flush: of a full FIFO, of one entry, of an empty one, and with a push or a pop in its
    // clock (the FIFO is empty after it all the same).
    repeat (DESC_DEPTH) run_cycle(1'b1, 1'b0, 1'b0);
    run_cycle(1'b0, 1'b0, 1'b1);
    run_cycle(1'b1, 1'b0, 1'b0);
    run_cycle(1'b0, 1'b0, 1'b1);
    run_cycle(1'b0, 1'b0, 1'b1);
    run_cycle(1'b1, 1'b0, 1'b0);
    run_cycle(1'b1, 1'b0, 1'b1);
    run_cycle(1'b1, 1'b0, 1'b0);
    run_cycle(1'b1, 1'b1, 1'b1);
    run_cycle(1'b1, 1'b0, 1'b0);
    run_cycle(1'b0, 1'b0, 1'b0);
    // Reset with entries: empty at once.
    repeat (DESC_DEPTH - 1) run_cycle(1'b1, 1'b0, 1'b0);
    run_reset(3);
    idle(1);
  endtask

  // Random traffic in phases that fill, drain or hover, with flushes and resets.
  task automatic random_cases();
    int push_permille = 500;
    int pop_permille = 500;
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      bit push_now;
      bit pop_now;
      bit flush_now;
      if (index % 200 == 0) begin
        case (rng.below(
            4
        ))
          0: begin
            push_permille = 800;
            pop_permille  = 200;
          end
          1: begin
            push_permille = 200;
            pop_permille  = 800;
          end
          2: begin
            push_permille = 900;
            pop_permille  = 900;
          end
          default: begin
            push_permille = int'(rng.below(1001));
            pop_permille  = int'(rng.below(1001));
          end
        endcase
      end
      flush_now = rng.below(150) == 0;
      push_now  = int'(rng.below(1000)) < push_permille;
      pop_now   = int'(rng.below(1000)) < pop_permille;
      // The block never pushes into a full FIFO nor pops an empty one; a flush clock carries
      // neither in the block, here a push or a pop in a flush clock is drawn now and then.
      if (model.size() == DESC_DEPTH) push_now = 1'b0;
      if (model.size() == 0) pop_now = 1'b0;
      if (flush_now && rng.below(4) != 0) begin
        push_now = 1'b0;
        pop_now  = 1'b0;
      end
      if (rng.below(4000) == 0) run_reset(1 + int'(rng.below(3)));
      else run_cycle(push_now, pop_now, flush_now);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    flush = 1'b0;
    push_desc = '0;
    directed_cases();
    random_cases();
    if (push_pop_count < 100 || full_cycles < 100 || empty_cycles < 100 ||
        flush_nonempty_count < 20 || flush_with_push_count < 5 || fall_through_count < 50 ||
        reset_count < 5)
      fail("stimulus too thin: a corner case was not reached often enough");
    verdict.require_full_run();
    $display("%s", {
             $sformatf("PASS tb_opah_readout_desc_fifo: DESC_DEPTH %0d ADDR_W %0d seed %0d: ",
                       DESC_DEPTH, ADDR_W, SEED),
             $sformatf("%0d cycles, %0d pushes, %0d pops, %0d push and pop together, ",
                       cycle_count, push_count, pop_count, push_pop_count),
             $sformatf
             ("%0d cycles full, %0d empty, %0d pushes into an empty FIFO, %0d head checks, ",
              full_cycles, empty_cycles, fall_through_count, head_checks),
             $sformatf("%0d flushes (%0d of a non-empty FIFO, %0d with a push), %0d resets",
                       flush_count, flush_nonempty_count, flush_with_push_count, reset_count)});
    $finish;
  end

endmodule
