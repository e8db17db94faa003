// opah_pileup_decide_checker: concurrent SVA on the decide unit, bound to every instance. No
// decision while masked; blank <= WINDOW_MAX and POST records masked after each restart; the
// decision by the rules (vetoed first, then piled up on pre or post); the post flag is the one
// worked out at the read; the stamp count R follows the records; the pins take the decision and
// hold between decisions. Also the test plan's decision cover points.
module opah_pileup_decide_checker #(
    parameter  int WINDOW_MAX = opah_pileup_pkg::WINDOW_MAX_DEFAULT,
    parameter  int TIME_W     = opah_pileup_pkg::TIME_W_DEFAULT,
    localparam int WINDOW_W   = opah_pileup_pkg::value_w(WINDOW_MAX)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    // the unit's ports
    input opah_pileup_pkg::record_t                record_s3,
    input logic                                    post_s2,
    input logic                                    restart_s2,
    input logic                     [  TIME_W-1:0] stamp_s2,
    input logic                     [WINDOW_W-1:0] post,
    input logic                                    decision_valid,
    input logic                                    decision_pileup,
    input logic                                    decision_vetoed,
    input logic                     [  TIME_W-1:0] decision_stamp,
    input logic                                    valid_s3,
    input logic                                    pileup_s3,
    input logic                                    vetoed_s3,
    // the unit's state registers
    input logic                                    post_s3,
    input logic                                    started_q,
    input logic                     [WINDOW_W-1:0] blank_q,
    input logic                     [  TIME_W-1:0] count_q
);

  // Flops start from random values, so the checks start after two clock edges in reset.
  bit [1:0] reset_edges_seen;
  bit       checks_on;
  initial reset_edges_seen = '0;
  always @(posedge clk) if (!rst_n) reset_edges_seen <= {reset_edges_seen[0], 1'b1};
  assign checks_on = reset_edges_seen[1];

  logic real_s3;
  assign real_s3 = started_q && blank_q == '0;

  // The previous clock, for the register checks.
  logic                prev_ok_q;
  logic                prev_post_s2_q;
  logic                prev_restart_q;
  logic [  TIME_W-1:0] prev_stamp_s2_q;
  logic [WINDOW_W-1:0] prev_post_q;
  logic                prev_started_q;
  logic [WINDOW_W-1:0] prev_blank_q;
  logic [  TIME_W-1:0] prev_count_q;
  logic                prev_real_q;
  logic                prev_tclear_q;
  logic                prev_valid_q;
  logic                prev_pileup_q;
  logic                prev_vetoed_q;
  logic                prev_decision_pileup_q;
  logic                prev_decision_vetoed_q;
  logic [  TIME_W-1:0] prev_decision_stamp_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prev_ok_q <= 1'b0;
    else prev_ok_q <= 1'b1;
  end
  always @(posedge clk) begin
    prev_post_s2_q <= post_s2;
    prev_restart_q <= restart_s2;
    prev_stamp_s2_q <= stamp_s2;
    prev_post_q <= post;
    prev_started_q <= started_q;
    prev_blank_q <= blank_q;
    prev_count_q <= count_q;
    prev_real_q <= real_s3;
    prev_tclear_q <= record_s3.tclear;
    prev_valid_q <= valid_s3;
    prev_pileup_q <= pileup_s3;
    prev_vetoed_q <= vetoed_s3;
    prev_decision_pileup_q <= decision_pileup;
    prev_decision_vetoed_q <= decision_vetoed;
    prev_decision_stamp_q <= decision_stamp;
  end

  a_blank_in_range :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) int'(blank_q) <= WINDOW_MAX)
  else $error("blank %0d above WINDOW_MAX", blank_q);

  a_no_decision_masked :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) !real_s3 |-> !valid_s3)
  else $error("a decision from a masked record (started %b, blank %0d)", started_q, blank_q);

  // Vetoed first; piled up on pre or post; the three categories exclusive.
  a_decision_rule :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      valid_s3 == (real_s3 && record_s3.trig) && vetoed_s3 == (valid_s3 && record_s3.dead)
      && pileup_s3 == (valid_s3 && !record_s3.dead && (record_s3.pre || post_s3)))
  else
    $error(
        "decision valid %b, pileup %b, vetoed %b from record {trig %b, pre %b, dead %b}, post %b",
        valid_s3,
        pileup_s3,
        vetoed_s3,
        record_s3.trig,
        record_s3.pre,
        record_s3.dead,
        post_s3
    );

  // The post flag arrives with its record, a clock after the read that worked it out.
  a_post_with_record :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      prev_ok_q |-> post_s3 == prev_post_s2_q)
  else $error("post flag %b, the read of the clock before worked out %b", post_s3, prev_post_s2_q);

  // A restart sets the read side up: started, POST records to mask, R the restart clock's T.
  a_restart_setup :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      prev_ok_q && prev_restart_q |-> started_q && blank_q == prev_post_q
      && count_q == prev_stamp_s2_q)
  else $error("after a restart: started %b, blank %0d, R %0d", started_q, blank_q, count_q);

  // Otherwise a masked record steps the blank down and holds R; a real one steps R to the next
  // clock's T, zero after a time_clear clock; before the first restart nothing moves.
  a_mask_and_count :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      prev_ok_q && !prev_restart_q |-> started_q == prev_started_q
      && (!prev_started_q ? blank_q == prev_blank_q && count_q == prev_count_q :
          !prev_real_q ? blank_q == prev_blank_q - 1'b1 && count_q == prev_count_q :
          blank_q == '0 && count_q == (prev_tclear_q ? '0 : prev_count_q + 1'b1)))
  else
    $error(
        "blank %0d and R %0d after blank %0d and R %0d",
        blank_q,
        count_q,
        prev_blank_q,
        prev_count_q
    );

  // The pins: decision_valid one clock after the decision, the flags and stamp loaded with it and
  // held between decisions.
  a_decision_pins :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      prev_ok_q |-> decision_valid == prev_valid_q
      && (prev_valid_q ? decision_pileup == prev_pileup_q && decision_vetoed == prev_vetoed_q
          && decision_stamp == prev_count_q :
          decision_pileup == prev_decision_pileup_q && decision_vetoed == prev_decision_vetoed_q
          && decision_stamp == prev_decision_stamp_q))
  else $error("decision pins do not follow the decision of the clock before");

  a_pins_exclusive :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      !(decision_pileup && decision_vetoed))
  else $error("a decision both piled up and vetoed");

  // ---------------------------------------------------------------------------------------------
  // Cover points of the test plan.

  // Clocks running with decision_valid high.
  int unsigned valid_run_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_run_q <= 0;
    else if (!decision_valid) valid_run_q <= 0;
    else if (valid_run_q < 4 * WINDOW_MAX) valid_run_q <= valid_run_q + 1;
  end

  typedef enum int {
    C_ACCEPTED,
    C_PILEUP_PRE_ONLY,
    C_PILEUP_POST_ONLY,
    C_PILEUP_BOTH,
    C_VETOED_WITH_PILEUP,
    C_DECISION_EVERY_CLOCK,
    C_POST_ZERO_DECISION,
    C_POST_MAX_DECISION,
    COVER_COUNT
  } cover_point_e;

  logic [COVER_COUNT-1:0] cover_now;
  assign cover_now[C_ACCEPTED] = valid_s3 && !pileup_s3 && !vetoed_s3;
  assign cover_now[C_PILEUP_PRE_ONLY] = pileup_s3 && record_s3.pre && !post_s3;
  assign cover_now[C_PILEUP_POST_ONLY] = pileup_s3 && !record_s3.pre && post_s3;
  assign cover_now[C_PILEUP_BOTH] = pileup_s3 && record_s3.pre && post_s3;
  assign cover_now[C_VETOED_WITH_PILEUP] = vetoed_s3 && (record_s3.pre || post_s3);
  assign cover_now[C_DECISION_EVERY_CLOCK] = decision_valid && post != '0 &&
      valid_run_q + 1 >= int'(post) + 2;
  assign cover_now[C_POST_ZERO_DECISION] = valid_s3 && post == '0;
  assign cover_now[C_POST_MAX_DECISION] = valid_s3 && int'(post) == WINDOW_MAX;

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

  c_accepted :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_ACCEPTED]);
  c_pileup_pre_only :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_PILEUP_PRE_ONLY]);
  c_pileup_post_only :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_PILEUP_POST_ONLY]);
  c_pileup_both :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_PILEUP_BOTH]);
  c_vetoed_with_pileup :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_VETOED_WITH_PILEUP]);
  c_decision_every_clock :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_DECISION_EVERY_CLOCK]);
  c_post_zero_decision :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_POST_ZERO_DECISION]);
  c_post_max_decision :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_POST_MAX_DECISION]);

  final begin
    cover_point_e point;
    if (!checks_on) $error("%m: never two clock edges in reset, nothing was checked");
    point = point.first();
    for (int index = 0; index < COVER_COUNT; index++) begin
      $display("COVER opah_pileup_decide_checker %s %0d", point.name().tolower(),
               cover_hits[index]);
      point = point.next();
    end
  end

endmodule
