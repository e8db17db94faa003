// tb_opah_trapezoid_accum: unit bench of the two accumulators against exact sums reduced modulo
// 2^W (Widths, Why modular accumulation is exact): p is the sum of every d since the restart,
// held as a P_W-bit word; S is the sum of every R = p 2^DECAY_FRAC + Mi d, with p that word
// sign-extended, held as an S_W-bit word. In each clock with a valid s3 slot the sum given to the
// scales must be that S reduced modulo 2^S_W; the scale's load and the registered trapezoid valid
// are compared in every clock. Slots are driven as the multiply gives them and as independent
// random words, with long full-scale runs of one sign that wrap both words, flushes and resets.
module tb_opah_trapezoid_accum #(
    parameter int DATA_W = 16,
    parameter int RISE_MAX = 256,
    parameter int FLAT_MAX = 256,
    parameter int DECAY_W = 24,
    parameter int DECAY_FRAC = 8,
    parameter int SEED = 1
);

  import tb_xorshift_pkg::*;
  import tb_verdict_pkg::*;

  localparam int D_W = opah_trapezoid_pkg::d_w(DATA_W);
  localparam int P_W = opah_trapezoid_pkg::p_w(DATA_W, RISE_MAX);
  localparam int MD_W = opah_trapezoid_pkg::md_w(DECAY_W, DATA_W);
  localparam int S_W = opah_trapezoid_pkg::s_w(DATA_W, RISE_MAX, FLAT_MAX, DECAY_W, DECAY_FRAC);
  localparam int EXACT_W = 128;
  localparam longint D_SPEC_MAX = (longint'(1) << (DATA_W + 1)) - 2;
  localparam longint D_WORD_MAX = (longint'(1) << (D_W - 1)) - 1;
  localparam longint D_WORD_MIN = -(longint'(1) << (D_W - 1));
  localparam longint M_ALL_ONES = (longint'(1) << DECAY_W) - 1;
  localparam longint MD_WORD_MAX = (longint'(1) << (MD_W - 1)) - 1;
  localparam longint MD_WORD_MIN = -(longint'(1) << (MD_W - 1));
  localparam int HALF_PERIOD = 5;
  localparam int DRIVE_DELAY = 1;
  localparam int CHECK_DELAY = 2 * HALF_PERIOD - 2;
  localparam int PHASES = 60;
  localparam int PHASE_CYCLES = 2000;
  localparam int FULL_SCALE_CYCLES = 20000;
  localparam longint WATCHDOG_CYCLES = 600000;

  typedef logic signed [EXACT_W-1:0] exact_t;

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

  typedef enum int {
    DRIVE_PIPELINE,
    DRIVE_RANDOM,
    DRIVE_FULL_SCALE
  } drive_t;

  logic                  clk;
  logic                  rst_n;
  logic                  input_all_flush_s1;
  slot2_t                comb_accum_slot_s2;
  slot3_t                mult_accum_slot_s3;
  logic signed [S_W-1:0] accum_scale_sum_s3;
  logic                  accum_scale_load_s3;
  logic                  accum_out_valid_s4;

  opah_trapezoid_accum #(
      .DATA_W    (DATA_W),
      .RISE_MAX  (RISE_MAX),
      .FLAT_MAX  (FLAT_MAX),
      .DECAY_W   (DECAY_W),
      .DECAY_FRAC(DECAY_FRAC),
      .slot2_t   (slot2_t),
      .slot3_t   (slot3_t)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .input_all_flush_s1 (input_all_flush_s1),
      .comb_accum_slot_s2 (comb_accum_slot_s2),
      .mult_accum_slot_s3 (mult_accum_slot_s3),
      .accum_scale_sum_s3 (accum_scale_sum_s3),
      .accum_scale_load_s3(accum_scale_load_s3),
      .accum_out_valid_s4 (accum_out_valid_s4)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // The cycle watchdog: clocks since time 0, whatever the stimulus is waiting for.
  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL tb_opah_trapezoid_accum: watchdog after %0d clocks", WATCHDOG_CYCLES);
  end

  xorshift32 rng = new(32'h71c3_0e5d ^ SEED);
  bench_verdict verdict = new("tb_opah_trapezoid_accum");

  // The reference: the exact sums since the last restart, never reduced; and the registered
  // trapezoid valid.
  exact_t p_exact = '0;
  exact_t s_exact = '0;
  bit expect_out_valid = 1'b0;
  bit out_valid_known = 1'b0;
  // The multiply as the pipeline has it: the s3 slot of the next clock.
  slot3_t next_s3 = '0;
  longint pipeline_decay = 0;

  longint cycle_count = 0;
  longint sums_checked = 0;
  longint p_wrapped_sums = 0;
  longint s_wrapped_sums = 0;
  longint p_top_bit_sums = 0;
  longint hold_cycles = 0;
  longint flush_count = 0;
  longint flush_with_slots = 0;
  longint reset_count = 0;
  longint full_scale_runs = 0;

  function automatic void fail(string what);
    verdict.fail(cycle_count, what);
  endfunction

  // The W-bit two's complement word of an exact value: the residue modulo 2^W in
  // [-2^(W-1), 2^(W-1) - 1].
  function automatic exact_t reduce(exact_t value, int width);
    return (value <<< (EXACT_W - width)) >>> (EXACT_W - width);
  endfunction

  // R as the s adder forms it: the P_W-bit p word sign-extended, shifted by the fraction bits,
  // plus the product word.
  function automatic exact_t r_term(exact_t md);
    return (reduce(p_exact, P_W) <<< DECAY_FRAC) + md;
  endfunction

  // One clock: both slots and flush just after the edge; the scale's load and, with it, the sum
  // compared just before the next edge together with the trapezoid valid the last edge
  // registered; then the reference takes the edge.
  task automatic run_cycle(slot2_t s2, slot3_t s3, bit flush);
    exact_t md;
    exact_t expected_sum;
    bit expected_load;
    @(posedge clk);
    #(DRIVE_DELAY);
    comb_accum_slot_s2 = s2;
    mult_accum_slot_s3 = s3;
    input_all_flush_s1 = flush;
    #(CHECK_DELAY - DRIVE_DELAY);
    md = EXACT_W'(s3.data);
    expected_load = s3.valid && !flush;
    expected_sum = reduce(s_exact + r_term(md), S_W);
    if (accum_scale_load_s3 !== expected_load)
      fail($sformatf(
           "scale load %b, expected %b (s3 valid %b, flush %b)",
           accum_scale_load_s3,
           expected_load,
           s3.valid,
           flush
           ));
    if (out_valid_known && accum_out_valid_s4 !== expect_out_valid)
      fail($sformatf("trapezoid valid %b, expected %b", accum_out_valid_s4, expect_out_valid));
    if (expected_load) begin
      sums_checked++;
      if (reduce(p_exact, P_W) != p_exact) p_wrapped_sums++;
      if (reduce(s_exact + r_term(md), S_W) != s_exact + r_term(md)) s_wrapped_sums++;
      if (reduce(
              p_exact, P_W
          ) >= exact_t'(1) <<< (P_W - 2) || reduce(
              p_exact, P_W
          ) < -(exact_t'(1) <<< (P_W - 2)))
        p_top_bit_sums++;
      if (EXACT_W'(accum_scale_sum_s3) !== expected_sum)
        fail($sformatf(
             "sum %0d, expected %0d (exact %0d, p word %0d, Mi d %0d)",
             accum_scale_sum_s3,
             expected_sum,
             s_exact + r_term(
                 md
             ),
             reduce(
                 p_exact, P_W
             ),
             md
             ));
    end
    if (!s2.valid && !s3.valid && !flush) hold_cycles++;
    // The edge: a flush acting restarts both accumulators and drops both slots.
    out_valid_known  = 1'b1;
    expect_out_valid = expected_load;
    if (flush) begin
      flush_count++;
      if (s2.valid || s3.valid) flush_with_slots++;
      p_exact = '0;
      s_exact = '0;
    end else begin
      if (s3.valid) s_exact = s_exact + r_term(md);
      if (s2.valid) p_exact = p_exact + EXACT_W'(s2.data);
    end
    cycle_count++;
  endtask

  // Reset in the middle of a clock with valid slots in; the trapezoid valid low in reset; both
  // accumulators 0 after it.
  task automatic run_reset(int cycles);
    reset_count++;
    @(posedge clk);
    #(DRIVE_DELAY);
    comb_accum_slot_s2 = '{valid: 1'b1, trig: 1'b0, data: D_W'(D_SPEC_MAX)};
    mult_accum_slot_s3 = '{valid: 1'b1, trig: 1'b0, data: MD_W'(MD_WORD_MAX)};
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    #(1);
    if (accum_out_valid_s4 !== 1'b0) fail("trapezoid valid high in reset");
    repeat (cycles) begin
      @(posedge clk);
      #(CHECK_DELAY);
      if (accum_out_valid_s4 !== 1'b0) fail("trapezoid valid high in reset");
      cycle_count++;
    end
    @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    comb_accum_slot_s2 = '0;
    mult_accum_slot_s3 = '0;
    p_exact = '0;
    s_exact = '0;
    next_s3 = '0;
    expect_out_valid = 1'b0;
    cycle_count++;
  endtask

  function automatic longint random_d(bit full_word);
    case (rng.below(
        6
    ))
      0: return full_word ? D_WORD_MIN : -D_SPEC_MAX;
      1: return full_word ? D_WORD_MAX : D_SPEC_MAX;
      2: return longint'(rng.between(-3, 3));
      default:
      return full_word ? rng.between_wide(
          D_WORD_MIN, D_WORD_MAX
      ) : rng.between_wide(
          -D_SPEC_MAX, D_SPEC_MAX
      );
    endcase
  endfunction

  function automatic longint random_md();
    case (rng.below(
        6
    ))
      0: return MD_WORD_MIN;
      1: return MD_WORD_MAX;
      2: return longint'(rng.between(-3, 3));
      default: return rng.between_wide(MD_WORD_MIN, MD_WORD_MAX);
    endcase
  endfunction

  // One phase of one drive: valid_permille the chance of a valid slot in, flush_per_million of a
  // flush.
  task automatic phase(drive_t drive, int cycles, int valid_permille, int flush_per_million,
                       int sign);
    slot2_t s2;
    slot3_t s3;
    bit     flush;
    for (int index = 0; index < cycles; index++) begin
      flush = int'(rng.below(1000000)) < flush_per_million;
      s2.valid = int'(rng.below(1000)) < valid_permille;
      s2.trig = rng.flip();
      case (drive)
        DRIVE_PIPELINE: begin
          // As the multiply gives it: s3 is the last clock's s2 with Mi d, emptied by a flush.
          s2.data = D_W'(random_d(1'b0));
          s3 = next_s3;
          next_s3.valid = s2.valid && !flush;
          next_s3.trig = s2.trig;
          next_s3.data = MD_W'(longint'(s2.data) * pipeline_decay);
        end
        DRIVE_RANDOM: begin
          s2.data  = D_W'(random_d(1'b1));
          s3.valid = int'(rng.below(1000)) < valid_permille;
          s3.trig  = rng.flip();
          s3.data  = MD_W'(random_md());
        end
        default: begin
          // Full scale of one sign, the largest product of the filter's ranges now and then the
          // word's end.
          s2.data =
              D_W'((rng.below(4) == 0) ? (sign > 0 ? D_WORD_MAX : D_WORD_MIN) : sign * D_SPEC_MAX);
          s3.valid = int'(rng.below(1000)) < valid_permille;
          s3.trig = 1'b0;
          s3.data = MD_W'((rng.below(4) == 0) ? (sign > 0 ? MD_WORD_MAX : MD_WORD_MIN) :
                          sign * D_SPEC_MAX * M_ALL_ONES);
        end
      endcase
      if (drive != DRIVE_PIPELINE) next_s3 = '0;
      run_cycle(s2, s3, flush);
    end
  endtask

  task automatic directed_cases();
    slot2_t s2;
    slot3_t s3;
    // One d, then only empty slots: p and S hold; then an s3 slot alone adds R once.
    s2 = '{valid: 1'b1, trig: 1'b1, data: D_W'(3)};
    s3 = '{valid: 1'b0, trig: 1'b0, data: MD_W'(0)};
    run_cycle(s2, s3, 1'b0);
    s2.valid = 1'b0;
    repeat (5) run_cycle(s2, s3, 1'b0);
    s3 = '{valid: 1'b1, trig: 1'b0, data: MD_W'(-7)};
    run_cycle(s2, s3, 1'b0);
    s3.valid = 1'b0;
    repeat (3) run_cycle(s2, s3, 1'b0);
    s3 = '{valid: 1'b1, trig: 1'b0, data: MD_W'(11)};
    run_cycle(s2, s3, 1'b0);
    // Both slots in a flush's clock, a flush held for three clocks, then a sum from zero.
    s2 = '{valid: 1'b1, trig: 1'b0, data: D_W'(D_SPEC_MAX)};
    s3 = '{valid: 1'b1, trig: 1'b0, data: MD_W'(MD_WORD_MAX)};
    run_cycle(s2, s3, 1'b1);
    repeat (2) run_cycle(s2, s3, 1'b1);
    run_cycle(s2, s3, 1'b0);
    run_cycle(s2, s3, 1'b0);
    s2.valid = 1'b0;
    run_cycle(s2, s3, 1'b1);
    run_cycle(s2, s3, 1'b0);
  endtask

  initial begin
    drive_t drive;
    input_all_flush_s1 = 1'b0;
    comb_accum_slot_s2 = '0;
    mult_accum_slot_s3 = '0;
    // From random initial state: reset asserted at once, released after a few clocks.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    directed_cases();
    // Long full-scale runs of each sign with no flush, at the filter's products and as slots
    // come in every clock or with gaps.
    for (int run = 0; run < 4; run++) begin
      full_scale_runs++;
      phase(DRIVE_FULL_SCALE, FULL_SCALE_CYCLES, (run < 2) ? 1000 : 700, 0,
            (run % 2 == 1) ? -1 : 1);
    end
    for (int index = 0; index < PHASES; index++) begin
      pipeline_decay = (rng.below(4) == 0) ? M_ALL_ONES : rng.between_wide(0, M_ALL_ONES);
      case (rng.below(
          3
      ))
        0: drive = DRIVE_PIPELINE;
        1: drive = DRIVE_RANDOM;
        default: drive = DRIVE_FULL_SCALE;
      endcase
      if (index % 10 == 9) run_reset(1 + int'(rng.below(3)));
      phase(drive, PHASE_CYCLES, 300 + int'(rng.below(701)), 3000, rng.flip() ? 1 : -1);
    end
    directed_cases();
    if (p_wrapped_sums == 0 || s_wrapped_sums == 0 || p_top_bit_sums == 0 || flush_count < 100 ||
        flush_with_slots == 0 || reset_count < 3 || hold_cycles == 0)
      fail("stimulus too thin: a corner case was not reached");
    verdict.require_full_run();
    $display("%s", {
             $sformatf("PASS tb_opah_trapezoid_accum: P_W %0d, S_W %0d, D_W %0d, MD_W %0d, ", P_W,
                       S_W, D_W, MD_W),
             $sformatf("DECAY_FRAC %0d, seed %0d: %0d cycles, %0d sums checked (%0d with the p ",
                       DECAY_FRAC, SEED, cycle_count, sums_checked, p_wrapped_sums),
             $sformatf("word wrapped, %0d with the S word wrapped, %0d with p's top bit in use), ",
                       s_wrapped_sums, p_top_bit_sums),
             $sformatf("%0d full-scale runs of %0d clocks, %0d clocks with both slots empty, ",
                       full_scale_runs, FULL_SCALE_CYCLES, hold_cycles),
             $sformatf("%0d flushes (%0d with a valid slot), %0d resets", flush_count,
                       flush_with_slots, reset_count)});
    $finish;
  end

endmodule
