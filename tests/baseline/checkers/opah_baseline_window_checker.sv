// opah_baseline_window_checker: bound to every opah_baseline_window. With its own ring of the
// samples admitted since the restart (a flush or the gate's): S the running sum of the last
// min(K, 2^N) (and a plain sum at a ring of 64 or fewer), b = S 2^(A-N), full = K >= 2^N; RAM
// writes exactly at odd admissions ({x_k, x_k-1} at k >> 1), reads exactly at the even ones of the
// read-ahead (N >= 2, k >= 2^N - 2, word ((k + 2 - 2^N) mod 2^A) >> 1). Cover: the window points.
module opah_baseline_window_checker #(
    parameter  int DATA_W       = 16,
    parameter  int AVG_LOG2_MAX = 10,
    localparam int S_W          = DATA_W + AVG_LOG2_MAX,
    localparam int N_W          = $clog2(AVG_LOG2_MAX + 1),
    localparam int RAM_DEPTH    = 1 << (AVG_LOG2_MAX - 1),
    localparam int RAM_ADDR_W   = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1,
    localparam int RAM_WIDTH    = 2 * DATA_W
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         flush_s1,
    input logic                         restart_s1,
    input logic        [       N_W-1:0] avg_log2,
    input logic                         admit_s2,
    input logic signed [    DATA_W-1:0] data_s2,
    input logic                         full,
    input logic signed [       S_W-1:0] sum,
    input logic signed [       S_W-1:0] baseline,
    // the window's RAM ports
    input logic                         ram_wr_en,
    input logic        [RAM_ADDR_W-1:0] ram_wr_addr,
    input logic        [ RAM_WIDTH-1:0] ram_wr_data,
    input logic                         ram_rd_en,
    input logic        [RAM_ADDR_W-1:0] ram_rd_addr
);

  localparam int A = AVG_LOG2_MAX;
  localparam int RING = 1 << A;
  // A plain sum over the window each clock is cheap only for a short ring.
  localparam int PLAIN_SUM_RING = 64;

  // Flops start from random values, so the checks start after two clock edges in reset; a run that
  // never gives them fails at the end.
  bit [1:0] reset_edges_seen;
  bit       checks_on;
  initial reset_edges_seen = '0;
  always @(posedge clk) if (!rst_n) reset_edges_seen <= {reset_edges_seen[0], 1'b1};
  assign checks_on = reset_edges_seen[1];

  // The checker's own window (K since the restart, its ring, its running sum), apart from the
  // unit's RAM and pointers so that it shares none of their faults.
  longint unsigned              admitted_q;
  longint                       sum_q;
  logic signed     [DATA_W-1:0] ring_words_q    [RING];
  logic                         admitted_prev_q;

  // Ring position of an admission index (any sign of offset already folded in).
  function automatic int unsigned ring_at(longint unsigned position);
    return int'(position % longint'(RING));
  endfunction

  // Either restarts the window, and wins over an admission in the same clock.
  logic            restart;
  logic            admission;
  int unsigned     window_size;
  longint unsigned admission_index;
  longint          leaving;
  longint          plain_sum;
  longint          expect_baseline;
  assign restart = flush_s1 || restart_s1;
  assign admission = admit_s2 && !restart;
  assign window_size = 1 << avg_log2;
  assign admission_index = admitted_q;
  assign leaving = admitted_q >= longint'(window_size) ? longint'(ring_words_q[ring_at(
      admitted_q-longint'(window_size)
  )]) : 0;
  assign expect_baseline = sum_q <<< (A - int'(avg_log2));

  always_comb begin
    plain_sum = 0;
    if (RING <= PLAIN_SUM_RING) begin
      for (int back = 1; back <= RING; back++) begin
        if (back <= int'(window_size) && longint'(back) <= longint'(admitted_q)) begin
          plain_sum += longint'(ring_words_q[ring_at(admitted_q-longint'(back))]);
        end
      end
    end
  end

  // The ring needs no reset: a word is used only once written since the restart.
  always_ff @(posedge clk) begin
    if (rst_n && admission) ring_words_q[ring_at(admission_index)] <= data_s2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted_q      <= 0;
      sum_q           <= 0;
      admitted_prev_q <= 1'b0;
    end else begin
      admitted_prev_q <= admission;
      if (restart) begin
        admitted_q <= 0;
        sum_q      <= 0;
      end else if (admission) begin
        admitted_q <= admitted_q + 1;
        sum_q      <= sum_q + longint'(data_s2) - leaving;
      end
    end
  end

  a_full :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      full == (admitted_q >= longint'(window_size)))
  else $error("window: full %0b after %0d admissions, N = %0d", full, admitted_q, avg_log2);

  a_running_sum :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) longint'(sum) == sum_q)
  else
    $error(
        "window: S = %0d, the last min(K, 2^N) admitted samples sum to %0d (K %0d, N %0d)",
        sum,
        sum_q,
        admitted_q,
        avg_log2
    );

  a_plain_sum :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      RING > PLAIN_SUM_RING || longint'(sum) == plain_sum)
  else $error("window: S = %0d, the plain sum over the window %0d", sum, plain_sum);

  a_baseline :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      longint'(baseline) == expect_baseline)
  else $error("window: b = %0d, S 2^(A-N) = %0d", baseline, expect_baseline);

  a_n_range :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) int'(avg_log2) <= A)
  else $error("window: N = %0d above AVG_LOG2_MAX = %0d", avg_log2, A);

  // Write combining halves the RAM writes: exactly the odd admissions write, word {x_k, x_k-1} at
  // (k mod 2^A) >> 1.
  logic                  expect_write;
  logic [RAM_ADDR_W-1:0] expect_wr_addr;
  logic [ RAM_WIDTH-1:0] expect_wr_data;
  assign expect_write   = admission && admission_index[0];
  assign expect_wr_addr = RAM_ADDR_W'(ring_at(admission_index) >> 1);
  assign expect_wr_data = {data_s2, ring_words_q[ring_at(admission_index+longint'(RING)-1)]};

  a_write_odd :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) ram_wr_en == expect_write)
  else
    $error(
        "window: RAM write %0b at admission %0d (admitted %0b)",
        ram_wr_en,
        admission_index,
        admission
    );

  a_write_word :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      ram_wr_en |-> ram_wr_addr == expect_wr_addr && ram_wr_data == expect_wr_data)
  else
    $error(
        "window: RAM write of %h at %0d, admission %0d gives %h at %0d",
        ram_wr_data,
        ram_wr_addr,
        admission_index,
        expect_wr_data,
        expect_wr_addr
    );

  // The macro's read data lands late, so the leaving pair is read two admissions ahead: exactly
  // the even admissions of the read-ahead read, at the word of k + 2 - 2^N.
  logic                  expect_read;
  logic [RAM_ADDR_W-1:0] expect_rd_addr;
  assign expect_read = admission && !admission_index[0] && int'(avg_log2) >= 2
      && admission_index + 2 >= longint'(window_size);
  assign expect_rd_addr = RAM_ADDR_W'(ring_at(
      admission_index + 2 + longint'(RING) - longint'(window_size)
  ) >> 1);

  a_read_even :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) ram_rd_en == expect_read)
  else
    $error(
        "window: RAM read %0b at admission %0d (admitted %0b, N %0d)",
        ram_rd_en,
        admission_index,
        admission,
        avg_log2
    );

  a_read_address :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      ram_rd_en |-> ram_rd_addr == expect_rd_addr)
  else
    $error(
        "window: RAM read at %0d, admission %0d gives %0d",
        ram_rd_addr,
        admission_index,
        expect_rd_addr
    );

  // ---------------------------------------------------------------------------------------------
  // Cover points of the test plan.

  typedef enum int {
    C_N_ZERO,
    C_N_ONE,
    C_N_MAX,
    C_RING_WRAP,
    C_FILL_COMPLETE,
    C_LEAVE_ODD_AFTER_GAP,
    C_ADMIT_BACK_TO_BACK,
    C_SUM_EXTREME,
    COVER_COUNT
  } cover_point_e;

  localparam longint SUM_EXTREME = longint'(1) <<< (S_W - 2);

  logic is_full;
  assign is_full = admitted_q >= longint'(window_size);

  logic [COVER_COUNT-1:0] cover_now;
  assign cover_now[C_N_ZERO] = admission && is_full && avg_log2 == '0;
  assign cover_now[C_N_ONE] = admission && is_full && avg_log2 == N_W'(1);
  assign cover_now[C_N_MAX] = admission && is_full && int'(avg_log2) == A;
  assign cover_now[C_RING_WRAP] = admission && int'(avg_log2) == A && ring_at(
      admission_index
  ) == RING - 1;
  assign cover_now[C_FILL_COMPLETE] = admission && admission_index + 1 == longint'(window_size);
  assign cover_now[C_LEAVE_ODD_AFTER_GAP] = admission && is_full && admission_index[0]
      && int'(avg_log2) >= 2 && !admitted_prev_q;
  assign cover_now[C_ADMIT_BACK_TO_BACK] = admission && is_full && admitted_prev_q
      && int'(avg_log2) >= 2;
  assign cover_now[C_SUM_EXTREME] = longint'(sum) >= SUM_EXTREME || longint'(sum) <= -SUM_EXTREME;

  logic cover_on;
  assign cover_on = checks_on && rst_n;

  // The simulator runs no action block of a cover property, so the hits are also counted here.
  int unsigned cover_hits[COVER_COUNT];
  initial cover_hits = '{default: 0};
  always @(posedge clk) begin
    if (cover_on) begin
      for (int point = 0; point < COVER_COUNT; point++) begin
        if (cover_now[point]) cover_hits[point] <= cover_hits[point] + 1;
      end
    end
  end

  c_n_zero :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_N_ZERO]);
  c_n_one :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_N_ONE]);
  c_n_max :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_N_MAX]);
  c_ring_wrap :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_RING_WRAP]);
  c_fill_complete :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_FILL_COMPLETE]);
  c_leave_odd_after_gap :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_LEAVE_ODD_AFTER_GAP]);
  c_admit_back_to_back :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_ADMIT_BACK_TO_BACK]);
  c_sum_extreme :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_SUM_EXTREME]);

  final begin
    cover_point_e point;
    string name;
    if (!checks_on) $error("%m: never two clock edges in reset, nothing was checked");
    point = point.first();
    for (int point_index = 0; point_index < COVER_COUNT; point_index++) begin
      name = point.name();
      $display("COVER %m c_%s %0d", name.substr(2, name.len() - 1).tolower(),
               cover_hits[point_index]);
      point = point.next();
    end
  end

endmodule
