// tb_opah_trapezoid_pz_mult: unit bench of the pole-zero multiply against the bench's plain
// product (Pole-zero multiply): slot s3 after each edge carries Mi d of the s2 slot before it,
// valid and trig as the slot in (trig only with valid), empty after a flush acting or a reset.
// Directed extremes of Mi and d, then random products; with EXHAUSTIVE every d against every Mi.
module tb_opah_trapezoid_pz_mult #(
    parameter int DATA_W = 16,
    parameter int DECAY_W = 24,
    parameter bit EXHAUSTIVE = 0,
    parameter int SEED = 1
);

  import tb_xorshift_pkg::*;
  import tb_verdict_pkg::*;

  localparam int D_W = opah_trapezoid_pkg::d_w(DATA_W);
  localparam int MD_W = opah_trapezoid_pkg::md_w(DECAY_W, DATA_W);
  // d never leaves +-(2^(DATA_W+1) - 2) in the filter (Widths); the word's own ends are driven too.
  localparam longint D_SPEC_MAX = (longint'(1) << (DATA_W + 1)) - 2;
  localparam longint D_WORD_MAX = (longint'(1) << (D_W - 1)) - 1;
  localparam longint D_WORD_MIN = -(longint'(1) << (D_W - 1));
  localparam longint M_ALL_ONES = (longint'(1) << DECAY_W) - 1;
  localparam int HALF_PERIOD = 5;
  localparam int DRIVE_DELAY = 1;
  localparam int CHECK_DELAY = 2 * HALF_PERIOD - 2;
  localparam int RANDOM_CYCLES = 200000;
  localparam longint WATCHDOG_CYCLES = EXHAUSTIVE ? 6000000 : 600000;

  typedef struct packed {
    logic                  valid;
    logic                  trig;
    logic signed [D_W-1:0] data;
  } slot2_t;

  typedef struct packed {
    logic                   valid;
    logic                   trig;
    logic signed [MD_W-1:0] data;
  } slot3_t;

  logic                 clk;
  logic                 rst_n;
  logic                 input_all_flush_s1;
  logic   [DECAY_W-1:0] settings_mult_decay;
  slot2_t               comb_mult_slot_s2;
  slot3_t               mult_all_slot_s3;

  opah_trapezoid_pz_mult #(
      .DATA_W (DATA_W),
      .DECAY_W(DECAY_W),
      .slot2_t(slot2_t),
      .slot3_t(slot3_t)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .input_all_flush_s1 (input_all_flush_s1),
      .settings_mult_decay(settings_mult_decay),
      .comb_mult_slot_s2  (comb_mult_slot_s2),
      .mult_all_slot_s3   (mult_all_slot_s3)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // The cycle watchdog: clocks since time 0, whatever the stimulus is waiting for.
  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL tb_opah_trapezoid_pz_mult: watchdog after %0d clocks", WATCHDOG_CYCLES);
  end

  xorshift32 rng = new(32'h2b7e_9a41 ^ SEED);
  bench_verdict verdict = new("tb_opah_trapezoid_pz_mult");

  // The slot s3 that the last edge should have left.
  bit expect_valid = 1'b0;
  bit expect_trig = 1'b0;
  longint expect_product = 0;
  longint expect_d = 0;
  longint expect_m = 0;
  bit expect_known = 1'b0;

  longint cycle_count = 0;
  longint products_checked = 0;
  longint extreme_products = 0;
  longint zero_m_products = 0;
  longint all_ones_products = 0;
  longint d_end_products = 0;
  longint empty_checked = 0;
  longint flush_drops = 0;
  longint reset_count = 0;

  function automatic void fail(string what);
    verdict.fail(cycle_count, what);
  endfunction

  task automatic check_slot();
    longint got;
    if (!expect_known) return;
    if (mult_all_slot_s3.valid !== expect_valid)
      fail($sformatf("slot s3 valid %b, expected %b", mult_all_slot_s3.valid, expect_valid));
    if (mult_all_slot_s3.trig !== expect_trig)
      fail($sformatf(
           "slot s3 trig %b, expected %b (valid %b)",
           mult_all_slot_s3.trig,
           expect_trig,
           expect_valid
           ));
    if (expect_valid) begin
      got = longint'(mult_all_slot_s3.data);
      products_checked++;
      if (got !== expect_product)
        fail($sformatf(
             "Mi %0d x d %0d: product %0d, expected %0d", expect_m, expect_d, got, expect_product));
    end else begin
      empty_checked++;
    end
  endtask

  // One clock: the s2 slot and the decay word just after the edge, slot s3 compared just before
  // the next edge (what the last edge registered), then the reference takes the edge.
  task automatic run_cycle(bit valid, bit trig, longint d, longint m, bit flush);
    @(posedge clk);
    #(DRIVE_DELAY);
    comb_mult_slot_s2.valid = valid;
    comb_mult_slot_s2.trig = trig;
    comb_mult_slot_s2.data = D_W'(d);
    settings_mult_decay = DECAY_W'(m);
    input_all_flush_s1 = flush;
    #(CHECK_DELAY - DRIVE_DELAY);
    check_slot();
    expect_known = 1'b1;
    expect_valid = valid && !flush;
    expect_trig  = valid && trig && !flush;
    if (valid && flush) flush_drops++;
    if (valid && !flush) begin
      expect_d = d;
      expect_m = m;
      expect_product = d * m;
      if (m == 0) zero_m_products++;
      if (m == M_ALL_ONES) all_ones_products++;
      if (d == D_WORD_MIN || d == D_WORD_MAX || d == D_SPEC_MAX || d == -D_SPEC_MAX)
        d_end_products++;
    end
    cycle_count++;
  endtask

  // Reset in the middle of a clock with a valid slot in: slot s3 empty at once and after release.
  task automatic run_reset(int cycles);
    reset_count++;
    @(posedge clk);
    #(DRIVE_DELAY);
    comb_mult_slot_s2.valid = 1'b1;
    comb_mult_slot_s2.trig  = 1'b1;
    comb_mult_slot_s2.data  = D_W'(random_d());
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    #(1);
    if (mult_all_slot_s3.valid !== 1'b0 || mult_all_slot_s3.trig !== 1'b0)
      fail("slot s3 not empty in reset");
    repeat (cycles) begin
      @(posedge clk);
      #(CHECK_DELAY);
      if (mult_all_slot_s3.valid !== 1'b0 || mult_all_slot_s3.trig !== 1'b0)
        fail("slot s3 not empty in reset");
      cycle_count++;
    end
    @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    comb_mult_slot_s2.valid = 1'b0;
    comb_mult_slot_s2.trig = 1'b0;
    expect_valid = 1'b0;
    expect_trig = 1'b0;
    #(CHECK_DELAY - DRIVE_DELAY);
    check_slot();
    cycle_count++;
  endtask

  function automatic longint random_d();
    case (rng.below(
        8
    ))
      0: return D_WORD_MIN + longint'(rng.below(3));
      1: return D_WORD_MAX - longint'(rng.below(3));
      2: return longint'(rng.between(-4, 4));
      default: return rng.between_wide(-D_SPEC_MAX, D_SPEC_MAX);
    endcase
  endfunction

  function automatic longint random_m();
    case (rng.below(
        8
    ))
      0: return M_ALL_ONES - longint'(rng.below(3));
      1: return longint'(rng.below(4));
      2: return longint'(1) << rng.below(DECAY_W);
      default: return rng.between_wide(0, M_ALL_ONES);
    endcase
  endfunction

  task automatic directed_cases();
    longint d_values[$];
    longint m_values[$];
    d_values = '{D_WORD_MIN, D_WORD_MIN + 1, -D_SPEC_MAX, -2, -1, 0, 1, 2, D_SPEC_MAX, D_WORD_MAX};
    for (int bit_index = 0; bit_index < D_W - 1; bit_index++) begin
      d_values.push_back(longint'(1) << bit_index);
      d_values.push_back(-(longint'(1) << bit_index));
    end
    m_values = '{0, 1, 2, 3, M_ALL_ONES, M_ALL_ONES - 1};
    for (int bit_index = 0; bit_index < DECAY_W; bit_index++) begin
      m_values.push_back(longint'(1) << bit_index);
      m_values.push_back(M_ALL_ONES ^ (longint'(1) << bit_index));
    end
    // Alternating bit patterns of M.
    m_values.push_back(M_ALL_ONES & 64'h5555_5555_5555_5555);
    m_values.push_back(M_ALL_ONES & 64'haaaa_aaaa_aaaa_aaaa);
    foreach (m_values[m_index]) begin
      foreach (d_values[d_index]) begin
        run_cycle(1'b1, rng.flip(), d_values[d_index], m_values[m_index], 1'b0);
        extreme_products++;
      end
    end
    // The product holds through empty slots: a gap, then a valid slot again.
    run_cycle(1'b1, 1'b1, D_SPEC_MAX, M_ALL_ONES, 1'b0);
    repeat (3) run_cycle(1'b0, 1'b1, 0, 0, 1'b0);
    run_cycle(1'b1, 1'b0, -D_SPEC_MAX, M_ALL_ONES, 1'b0);
    // A flush drops the slot in its clock, also back to back.
    run_cycle(1'b1, 1'b1, 5, 7, 1'b1);
    run_cycle(1'b1, 1'b1, 5, 7, 1'b1);
    run_cycle(1'b1, 1'b1, -5, 7, 1'b0);
    run_cycle(1'b0, 1'b0, 0, 0, 1'b1);
  endtask

  // Every d of the word against every Mi, a new Mi in every clock so that the decay word of the
  // s2 clock is the one multiplied.
  task automatic exhaustive_cases();
    for (longint d = D_WORD_MIN; d <= D_WORD_MAX; d++) begin
      for (longint step = 0; step <= M_ALL_ONES; step++) begin
        // An odd stride visits every Mi once per d, in an order that changes every clock.
        run_cycle(1'b1, step[0], d, (step * 40503 + d) & M_ALL_ONES, 1'b0);
      end
    end
  endtask

  task automatic random_cases();
    int valid_permille = 900;
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      if (index % 1000 == 0) valid_permille = 300 + int'(rng.below(701));
      if (rng.below(40000) == 0) run_reset(1 + int'(rng.below(3)));
      else
        run_cycle(int'(rng.below(1000)) < valid_permille, rng.flip(), random_d(), random_m(),
                  rng.below(100) == 0);
    end
  endtask

  initial begin
    string exhaustive_text;
    input_all_flush_s1 = 1'b0;
    settings_mult_decay = '0;
    comb_mult_slot_s2 = '0;
    // From random initial state: reset asserted at once, released after a few clocks.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    directed_cases();
    if (EXHAUSTIVE) exhaustive_cases();
    random_cases();
    run_reset(2);
    directed_cases();
    if (zero_m_products == 0 || all_ones_products == 0 || d_end_products == 0 ||
        flush_drops < 100 || reset_count < 3)
      fail("stimulus too thin: a corner case was not reached");
    verdict.require_full_run();
    if (EXHAUSTIVE) exhaustive_text = ", every pair of the words";
    else exhaustive_text = "";
    $display("%s", {
             $sformatf("PASS tb_opah_trapezoid_pz_mult: %0d x %0d bits (d x Mi), seed %0d: ", D_W,
                       DECAY_W, SEED),
             $sformatf("%0d cycles, %0d products checked (%0d directed extremes, %0d at Mi = 0, ",
                       cycle_count, products_checked, extreme_products, zero_m_products),
             $sformatf("%0d at Mi all ones, %0d at a range end of d%s), %0d empty slots, ",
                       all_ones_products, d_end_products, exhaustive_text, empty_checked),
             $sformatf("%0d slots dropped by a flush, %0d resets", flush_drops, reset_count)});
    $finish;
  end

endmodule
