// opah_baseline_gate_checker: bound to every opah_baseline_gate. Withdraw is the slot's trigger or
// the exact test abs(x 2^A - b) > T 2^A of a valid sample with the window full; admit is valid,
// not withdrawn, not held; a withdraw loads H, the counter never exceeds H, counts down by one
// otherwise and a flush empties it. Cover points: a self-gating sample, the exact equality (not
// gated), a retrigger, a hold of HOLD_MAX that runs out.
module opah_baseline_gate_checker #(
    parameter  int DATA_W       = 16,
    parameter  int AVG_LOG2_MAX = 10,
    parameter  int HOLD_MAX     = 1023,
    localparam int S_W          = DATA_W + AVG_LOG2_MAX,
    localparam int H_W          = $clog2(HOLD_MAX + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     slot_valid_s1,
    input logic                     slot_trig_s1,
    input logic signed [DATA_W-1:0] slot_data_s1,
    input logic                     flush_s1,
    input logic        [DATA_W-1:0] threshold,
    input logic        [   H_W-1:0] hold,
    input logic                     window_full,
    input logic signed [   S_W-1:0] window_baseline,
    input logic                     withdraw_s1,
    input logic                     admit_s1,
    // the unit's hold counter
    input logic        [   H_W-1:0] hold_q
);

  // Flops start from random values, so the checks start after two clock edges in reset; a run that
  // never gives them fails at the end.
  bit [1:0] reset_edges_seen;
  bit       checks_on;
  initial reset_edges_seen = '0;
  always @(posedge clk) if (!rst_n) reset_edges_seen <= {reset_edges_seen[0], 1'b1};
  assign checks_on = reset_edges_seen[1];

  // The specification's test, in 64-bit integers: abs(x 2^A - b) against T 2^A.
  longint distance;
  longint limit;
  bit     exceed;
  bit     equal;
  assign distance = (longint'(slot_data_s1) <<< AVG_LOG2_MAX) - longint'(window_baseline);
  assign limit = longint'(threshold) <<< AVG_LOG2_MAX;
  assign exceed = distance > limit || -distance > limit;
  assign equal = distance == limit || -distance == limit;

  logic expect_withdraw;
  logic expect_admit;
  assign expect_withdraw = slot_trig_s1 || (slot_valid_s1 && window_full && exceed);
  assign expect_admit = slot_valid_s1 && !expect_withdraw && hold_q == '0;

  a_withdraw :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      !flush_s1 |-> withdraw_s1 == expect_withdraw)
  else
    $error(
        "gate: withdraw %0b, trig %0b valid %0b full %0b x %0d b %0d T %0d give %0b",
        withdraw_s1,
        slot_trig_s1,
        slot_valid_s1,
        window_full,
        slot_data_s1,
        window_baseline,
        threshold,
        expect_withdraw
    );

  a_admit :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      !flush_s1 |-> admit_s1 == expect_admit)
  else
    $error(
        "gate: admit %0b, valid %0b withdraw %0b hold %0d",
        admit_s1,
        slot_valid_s1,
        expect_withdraw,
        hold_q
    );

  // Outside the capture clock (a flush in s1) H is the working value the counter was loaded from.
  a_hold_at_most_h :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) !flush_s1 |-> hold_q <= hold)
  else $error("gate: hold counter %0d above H = %0d", hold_q, hold);

  a_withdraw_loads_h :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      !flush_s1 && withdraw_s1 |=> hold_q == $past(
      hold
  ))
  else $error("gate: hold counter %0d after a withdraw, H was %0d", hold_q, $past(hold));

  a_hold_counts_down :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      !flush_s1 && !withdraw_s1 && hold_q != '0 |=> hold_q == $past(
      hold_q
  ) - 1'b1)
  else $error("gate: hold counter %0d, one below %0d expected", hold_q, $past(hold_q));

  a_hold_stays_zero :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      !flush_s1 && !withdraw_s1 && hold_q == '0 |=> hold_q == '0)
  else $error("gate: hold counter %0d without a withdraw", hold_q);

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) flush_s1 |=> hold_q == '0)
  else $error("gate: hold counter %0d after a flush", hold_q);

  // ---------------------------------------------------------------------------------------------
  // Cover points of the test plan.

  typedef enum int {
    C_SELF_GATE,
    C_SELF_GATE_EQUAL,
    C_RETRIGGER,
    C_HOLD_MAX,
    COVER_COUNT
  } cover_point_e;

  logic [COVER_COUNT-1:0] cover_now;
  assign cover_now[C_SELF_GATE] = !flush_s1 && slot_valid_s1 && window_full && exceed;
  assign cover_now[C_SELF_GATE_EQUAL] = !flush_s1 && slot_valid_s1 && window_full && equal
      && !slot_trig_s1;
  assign cover_now[C_RETRIGGER] = !flush_s1 && withdraw_s1 && hold_q != '0;
  assign cover_now[C_HOLD_MAX] = !flush_s1 && !withdraw_s1 && hold_q == H_W'(1)
      && int'(hold) == HOLD_MAX;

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

  c_self_gate :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_SELF_GATE]);
  c_self_gate_equal :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_SELF_GATE_EQUAL]);
  c_retrigger :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_RETRIGGER]);
  c_hold_max :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_HOLD_MAX]);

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
