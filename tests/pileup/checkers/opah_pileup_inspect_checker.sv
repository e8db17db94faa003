// opah_pileup_inspect_checker: concurrent SVA on the inspect unit, bound to every instance. A
// shadow of the history (clocks since the latest trigger, uncapped; the last veto clock and its
// HOLDOFF) checks the age and hold-off registers, every record's pre and dead bits and the post
// flag; age <= WINDOW_MAX, holdoff <= HOLDOFF_MAX. Also the test plan's window-edge and veto
// cover points.
module opah_pileup_inspect_checker #(
    parameter  int WINDOW_MAX  = opah_pileup_pkg::WINDOW_MAX_DEFAULT,
    parameter  int HOLDOFF_MAX = opah_pileup_pkg::HOLDOFF_MAX_DEFAULT,
    localparam int WINDOW_W    = opah_pileup_pkg::value_w(WINDOW_MAX),
    localparam int HOLDOFF_W   = opah_pileup_pkg::value_w(HOLDOFF_MAX)
) (
    input logic                                     clk,
    input logic                                     rst_n,
    // the unit's ports
    input logic                                     live_s2,
    input logic                                     restart_s2,
    input logic                                     trig_s2,
    input logic                                     veto_s2,
    input logic                                     tclear_s2,
    input logic                     [ WINDOW_W-1:0] pre,
    input logic                     [ WINDOW_W-1:0] post,
    input logic                     [HOLDOFF_W-1:0] holdoff,
    input logic                                     write_s2,
    input opah_pileup_pkg::record_t                 record_s2,
    input logic                                     post_s2,
    input logic                                     alive_s2,
    // the unit's state registers
    input logic                     [ WINDOW_W-1:0] age_q,
    input logic                     [HOLDOFF_W-1:0] holdoff_q
);

  // Clocks since the latest trigger of the history, and since the last veto, counted up to FAR,
  // which is beyond every window and hold-off; FAR also stands for none in the history.
  localparam int unsigned FAR = 1 << 20;

  // Flops start from random values, so the checks start after two clock edges in reset; a run that
  // never gives them fails at the end.
  bit [1:0] reset_edges_seen;
  bit       checks_on;
  initial reset_edges_seen = '0;
  always @(posedge clk) if (!rst_n) reset_edges_seen <= {reset_edges_seen[0], 1'b1};
  assign checks_on = reset_edges_seen[1];

  // The shadow, stepped at every live s2 clock.
  int unsigned since_q;
  bit          veto_seen_q;
  int unsigned since_veto_q;
  int unsigned veto_holdoff_q;
  logic        veto_prev_q;
  logic        restarted_q;
  int unsigned since_before;
  int unsigned since_next;
  int unsigned spacing;
  logic        expect_pre;
  logic        expect_post;
  logic        expect_dead;
  int unsigned expect_age;
  int unsigned expect_holdoff;

  // A restart empties the history before its own clock; the trigger's spacing from the latest
  // earlier trigger is since + 1.
  assign since_before = restart_s2 ? FAR : since_q;
  assign spacing = (since_before >= FAR) ? FAR : since_before + 1;
  assign since_next = trig_s2 ? 0 : spacing;
  assign expect_pre = trig_s2 && spacing <= int'(pre);
  // The record read now is POST clocks old: post when a trigger lies in the POST clocks since it.
  assign expect_post = since_next < int'(post);
  // Dead at a veto clock and at the H clocks after the last one, H the HOLDOFF of that veto clock.
  assign expect_dead = veto_s2 || (veto_seen_q && since_veto_q + 1 <= veto_holdoff_q);
  assign expect_age = (since_q >= WINDOW_MAX) ? WINDOW_MAX : since_q;
  assign expect_holdoff = (veto_seen_q && since_veto_q < veto_holdoff_q) ?
      veto_holdoff_q - since_veto_q : 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q        <= FAR;
      veto_seen_q    <= 1'b0;
      since_veto_q   <= 0;
      veto_holdoff_q <= 0;
      veto_prev_q    <= 1'b0;
      restarted_q    <= 1'b0;
    end else if (live_s2) begin
      since_q     <= since_next;
      veto_prev_q <= veto_s2;
      if (restart_s2) restarted_q <= 1'b1;
      if (veto_s2) begin
        veto_seen_q    <= 1'b1;
        since_veto_q   <= 0;
        veto_holdoff_q <= int'(holdoff);
      end else if (since_veto_q < FAR) begin
        since_veto_q <= since_veto_q + 1;
      end
    end
  end

  a_age_in_range :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) int'(age_q) <= WINDOW_MAX)
  else $error("age %0d above WINDOW_MAX", age_q);

  a_holdoff_in_range :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) int'(holdoff_q) <= HOLDOFF_MAX)
  else $error("hold-off count %0d above HOLDOFF_MAX", holdoff_q);

  // One record written every live clock, none otherwise.
  a_write_every_clock :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) write_s2 == live_s2)
  else $error("record write %b in a clock with live %b", write_s2, live_s2);

  // The age register is the clocks since the latest trigger, capped at WINDOW_MAX; the hold-off
  // count is what is left of the last veto's hold-off.
  a_age_shadow :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) int'(age_q) == expect_age)
  else $error("age %0d, the history gives %0d", age_q, expect_age);

  a_holdoff_shadow :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      int'(holdoff_q) == expect_holdoff)
  else $error("hold-off count %0d, the veto history gives %0d", holdoff_q, expect_holdoff);

  // The record of the clock and the post flag of the record read, by the rules.
  a_record :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      live_s2 |-> record_s2.trig == trig_s2 && record_s2.pre == expect_pre
      && record_s2.dead == expect_dead && record_s2.tclear == tclear_s2)
  else
    $error(
        "record {trig %b, pre %b, dead %b, tclear %b}; the rules give {%b, %b, %b, %b}",
        record_s2.trig,
        record_s2.pre,
        record_s2.dead,
        record_s2.tclear,
        trig_s2,
        expect_pre,
        expect_dead,
        tclear_s2
    );

  a_post_flag :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      live_s2 |-> post_s2 == expect_post)
  else $error("post flag %b, the history gives %b (POST %0d)", post_s2, expect_post, post);

  // live_time counts the live clocks that are not dead.
  a_alive :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      alive_s2 == (live_s2 && !expect_dead))
  else $error("alive %b, live %b and dead %b", alive_s2, live_s2, expect_dead);

  // ---------------------------------------------------------------------------------------------
  // Cover points of the test plan.

  // A one-clock veto with HOLDOFF 0: its clock, then a clock without veto.
  logic single_veto_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) single_veto_q <= 1'b0;
    else if (live_s2) single_veto_q <= veto_s2 && !veto_prev_q && holdoff == '0;
  end

  typedef enum int {
    C_PRE_ON_EDGE,
    C_PRE_JUST_OUTSIDE,
    C_POST_ON_EDGE,
    C_POST_JUST_OUTSIDE,
    C_PRE_ZERO,
    C_PRE_MAX,
    C_VETOED_VETO,
    C_VETOED_HOLDOFF,
    C_VETOED_LAST_HOLDOFF,
    C_HOLDOFF_ZERO_VETO,
    C_HOLDOFF_MAX,
    C_VETO_IN_HOLDOFF,
    C_FLUSH_HOLDOFF,
    COVER_COUNT
  } cover_point_e;

  logic take;
  assign take = live_s2 && trig_s2;

  logic [COVER_COUNT-1:0] cover_now;
  assign cover_now[C_PRE_ON_EDGE] = take && pre != '0 && spacing == int'(pre) && record_s2.pre;
  assign cover_now[C_PRE_JUST_OUTSIDE] = take && spacing == int'(pre) + 1 && !record_s2.pre;
  assign cover_now[C_POST_ON_EDGE] = take && post != '0 && spacing == int'(post);
  assign cover_now[C_POST_JUST_OUTSIDE] = take && spacing == int'(post) + 1;
  assign cover_now[C_PRE_ZERO] = take && pre == '0 && spacing == 1 && !record_s2.pre;
  assign cover_now[C_PRE_MAX] = take && spacing == WINDOW_MAX && record_s2.pre;
  assign cover_now[C_VETOED_VETO] = take && veto_s2;
  assign cover_now[C_VETOED_HOLDOFF] = take && !veto_s2 && holdoff_q != '0;
  assign cover_now[C_VETOED_LAST_HOLDOFF] = take && !veto_s2 && holdoff_q == HOLDOFF_W'(1);
  assign cover_now[C_HOLDOFF_ZERO_VETO] = live_s2 && single_veto_q && !veto_s2;
  assign cover_now[C_HOLDOFF_MAX] = live_s2 && veto_s2 && int'(holdoff) == HOLDOFF_MAX;
  assign cover_now[C_VETO_IN_HOLDOFF] = live_s2 && veto_s2 && !veto_prev_q && holdoff_q != '0;
  assign cover_now[C_FLUSH_HOLDOFF] = live_s2 && restart_s2 && restarted_q && holdoff_q != '0;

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

  c_pre_on_edge :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_PRE_ON_EDGE]);
  c_pre_just_outside :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_PRE_JUST_OUTSIDE]);
  c_post_on_edge :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_POST_ON_EDGE]);
  c_post_just_outside :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_POST_JUST_OUTSIDE]);
  c_pre_zero :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_PRE_ZERO]);
  c_pre_max :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_PRE_MAX]);
  c_vetoed_veto :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_VETOED_VETO]);
  c_vetoed_holdoff :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_VETOED_HOLDOFF]);
  c_vetoed_last_holdoff :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_VETOED_LAST_HOLDOFF]);
  c_holdoff_zero_veto :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_HOLDOFF_ZERO_VETO]);
  c_holdoff_max :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_HOLDOFF_MAX]);
  c_veto_in_holdoff :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_VETO_IN_HOLDOFF]);
  c_flush_holdoff :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_FLUSH_HOLDOFF]);

  final begin
    cover_point_e point;
    if (!checks_on) $error("%m: never two clock edges in reset, nothing was checked");
    point = point.first();
    for (int index = 0; index < COVER_COUNT; index++) begin
      $display("COVER opah_pileup_inspect_checker %s %0d", point.name().tolower(),
               cover_hits[index]);
      point = point.next();
    end
  end

endmodule
