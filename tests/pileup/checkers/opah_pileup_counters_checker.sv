// opah_pileup_counters_checker: concurrent SVA on the counters unit, bound to every instance. Each
// counter steps exactly as the specification says (hold, + 1, stop at all ones, a clear giving 0
// or 1 with a same-edge count), so none wraps; the decision flags are exclusive and only with a
// decision; accepted + piled up + vetoed = trig_count while none is at all ones; live_time <=
// real_time. Also the test plan's counter cover points.
module opah_pileup_counters_checker #(
    parameter int COUNT_W = opah_pileup_pkg::COUNT_W_DEFAULT
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear_s2,
    input logic               live_s2,
    input logic               alive_s2,
    input logic               valid_s3,
    input logic               pileup_s3,
    input logic               vetoed_s3,
    input logic [COUNT_W-1:0] real_time,
    input logic [COUNT_W-1:0] live_time,
    input logic [COUNT_W-1:0] trig_count,
    input logic [COUNT_W-1:0] accepted_count,
    input logic [COUNT_W-1:0] pileup_count,
    input logic [COUNT_W-1:0] vetoed_count
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam int COUNTERS = 6;

  // Flops start from random values, so the checks start after two clock edges in reset.
  bit [1:0] reset_edges_seen;
  bit       checks_on;
  initial reset_edges_seen = '0;
  always @(posedge clk) if (!rst_n) reset_edges_seen <= {reset_edges_seen[0], 1'b1};
  assign checks_on = reset_edges_seen[1];

  logic                accepted_s3;
  logic [ COUNT_W-1:0] values      [COUNTERS];
  logic [COUNTERS-1:0] increments;
  assign accepted_s3 = valid_s3 && !pileup_s3 && !vetoed_s3;
  assign values = '{real_time, live_time, trig_count, accepted_count, pileup_count, vetoed_count};
  assign increments = {vetoed_s3, pileup_s3, accepted_s3, valid_s3, alive_s2, live_s2};

  // The value each counter must have after this clock's edge.
  function automatic logic [COUNT_W-1:0] next_value(logic [COUNT_W-1:0] value, logic clear,
                                                    logic increment);
    if (clear) return increment ? COUNT_W'(1) : '0;
    if (!increment || value == COUNT_MAX) return value;
    return value + 1'b1;
  endfunction

  logic               prev_ok_q;
  logic [COUNT_W-1:0] expect_values_q[COUNTERS];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prev_ok_q <= 1'b0;
    else prev_ok_q <= 1'b1;
  end
  always @(posedge clk) begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      expect_values_q[counter] <= next_value(values[counter], clear_s2, increments[counter]);
    end
  end

  logic [COUNTERS-1:0] steps_ok;
  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      steps_ok[counter] = values[counter] == expect_values_q[counter];
    end
  end

  a_counters_step :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) prev_ok_q |-> &steps_ok)
  else
    $error(
        "counters %0d %0d %0d %0d %0d %0d, their rule gives %0d %0d %0d %0d %0d %0d",
        real_time,
        live_time,
        trig_count,
        accepted_count,
        pileup_count,
        vetoed_count,
        expect_values_q[0],
        expect_values_q[1],
        expect_values_q[2],
        expect_values_q[3],
        expect_values_q[4],
        expect_values_q[5]
    );

  a_flags_with_decision :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      !(pileup_s3 && vetoed_s3) && ((pileup_s3 || vetoed_s3) -> valid_s3)
      && (alive_s2 -> live_s2))
  else
    $error(
        "pileup %b, vetoed %b, valid %b, alive %b, live %b",
        pileup_s3,
        vetoed_s3,
        valid_s3,
        alive_s2,
        live_s2
    );

  a_partition :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      trig_count != COUNT_MAX && accepted_count != COUNT_MAX && pileup_count != COUNT_MAX
      && vetoed_count != COUNT_MAX |-> 34'(accepted_count) + 34'(pileup_count)
      + 34'(vetoed_count) == 34'(trig_count))
  else
    $error(
        "accepted %0d + piled up %0d + vetoed %0d is not trig_count %0d",
        accepted_count,
        pileup_count,
        vetoed_count,
        trig_count
    );

  a_live_below_real :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) live_time <= real_time)
  else $error("live_time %0d above real_time %0d", live_time, real_time);

  // ---------------------------------------------------------------------------------------------
  // Cover points of the test plan.

  typedef enum int {
    C_COUNTERS_CLEAR_DECISION,
    C_COUNTERS_CLEAR_DEAD,
    C_SAT_REAL_TIME,
    C_SAT_LIVE_TIME,
    C_SAT_TRIG_COUNT,
    C_SAT_ACCEPTED,
    C_SAT_PILEUP,
    C_SAT_VETOED,
    COVER_COUNT
  } cover_point_e;

  logic [COVER_COUNT-1:0] cover_now;
  assign cover_now[C_COUNTERS_CLEAR_DECISION] = clear_s2 && valid_s3;
  assign cover_now[C_COUNTERS_CLEAR_DEAD] = clear_s2 && live_s2 && !alive_s2;
  assign cover_now[C_SAT_REAL_TIME] = !clear_s2 && live_s2 && real_time == COUNT_MAX;
  assign cover_now[C_SAT_LIVE_TIME] = !clear_s2 && alive_s2 && live_time == COUNT_MAX;
  assign cover_now[C_SAT_TRIG_COUNT] = !clear_s2 && valid_s3 && trig_count == COUNT_MAX;
  assign cover_now[C_SAT_ACCEPTED] = !clear_s2 && accepted_s3 && accepted_count == COUNT_MAX;
  assign cover_now[C_SAT_PILEUP] = !clear_s2 && pileup_s3 && pileup_count == COUNT_MAX;
  assign cover_now[C_SAT_VETOED] = !clear_s2 && vetoed_s3 && vetoed_count == COUNT_MAX;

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

  c_counters_clear_decision :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_COUNTERS_CLEAR_DECISION]);
  c_counters_clear_dead :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_COUNTERS_CLEAR_DEAD]);
  c_sat_real_time :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_SAT_REAL_TIME]);
  c_sat_live_time :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_SAT_LIVE_TIME]);
  c_sat_trig_count :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_SAT_TRIG_COUNT]);
  c_sat_accepted :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_SAT_ACCEPTED]);
  c_sat_pileup :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_SAT_PILEUP]);
  c_sat_vetoed :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_SAT_VETOED]);

  final begin
    cover_point_e point;
    if (!checks_on) $error("%m: never two clock edges in reset, nothing was checked");
    point = point.first();
    for (int index = 0; index < COVER_COUNT; index++) begin
      $display("COVER opah_pileup_counters_checker %s %0d", point.name().tolower(),
               cover_hits[index]);
      point = point.next();
    end
  end

endmodule
