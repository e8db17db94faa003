// tb_opah_coef_loader: unit bench of the serial coefficient loader against a reference written from
// the specification (Coefficient loader), compared on every output every cycle.
module tb_opah_coef_loader #(
    parameter int COEF_W    = opah_pkg::COEF_W_DEFAULT,
    parameter int COEF_FRAC = opah_pkg::COEF_FRAC_DEFAULT,
    parameter int SECTIONS  = opah_pkg::SECTIONS_DEFAULT,
    parameter int SEED      = 1
);

  localparam int WORDS = 5;
  localparam int FRAME_BITS = SECTIONS * WORDS * COEF_W;
  localparam int SLICE_W = WORDS * COEF_W;
  localparam int COUNT_W = $clog2(FRAME_BITS + 2);
  localparam int HALF_PERIOD = 5;
  localparam int RANDOM_FRAMES = 60;
  localparam longint WATCHDOG_CYCLES = 400000;

  typedef struct packed {
    logic signed [COEF_W-1:0] b0;
    logic signed [COEF_W-1:0] b1;
    logic signed [COEF_W-1:0] b2;
    logic signed [COEF_W-1:0] a1;
    logic signed [COEF_W-1:0] a2;
  } coef_set_t;

  typedef struct packed {
    logic load;
    logic data;
    logic commit;
    logic clear;
  } stim_t;

  // One frame as coefficient words, [section][word] with words b0, b1, b2, a1, a2.
  typedef logic [COEF_W-1:0] frame_words_t[SECTIONS][WORDS];

  logic clk;
  logic rst_n;
  logic coef_load;
  logic coef_data;
  logic coef_commit;
  logic status_clear;
  logic coef_sdo;
  logic coef_busy;
  logic coef_error;
  logic loader_input_swap_s0;
  coef_set_t [SECTIONS-1:0] loader_section_shadow;

  opah_coef_loader #(
      .COEF_W    (COEF_W),
      .COEF_FRAC (COEF_FRAC),
      .SECTIONS  (SECTIONS),
      .coef_set_t(coef_set_t)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .coef_load            (coef_load),
      .coef_data            (coef_data),
      .coef_commit          (coef_commit),
      .status_clear         (status_clear),
      .coef_sdo             (coef_sdo),
      .coef_busy            (coef_busy),
      .coef_error           (coef_error),
      .loader_input_swap_s0 (loader_input_swap_s0),
      .loader_section_shadow(loader_section_shadow)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // Fixed-seed xorshift32 stream: the same draws on every run and every simulator.
  tb_xorshift_pkg::xorshift32 rng = new(32'h1234_5678 ^ SEED);

  // Send order of the frame table: section 0 first, b0 b1 b2 a1 a2, each word MSB first.
  function automatic void frame_send_order(input frame_words_t words, ref logic bits[$]);
    bits.delete();
    for (int section = 0; section < SECTIONS; section++)
    for (int word = 0; word < WORDS; word++)
    for (int bit_index = COEF_W - 1; bit_index >= 0; bit_index--)
    bits.push_back(words[section][word][bit_index]);
  endfunction

  function automatic frame_words_t passthrough_words();
    frame_words_t words;
    for (int section = 0; section < SECTIONS; section++) begin
      for (int word = 0; word < WORDS; word++) words[section][word] = '0;
      words[section][0] = COEF_W'(1) << COEF_FRAC;
    end
    return words;
  endfunction

  function automatic frame_words_t random_words();
    frame_words_t words;
    for (int section = 0; section < SECTIONS; section++)
    for (int word = 0; word < WORDS; word++)
    words[section][word] = COEF_W'({rng.next(), rng.next()});
    return words;
  endfunction

  // Reference loader: chain, saturating counter, bad mark, busy countdown, sticky error.
  class loader_model;
    logic [FRAME_BITS-1:0] chain;
    int count;
    bit bad;
    int busy_left;
    bit error;

    function void reset();
      logic bits[$];
      frame_send_order(passthrough_words(), bits);
      chain = '0;
      foreach (bits[index]) chain = {chain[FRAME_BITS-2:0], bits[index]};
      count = 0;
      bad = 0;
      busy_left = 0;
      error = 0;
    endfunction

    function bit busy();
      return busy_left > 0;
    endfunction

    function bit shifts(stim_t stim);
      return stim.load && !busy();
    endfunction

    function int count_with_bit(stim_t stim);
      return shifts(stim) ? ((count < FRAME_BITS + 1) ? count + 1 : count) : count;
    endfunction

    function bit accepts(stim_t stim);
      return stim.commit && !busy() && count_with_bit(stim) == FRAME_BITS && !bad;
    endfunction

    function bit refuses(stim_t stim);
      return busy() && (stim.load || stim.commit);
    endfunction

    function bit rejects(stim_t stim);
      return stim.commit && !busy() && !accepts(stim);
    endfunction

    function logic [SLICE_W-1:0] slice(int section);
      return chain[FRAME_BITS-1-section*SLICE_W-:SLICE_W];
    endfunction

    function void clock(stim_t stim);
      bit accepted = accepts(stim);
      bit error_set = rejects(stim) || refuses(stim);
      int next_count = count_with_bit(stim);
      bit next_bad = bad;
      if (refuses(stim)) next_bad = 1;
      if (stim.commit && !busy()) begin
        next_count = 0;
        next_bad   = 0;
      end
      if (shifts(stim)) chain = {chain[FRAME_BITS-2:0], stim.data};
      count = next_count;
      bad   = next_bad;
      if (accepted) busy_left = SECTIONS;
      else if (busy_left > 0) busy_left--;
      if (error_set) error = 1;
      else if (stim.clear) error = 0;
    endfunction
  endclass

  loader_model model;
  stim_t current_stim;
  longint cycle_count = 0;
  int accepted_count = 0;
  int rejected_count = 0;
  int refused_count = 0;
  int clear_race_count = 0;
  int reset_count = 0;

  // Bench mismatches end the run; +checkers_only counts them instead (tb_verdict_pkg).
  tb_verdict_pkg::bench_verdict verdict = new("tb_opah_coef_loader");
  function automatic void fail(string what);
    verdict.fail(cycle_count, what);
  endfunction

  // Every output against the reference, in the current cycle.
  task automatic check_outputs();
    if (coef_sdo !== model.chain[FRAME_BITS-1])
      fail($sformatf("coef_sdo %b, expected %b", coef_sdo, model.chain[FRAME_BITS-1]));
    if (coef_busy !== model.busy())
      fail($sformatf("coef_busy %b, expected %b", coef_busy, model.busy()));
    if (coef_error !== model.error)
      fail($sformatf("coef_error %b, expected %b", coef_error, model.error));
    if (loader_input_swap_s0 !== (rst_n && model.accepts(current_stim)))
      fail($sformatf(
           "loader_input_swap_s0 %b, expected %b",
           loader_input_swap_s0,
           rst_n && model.accepts(
               current_stim
           )
           ));
    for (int section = 0; section < SECTIONS; section++)
      if (loader_section_shadow[section] !== model.slice(section))
        fail($sformatf(
             "loader_section_shadow[%0d] %h, expected %h",
             section,
             loader_section_shadow[section],
             model.slice(
                 section
             )
             ));
  endtask

  // One clock cycle: drive just after the edge, check mid-cycle and just before the next edge.
  // rst_event 1 asserts rst_n mid-cycle, 2 releases it mid-cycle. The sequences hand each cycle to
  // one driver process, so the cycle body exists once in the simulation model.
  stim_t request_stim;
  int request_rst_event;
  bit request_pending = 0;

  task automatic run_cycle(input stim_t stim, input int rst_event = 0);
    request_stim = stim;
    request_rst_event = rst_event;
    request_pending = 1;
    wait (!request_pending);
  endtask

  initial begin : cycle_driver
    forever begin
      wait (request_pending);
      current_stim = request_stim;
      coef_load = request_stim.load;
      coef_data = request_stim.data;
      coef_commit = request_stim.commit;
      status_clear = request_stim.clear;
      #1;
      if (request_rst_event == 1) begin
        rst_n = 1'b0;
        model.reset();
        reset_count++;
      end else if (request_rst_event == 2) begin
        rst_n = 1'b1;
      end
      #1;
      check_outputs();
      #(2 * HALF_PERIOD - 4);
      check_outputs();
      if (rst_n) begin
        if (model.accepts(request_stim)) accepted_count++;
        if (model.rejects(request_stim)) rejected_count++;
        if (model.refuses(request_stim)) refused_count++;
        if (request_stim.clear && (model.rejects(request_stim) || model.refuses(request_stim)))
          clear_race_count++;
      end
      @(posedge clk);
      #1;
      if (rst_n) model.clock(request_stim);
      cycle_count++;
      if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "FAIL tb_opah_coef_loader: cycle watchdog");
      request_pending = 0;
    end
  end

  function automatic stim_t make_stim(bit load, bit data, bit commit, bit clear);
    stim_t stim;
    stim.load   = load;
    stim.data   = data;
    stim.commit = commit;
    stim.clear  = clear;
    return stim;
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) run_cycle(make_stim(0, 0, 0, 0));
  endtask

  task automatic commit_only(bit clear = 0);
    run_cycle(make_stim(0, 0, 1, clear));
  endtask

  task automatic clear_error();
    run_cycle(make_stim(0, 0, 0, 1));
    if (model.error) fail("bench: error not cleared by the reference");
  endtask

  // Shift a bit list; readback_bits, when given, is what coef_sdo must show at each load.
  task automatic load_bits(input logic bits[$], input logic readback_bits[$],
                           input bit commit_last);
    foreach (bits[index]) begin
      bit last = (index == bits.size() - 1);
      #0;
      if (readback_bits.size() > index && coef_sdo !== readback_bits[index])
        fail($sformatf(
             "readback bit %0d: coef_sdo %b, expected %b", index, coef_sdo, readback_bits[index]));
      run_cycle(make_stim(1, bits[index], commit_last && last, 0));
    end
  endtask

  task automatic load_random_bits(int count, bit commit_last);
    logic bits[$];
    logic none[$];
    for (int index = 0; index < count; index++) bits.push_back(rng.flip());
    load_bits(bits, none, commit_last);
  endtask

  task automatic expect_shadow(input frame_words_t words, input string what);
    for (int section = 0; section < SECTIONS; section++)
      if (loader_section_shadow[section] !== {words[section][0], words[section][1],
        words[section][2], words[section][3], words[section][4]})
        fail($sformatf(
             "%s: section %0d shadow %h, expected b0..a2 %h %h %h %h %h",
             what,
             section,
             loader_section_shadow[section],
             words[section][0],
             words[section][1],
             words[section][2],
             words[section][3],
             words[section][4]
             ));
  endtask

  // Accepted commit: marker in the commit cycle only, busy in exactly the next SECTIONS cycles.
  task automatic expect_accept_sequence();
    for (int busy_cycle = 0; busy_cycle < SECTIONS; busy_cycle++) begin
      #1;
      if (coef_busy !== 1'b1) fail($sformatf("coef_busy low in busy cycle %0d", busy_cycle));
      if (loader_input_swap_s0 !== 1'b0) fail("swap marker in a busy cycle");
      run_cycle(make_stim(0, 0, 0, 0));
    end
    #1;
    if (coef_busy !== 1'b0) fail("coef_busy high after SECTIONS cycles");
  endtask

  // A full frame, committed with its last bit or one clock later, must be accepted.
  // With check_readback, coef_sdo must show the previous frame bit by bit while this one goes in.
  task automatic send_frame(input frame_words_t words, input frame_words_t previous,
                            input bit commit_with_last, input bit check_readback = 1);
    logic bits[$];
    logic readback[$];
    int accepted_before;
    frame_send_order(words, bits);
    if (check_readback) frame_send_order(previous, readback);
    accepted_before = accepted_count;
    if (commit_with_last) begin
      load_bits(bits, readback, 1);
    end else begin
      load_bits(bits, readback, 0);
      commit_only();
    end
    if (accepted_count != accepted_before + 1) fail("a full frame was not accepted");
    expect_shadow(words, "after an accepted frame");
    expect_accept_sequence();
  endtask

  task automatic directed_cases();
    frame_words_t frame_a;
    frame_words_t frame_b;
    frame_words_t frame_c;
    frame_words_t reset_set;
    logic bits[$];
    logic empty[$];
    int errors_before;
    reset_set = passthrough_words();
    frame_a   = random_words();
    frame_b   = random_words();
    frame_c   = random_words();

    // Reset set: shadow slices and the readback are the passthrough frame.
    expect_shadow(reset_set, "after reset");

    // Count 0: a bare commit is rejected.
    commit_only();
    #1;
    if (coef_error !== 1'b1) fail("commit with count 0 did not set coef_error");
    if (coef_busy !== 1'b0) fail("coef_busy after a rejected commit");
    clear_error();

    // Readback after reset: loading frame A shows the passthrough frame on coef_sdo.
    send_frame(frame_a, reset_set, 0);

    // FRAME_BITS - 1, then FRAME_BITS + 1, both with a separate commit.
    load_random_bits(FRAME_BITS - 1, 0);
    commit_only();
    if (!model.error || coef_busy) fail("FRAME_BITS - 1 was not rejected");
    clear_error();
    load_random_bits(FRAME_BITS + 1, 0);
    commit_only();
    if (!model.error || coef_busy) fail("FRAME_BITS + 1 was not rejected");
    clear_error();
    // Far too many: a counter that wrapped instead of saturating would see FRAME_BITS again.
    load_random_bits(FRAME_BITS + (1 << COUNT_W), 0);
    commit_only();
    if (!model.error || coef_busy) fail("FRAME_BITS + 2^COUNT_W bits were not rejected");
    clear_error();
    load_random_bits(3 * FRAME_BITS + 7, 1);
    if (!model.error || coef_busy) fail("3 x FRAME_BITS + 7 bits were not rejected");
    clear_error();

    // Load and commit in one clock at the right count, after random contents.
    send_frame(frame_b, frame_a, 1, 0);
    // Load and commit in one clock one bit early (count FRAME_BITS - 1 with it) and one late.
    load_random_bits(FRAME_BITS - 1, 1);
    if (!model.error || coef_busy) fail("FRAME_BITS - 1 with the commit bit was not rejected");
    clear_error();
    load_random_bits(FRAME_BITS + 1, 1);
    if (!model.error || coef_busy) fail("FRAME_BITS + 1 with the commit bit was not rejected");
    clear_error();
    // Readback of B while C goes in, then of C while A goes in.
    send_frame(frame_b, frame_b, 0, 0);
    send_frame(frame_c, frame_b, 1);

    // Load while busy: refused, not shifted, frame marked bad, coef_error set.
    frame_send_order(frame_c, bits);
    load_bits(bits, empty, 1);
    if (!model.busy()) fail("bench: frame C not accepted");
    run_cycle(make_stim(1, ~bits[bits.size()-1], 0, 0));
    if (!model.error) fail("bench: load while busy not refused by the reference");
    expect_shadow(frame_c, "after a load refused while busy");
    idle(SECTIONS);
    clear_error();
    // The frame after the refusal is marked bad: a full frame commit is rejected.
    load_bits(bits, empty, 1);
    if (coef_busy || !model.error) fail("frame marked bad by a refused load was accepted");
    clear_error();
    // The next frame is clean again.
    send_frame(frame_a, frame_c, 1);

    // Commit while busy: refused, does not restart the counter, marks the frame bad.
    send_frame(frame_b, frame_a, 1);
    // now idle; commit in the middle of a swap
    frame_send_order(frame_c, bits);
    load_bits(bits, empty, 1);
    if (!model.busy()) fail("bench: frame C not accepted");
    run_cycle(make_stim(0, 0, 1, 0));
    if (!model.error) fail("bench: commit while busy not refused by the reference");
    expect_shadow(frame_c, "after a commit refused while busy");
    idle(SECTIONS);
    clear_error();
    load_bits(bits, empty, 1);
    if (coef_busy || !model.error) fail("frame marked bad by a refused commit was accepted");
    clear_error();

    // status_clear racing a new error: the set wins.
    errors_before = clear_race_count;
    run_cycle(make_stim(0, 0, 1, 1));
    #1;
    if (coef_error !== 1'b1) fail("status_clear won over a rejected commit in the same clock");
    send_frame(frame_a, frame_c, 1);
    send_frame(frame_b, frame_a, 1);
    clear_error();
    frame_send_order(frame_c, bits);
    load_bits(bits, empty, 1);
    if (!model.busy()) fail("bench: frame C not accepted");
    run_cycle(make_stim(1, 0, 0, 1));
    #1;
    if (coef_error !== 1'b1) fail("status_clear won over a refused load in the same clock");
    if (clear_race_count != errors_before + 2) fail("bench: clear races not seen");
    idle(SECTIONS);
    clear_error();

    // Reset mid-frame, asynchronous: everything back to the reset set at once, counter cleared.
    load_random_bits(FRAME_BITS / 2, 0);
    run_cycle(make_stim(1, 1, 0, 0), 1);
    expect_shadow(reset_set, "right after reset mid-frame");
    for (int index = 0; index < 4; index++) run_cycle(make_stim(1, index[0], index[1], 1));
    run_cycle(make_stim(0, 0, 0, 0), 2);
    send_frame(frame_a, reset_set, 1);
    // Reset in the middle of a swap.
    load_bits(bits, empty, 1);
    run_cycle(make_stim(0, 0, 0, 0), 1);
    if (coef_busy !== 1'b0) fail("coef_busy survived reset");
    run_cycle(make_stim(0, 0, 0, 0));
    run_cycle(make_stim(0, 0, 0, 0), 2);
    expect_shadow(reset_set, "after reset during a swap");
    send_frame(frame_b, reset_set, 0);
  endtask

  // Random streams: frames of lengths near FRAME_BITS with gaps, commits in and out of busy,
  // clears, and the odd reset.
  task automatic random_cases();
    for (int frame = 0; frame < RANDOM_FRAMES; frame++) begin
      int length;
      int pick = rng.below(10);
      if (pick < 5) length = FRAME_BITS;
      else if (pick == 5) length = FRAME_BITS - 1;
      else if (pick == 6) length = FRAME_BITS + 1;
      else length = rng.below(FRAME_BITS + 8);
      for (int index = 0; index < length; index++) begin
        stim_t stim;
        while (rng.below(
            8
        ) == 0) begin
          stim = make_stim(0, rng.flip(), rng.below(200) == 0, rng.below(50) == 0);
          run_cycle(stim);
        end
        stim = make_stim(1, rng.flip(), 0, rng.below(50) == 0);
        stim.commit = (index == length - 1) && rng.below(2) == 0;
        if (rng.below(5000) == 0) run_cycle(stim, 1);
        else if (!rst_n) run_cycle(stim, 2);
        else run_cycle(stim);
      end
      if (!rst_n) run_cycle(make_stim(0, 0, 0, 0), 2);
      if (!model.busy()) run_cycle(make_stim(0, 0, 1, rng.below(4) == 0));
      // Requests while busy, sometimes.
      for (int busy_cycle = 0; busy_cycle < SECTIONS + 1; busy_cycle++)
      run_cycle(make_stim(rng.below(3) == 0, rng.flip(), rng.below(3) == 0, rng.below(4) == 0));
    end
  endtask

  initial begin
    model = new();
    model.reset();
    coef_load = 0;
    coef_data = 0;
    coef_commit = 0;
    status_clear = 0;
    current_stim = '0;
    rst_n = 1'b0;
    // Start in reset from random initial state, release mid-cycle.
    #(3 * HALF_PERIOD);
    @(posedge clk);
    #1;
    run_cycle(make_stim(0, 0, 0, 0));
    run_cycle(make_stim(0, 0, 0, 0), 2);
    directed_cases();
    random_cases();
    if (accepted_count < 10 || rejected_count < 10 || refused_count < 5 || reset_count < 2)
      fail($sformatf(
           "stimulus too thin: %0d accepted, %0d rejected, %0d refused, %0d resets",
           accepted_count,
           rejected_count,
           refused_count,
           reset_count
           ));
    verdict.require_full_run();
    $display("%s", {
             $sformatf("PASS tb_opah_coef_loader: COEF_W %0d COEF_FRAC %0d SECTIONS %0d seed %0d: ",
                       COEF_W, COEF_FRAC, SECTIONS, SEED),
             $sformatf
             ("%0d cycles, %0d accepted, %0d rejected, %0d refused, %0d clear races, %0d resets",
              cycle_count, accepted_count, rejected_count, refused_count, clear_race_count,
              reset_count)});
    $finish;
  end

endmodule
