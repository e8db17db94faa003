// opah_baseline_gate_checker: bound to every opah_baseline_gate. Withdraw is the slot's trigger or
// the exact test abs(x 2^A - b) > T 2^A of a valid sample with the window full; admit is valid,
// not withdrawn, not held; the hold and trigger-hold counters load H and count down, the hold
// never above H nor below the trigger hold, cleared by a restart; the shut limit from the checker's
// own count of self-gating samples outside its own trigger hold since the last admission. Cover:
// the plan's gate points.
module opah_baseline_gate_checker #(
    parameter  int DATA_W       = 16,
    parameter  int AVG_LOG2_MAX = 10,
    parameter  int HOLD_MAX     = 1023,
    parameter  int SHUT_LIMIT   = 4096,
    localparam int S_W          = DATA_W + AVG_LOG2_MAX,
    localparam int H_W          = $clog2(HOLD_MAX + 1),
    // worked out here rather than taken from the package, so that the checker shares none of its
    // arithmetic: the shut counter holds 0 .. SHUT_LIMIT - 1
    localparam int SHUT_W       = $clog2(SHUT_LIMIT)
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
    input logic                     restart_s1,
    // the unit's counters by name: the specification states the hold and shut rules on them
    input logic        [   H_W-1:0] hold_q,
    input logic        [   H_W-1:0] trig_hold_q,
    input logic        [SHUT_W-1:0] shut_count_q
);

  // Flops start from random values, so the checks start after two clock edges in reset; a run that
  // never gives them fails at the end.
  bit [1:0] reset_edges_seen;
  bit       checks_on;
  initial reset_edges_seen = '0;
  always @(posedge clk) if (!rst_n) reset_edges_seen <= {reset_edges_seen[0], 1'b1};
  assign checks_on = reset_edges_seen[1];

  // The specification's test abs(x 2^A - b) against T 2^A, in 64-bit integers so that no side
  // wraps at any legal width.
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

  // A restart clears the hold instead, so that the samples after it fill the emptied window.
  a_withdraw_loads_h :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      !flush_s1 && withdraw_s1 && !restart_s1 |=> hold_q == $past(
      hold
  ))
  else $error("gate: hold counter %0d after a withdraw, H was %0d", hold_q, $past(hold));

  a_restart_clears_hold :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      !flush_s1 && restart_s1 |=> hold_q == '0)
  else $error("gate: hold counter %0d after a restart, 0 expected", hold_q);

  a_hold_counts_down :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      !flush_s1 && !withdraw_s1 && !restart_s1 && hold_q != '0 |=> hold_q == $past(
      hold_q
  ) - 1'b1)
  else $error("gate: hold counter %0d, one below %0d expected", hold_q, $past(hold_q));

  a_hold_stays_zero :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      !flush_s1 && !withdraw_s1 && hold_q == '0 |=> hold_q == '0)
  else $error("gate: hold counter %0d without a withdraw", hold_q);

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      flush_s1 |=> hold_q == '0 && trig_hold_q == '0 && shut_count_q == '0)
  else
    $error(
        "gate: after a flush hold %0d, trigger hold %0d, shut counter %0d",
        hold_q,
        trig_hold_q,
        shut_count_q
    );

  // The trigger-hold counter marks the slots whose refusal a trigger explains, so only a trigger
  // may load it.
  a_trig_hold_loads_h :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      !flush_s1 && slot_trig_s1 |=> trig_hold_q == $past(
      hold
  ))
  else
    $error("gate: trigger-hold counter %0d after a trigger, H was %0d", trig_hold_q, $past(hold));

  a_trig_hold_counts_down :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      !flush_s1 && !slot_trig_s1 && trig_hold_q != '0 |=> trig_hold_q == $past(
      trig_hold_q
  ) - 1'b1)
  else
    $error(
        "gate: trigger-hold counter %0d, one below %0d expected", trig_hold_q, $past(trig_hold_q)
    );

  a_trig_hold_stays_zero :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      !flush_s1 && !slot_trig_s1 && trig_hold_q == '0 |=> trig_hold_q == '0)
  else $error("gate: trigger-hold counter %0d without a trigger", trig_hold_q);

  // Both counters load H at a trigger and count down alike; only the hold counter is loaded by
  // self-gating, so a slot in a trigger's hold is held.
  a_hold_covers_trig_hold :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) hold_q >= trig_hold_q)
  else $error("gate: hold counter %0d below the trigger-hold counter %0d", hold_q, trig_hold_q);

  a_shut_count_range :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      int'(shut_count_q) <= SHUT_LIMIT - 1)
  else $error("gate: shut counter %0d above SHUT_LIMIT - 1 = %0d", shut_count_q, SHUT_LIMIT - 1);

  // The shut limit from the checker's own count, not the unit's verdicts: a copy of the unit's
  // withdraw or hold logic would share its faults. A slot counts when it self-gates by the
  // checker's own exact test, has no trigger and lies outside the checker's own trigger hold (H
  // clocks after each trigger slot). Only an admission shows that b still fits the input, so only
  // an admission, a flush, a reset or the restart clears the count; a trigger only pauses it, so a
  // trigger train H + 2 or more clocks apart cannot keep a moved baseline unfollowed.
  int own_trig_hold_q;
  int own_count_q;
  bit own_in_trig_hold;
  bit own_self_gate;
  bit own_counted;
  bit own_clear;
  bit expect_restart;
  assign own_in_trig_hold = own_trig_hold_q != 0;
  assign own_self_gate = slot_valid_s1 && window_full && exceed;
  assign own_counted = !flush_s1 && own_self_gate && !slot_trig_s1 && !own_in_trig_hold;
  assign own_clear = flush_s1 || expect_admit;
  assign expect_restart = own_counted && own_count_q == SHUT_LIMIT - 1;

  // The restart empties the window and clears the hold, so the next valid slot is admitted and
  // ends the shut; that needs the window's side, as the shut bound proof assumes it: not full from
  // the restart's edge up to the next valid slot. opah_baseline_window gives it. Where a window
  // breaks it, the bound and the admission after a restart are not asserted from that clock until
  // the checker's count clears at an admission or a flush (from the clock after it), or at a reset.
  bit limit_reached_q;
  bit restart_pending_q;
  bit window_followed_q;
  bit window_followed;
  assign window_followed = window_followed_q && !(restart_pending_q && window_full);

  // Reset asynchronously, as the unit's counters are, so that a reset pulse between two edges
  // clears both alike.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_trig_hold_q   <= 0;
      own_count_q       <= 0;
      limit_reached_q   <= 1'b0;
      restart_pending_q <= 1'b0;
      window_followed_q <= 1'b1;
    end else begin
      if (flush_s1) own_trig_hold_q <= 0;
      else if (slot_trig_s1) own_trig_hold_q <= int'(hold);
      else if (own_in_trig_hold) own_trig_hold_q <= own_trig_hold_q - 1;
      if (own_clear || expect_restart) own_count_q <= 0;
      else if (own_counted) own_count_q <= own_count_q + 1;
      // The bound runs from admission to admission, across the restart: after a restart the
      // next counted sample is already one too many.
      if (own_clear) limit_reached_q <= 1'b0;
      else if (expect_restart) limit_reached_q <= 1'b1;
      // keyed to the unit's restart, so that the window side is asked of the restart that was made
      if (restart_s1 && !flush_s1) restart_pending_q <= 1'b1;
      else if (flush_s1 || slot_trig_s1 || slot_valid_s1) restart_pending_q <= 1'b0;
      window_followed_q <= own_clear || window_followed;
    end
  end

  // Between two admissions at most SHUT_LIMIT samples self-gate outside a trigger's hold.
  a_shut_bound :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      window_followed && limit_reached_q |-> !own_counted)
  else
    $error(
        "gate: a self-gating sample outside a trigger's hold past SHUT_LIMIT = %0d since admission",
        SHUT_LIMIT
    );

  a_restart_at_limit :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      !flush_s1 |-> restart_s1 == expect_restart)
  else
    $error(
        "gate: restart %0b at the %0d-th self-gating sample outside a trigger's hold (%0s)",
        restart_s1,
        own_count_q + int'(own_counted),
        own_counted ? "counted" : "not counted"
    );

  a_no_restart_in_flush :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) flush_s1 |-> !restart_s1)
  else $error("gate: restart in a flush clock");

  // A restart that left the next valid sample refused would let the shut go on; a trigger on that
  // slot, or a flush, withdraws or drops it for its own reasons.
  a_admit_after_restart :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      restart_pending_q && window_followed && !flush_s1 && slot_valid_s1 && !slot_trig_s1
      |-> admit_s1)
  else $error("gate: the first valid sample after a restart is refused (hold %0d)", hold_q);

  // The unit's counter against the checker's count, every clock: a trigger, a held sample within
  // T or an empty slot that moved it would show here before it shows in the restart.
  a_shut_count_table :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      int'(shut_count_q) == own_count_q)
  else $error("gate: shut counter %0d, the checker's count %0d", shut_count_q, own_count_q);

  // ---------------------------------------------------------------------------------------------
  // Cover points of the test plan.

  typedef enum int {
    C_SELF_GATE,
    C_SELF_GATE_EQUAL,
    C_RETRIGGER,
    C_HOLD_MAX,
    C_SHUT_RESTART,
    C_SHUT_CLEAR_ADMIT,
    C_SHUT_TRIGGER_HOLDS,
    C_SHUT_GAP,
    C_SHUT_IN_TRIG_HOLD,
    C_SHUT_HELD_IN_T,
    COVER_COUNT
  } cover_point_e;

  logic [COVER_COUNT-1:0] cover_now;
  assign cover_now[C_SELF_GATE] = !flush_s1 && slot_valid_s1 && window_full && exceed;
  assign cover_now[C_SELF_GATE_EQUAL] = !flush_s1 && slot_valid_s1 && window_full && equal
      && !slot_trig_s1;
  assign cover_now[C_RETRIGGER] = !flush_s1 && withdraw_s1 && hold_q != '0;
  assign cover_now[C_HOLD_MAX] = !flush_s1 && !withdraw_s1 && hold_q == H_W'(1)
      && int'(hold) == HOLD_MAX;
  assign cover_now[C_SHUT_RESTART] = !flush_s1 && restart_s1 && window_full;
  assign cover_now[C_SHUT_CLEAR_ADMIT] = !flush_s1 && admit_s1 && shut_count_q != '0;
  assign cover_now[C_SHUT_TRIGGER_HOLDS] = !flush_s1 && slot_trig_s1 && shut_count_q != '0;
  assign cover_now[C_SHUT_GAP] = !flush_s1 && !slot_valid_s1 && !slot_trig_s1 && shut_count_q != '0;
  assign cover_now[C_SHUT_IN_TRIG_HOLD] = !flush_s1 && own_self_gate && !slot_trig_s1
      && own_in_trig_hold;
  // Outside a trigger's hold, so that only the within-T rule keeps the sample from counting.
  assign cover_now[C_SHUT_HELD_IN_T] = !flush_s1 && slot_valid_s1 && !slot_trig_s1 && window_full
      && !exceed && hold_q != '0 && !own_in_trig_hold && shut_count_q != '0;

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
  c_shut_restart :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_SHUT_RESTART]);
  c_shut_clear_admit :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_SHUT_CLEAR_ADMIT]);
  c_shut_trigger_holds :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_SHUT_TRIGGER_HOLDS]);
  c_shut_gap :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_SHUT_GAP]);
  c_shut_in_trig_hold :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_SHUT_IN_TRIG_HOLD]);
  c_shut_held_in_t :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_SHUT_HELD_IN_T]);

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
