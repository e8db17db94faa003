// opah_baseline_guard_checker: bound to every opah_baseline_guard. With its own history of the s1
// slots, admit marks, withdraws and flushes: s2 is the s1 slot of G clocks earlier (trig only
// with a sample), empty after a flush or reset in between, admitted only if admitted in s1 and
// withdrawn in none of the G clocks after. Cover points: G = 0 and G = PRE_GUARD_MAX (full line)
// with a withdraw, a withdraw clearing an admissible entry, a flush with a sample in the line.
module opah_baseline_guard_checker #(
    parameter  int DATA_W        = 16,
    parameter  int PRE_GUARD_MAX = 31,
    localparam int G_W           = $clog2(PRE_GUARD_MAX + 1)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            slot_valid_s1,
    input logic                            slot_trig_s1,
    input logic signed [       DATA_W-1:0] slot_data_s1,
    input logic                            flush_s1,
    input logic                            withdraw_s1,
    input logic                            admit_s1,
    input logic        [          G_W-1:0] guard,
    input logic                            s2_valid,
    input logic                            s2_trig,
    input logic                            s2_admit,
    input logic signed [       DATA_W-1:0] s2_data,
    // the unit's line: entry j is bit j - 1
    input logic        [PRE_GUARD_MAX-1:0] line_valid_q,
    input logic        [PRE_GUARD_MAX-1:0] line_admit_q
);

  // Flops start from random values, so the checks start after two clock edges in reset; a run that
  // never gives them fails at the end.
  bit [1:0] reset_edges_seen;
  bit       checks_on;
  initial reset_edges_seen = '0;
  always @(posedge clk) if (!rst_n) reset_edges_seen <= {reset_edges_seen[0], 1'b1};
  assign checks_on = reset_edges_seen[1];

  // History entry j (1 .. PRE_GUARD_MAX): the s1 clock j clocks ago. A reset empties it.
  logic        [PRE_GUARD_MAX:1] history_valid_q;
  logic        [PRE_GUARD_MAX:1] history_trig_q;
  logic        [PRE_GUARD_MAX:1] history_admit_q;
  logic        [PRE_GUARD_MAX:1] history_withdraw_q;
  logic        [PRE_GUARD_MAX:1] history_flush_q;
  logic signed [     DATA_W-1:0] history_data_q     [1:PRE_GUARD_MAX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= '0;
      history_trig_q <= '0;
      history_admit_q <= '0;
      history_withdraw_q <= '0;
      history_flush_q <= '0;
    end else begin
      history_valid_q <= {history_valid_q[PRE_GUARD_MAX-1:1], slot_valid_s1};
      history_trig_q <= {history_trig_q[PRE_GUARD_MAX-1:1], slot_trig_s1 && slot_valid_s1};
      history_admit_q <= {history_admit_q[PRE_GUARD_MAX-1:1], admit_s1};
      history_withdraw_q <= {history_withdraw_q[PRE_GUARD_MAX-1:1], withdraw_s1};
      history_flush_q <= {history_flush_q[PRE_GUARD_MAX-1:1], flush_s1};
    end
  end

  always_ff @(posedge clk) begin
    history_data_q[1] <= slot_data_s1;
    for (int entry = 2; entry <= PRE_GUARD_MAX; entry++) begin
      history_data_q[entry] <= history_data_q[entry-1];
    end
  end

  // The slot that leaves the line in this clock: the s1 slot of G clocks ago, emptied by a flush
  // in any clock from then to now, its admit cleared by a withdraw in any later clock up to now.
  logic                     expect_valid;
  logic                     expect_trig;
  logic                     expect_admit;
  logic signed [DATA_W-1:0] expect_data;
  always_comb begin
    expect_valid = slot_valid_s1;
    expect_trig  = slot_trig_s1 && slot_valid_s1;
    expect_admit = admit_s1;
    expect_data  = slot_data_s1;
    if (guard != '0) begin
      expect_valid = history_valid_q[guard];
      expect_trig  = history_trig_q[guard];
      expect_admit = history_admit_q[guard] && !withdraw_s1;
      expect_data  = history_data_q[guard];
      for (int entry = 1; entry < PRE_GUARD_MAX; entry++) begin
        if (entry < int'(guard) && history_withdraw_q[entry]) expect_admit = 1'b0;
      end
      for (int entry = 1; entry <= PRE_GUARD_MAX; entry++) begin
        if (entry < int'(guard) && history_flush_q[entry]) expect_valid = 1'b0;
      end
    end
    if (flush_s1) expect_valid = 1'b0;
    if (!expect_valid) begin
      expect_trig  = 1'b0;
      expect_admit = 1'b0;
    end
  end

  logic                     expect_valid_q;
  logic                     expect_trig_q;
  logic                     expect_admit_q;
  logic signed [DATA_W-1:0] expect_data_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= 1'b0;
      expect_trig_q  <= 1'b0;
      expect_admit_q <= 1'b0;
      expect_data_q  <= '0;
    end else begin
      expect_valid_q <= expect_valid;
      expect_trig_q  <= expect_trig;
      expect_admit_q <= expect_admit;
      expect_data_q  <= expect_data;
    end
  end

  // The guard is static between captures, and a capture comes with a flush or with the second
  // clock out of reset (the first pins' s1 clock).
  logic [G_W-1:0] guard_prev_q;
  logic           guard_settled_q;
  logic           guard_known_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_prev_q    <= '0;
      guard_settled_q <= 1'b0;
      guard_known_q   <= 1'b0;
    end else begin
      guard_prev_q    <= guard;
      guard_settled_q <= 1'b1;
      guard_known_q   <= guard_settled_q && !flush_s1;
    end
  end

  a_guard_range :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) int'(guard) <= PRE_GUARD_MAX)
  else $error("guard: G = %0d above PRE_GUARD_MAX = %0d", guard, PRE_GUARD_MAX);

  a_guard_static :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      guard_known_q && !flush_s1 |-> guard == guard_prev_q)
  else $error("guard: G changed from %0d to %0d without a flush", guard_prev_q, guard);

  a_decision_slot :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      s2_valid == expect_valid_q && s2_trig == expect_trig_q && s2_admit == expect_admit_q)
  else
    $error(
        "guard: s2 valid %0b trig %0b admit %0b, the s1 slot G clocks earlier gives %0b %0b %0b",
        s2_valid,
        s2_trig,
        s2_admit,
        expect_valid_q,
        expect_trig_q,
        expect_admit_q
    );

  a_decision_data :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      s2_valid |-> s2_data == expect_data_q)
  else $error("guard: s2 data %0d, the s1 sample G clocks earlier %0d", s2_data, expect_data_q);

  // ---------------------------------------------------------------------------------------------
  // Cover points of the test plan.

  typedef enum int {
    C_GUARD_ZERO,
    C_GUARD_MAX,
    C_WITHDRAW_LINE,
    C_FLUSH_IN_LINE,
    COVER_COUNT
  } cover_point_e;

  // Entries 1 .. G: the line in use.
  logic [PRE_GUARD_MAX-1:0] in_use;
  always_comb begin
    for (int entry = 0; entry < PRE_GUARD_MAX; entry++) in_use[entry] = entry < int'(guard);
  end

  logic [COVER_COUNT-1:0] cover_now;
  assign cover_now[C_GUARD_ZERO] = !flush_s1 && withdraw_s1 && guard == '0;
  assign cover_now[C_GUARD_MAX] = !flush_s1 && withdraw_s1 && int'(guard) == PRE_GUARD_MAX
      && &line_valid_q;
  assign cover_now[C_WITHDRAW_LINE] = !flush_s1 && withdraw_s1 && |(line_admit_q & in_use);
  assign cover_now[C_FLUSH_IN_LINE] = flush_s1 && |(line_valid_q & in_use);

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

  c_guard_zero :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_GUARD_ZERO]);
  c_guard_max :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_GUARD_MAX]);
  c_withdraw_line :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_WITHDRAW_LINE]);
  c_flush_in_line :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_FLUSH_IN_LINE]);

  final begin
    cover_point_e point;
    string name;
    if (!checks_on) $error("%m: never two clock edges in reset, nothing was checked");
    point = point.first();
    for (int index = 0; index < COVER_COUNT; index++) begin
      name = point.name();
      $display("COVER %m c_%s %0d", name.substr(2, name.len() - 1).tolower(), cover_hits[index]);
      point = point.next();
    end
  end

endmodule
