// opah_pileup_checker: concurrent SVA on the opah_pileup top, bound into it, from its pins only:
// the twins of the proofs in formal/pileup. One decision per trigger of the history, POST + 4
// clocks after it, in order; piled up and vetoed exactly by the rules; its stamp T of its pins
// clock; flags and stamp held between decisions; outputs 0 in reset; the counters partition the
// decisions, never wrap and count exactly their clocks.
module opah_pileup_checker #(
    parameter  int WINDOW_MAX    = opah_pileup_pkg::WINDOW_MAX_DEFAULT,
    parameter  int HOLDOFF_MAX   = opah_pileup_pkg::HOLDOFF_MAX_DEFAULT,
    parameter  int COUNT_W       = opah_pileup_pkg::COUNT_W_DEFAULT,
    parameter  int TIME_W        = opah_pileup_pkg::TIME_W_DEFAULT,
    localparam int WINDOW_PIN_W  = $clog2(WINDOW_MAX + 1) + 1,
    localparam int HOLDOFF_PIN_W = $clog2(HOLDOFF_MAX + 1) + 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_trig,
    input logic                     veto,
    input logic                     flush,
    input logic                     counters_clear,
    input logic                     time_clear,
    input logic [ WINDOW_PIN_W-1:0] pre_window,
    input logic [ WINDOW_PIN_W-1:0] post_window,
    input logic [HOLDOFF_PIN_W-1:0] veto_holdoff,
    input logic                     decision_valid,
    input logic                     decision_pileup,
    input logic                     decision_vetoed,
    input logic [       TIME_W-1:0] decision_stamp,
    input logic [      COUNT_W-1:0] real_time,
    input logic [      COUNT_W-1:0] live_time,
    input logic [      COUNT_W-1:0] trig_count,
    input logic [      COUNT_W-1:0] accepted_count,
    input logic [      COUNT_W-1:0] pileup_count,
    input logic [      COUNT_W-1:0] vetoed_count,
    input logic                     config_error
);

  localparam int LATENCY = 4;
  localparam int WINDOW_W = $clog2(WINDOW_MAX + 1);
  localparam int HOLDOFF_W = $clog2(HOLDOFF_MAX + 1);
  // Entry k of the due line: a decision due k clocks from this one (a trigger enters at POST + 4).
  localparam int DUE_DEPTH = WINDOW_MAX + LATENCY;
  // Clocks since the last veto clock, stopped one beyond every hold-off.
  localparam int SINCE_MAX = HOLDOFF_MAX + 1;
  localparam int SINCE_W = $clog2(SINCE_MAX + 1);
  // A pins clock's count and clear reach the counters' pins three clocks later.
  localparam int COUNT_DELAY = 3;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  typedef enum int {
    REAL,
    LIVE,
    TRIG,
    ACCEPTED,
    PILEUP,
    VETOED,
    COUNTERS
  } counter_e;

  // A trigger waiting for its decision, filed under the clock it is due in.
  typedef struct packed {
    logic              valid;
    logic              pre;
    logic              post;
    logic              dead;
    logic [TIME_W-1:0] stamp;
  } due_t;

  // Flops start from random values, so the checks start after two clock edges with rst_n low; a
  // run that never gives them fails at the end.
  bit [1:0] reset_edges_seen;
  bit       checks_on;
  initial reset_edges_seen = '0;
  always @(posedge clk) if (!rst_n) reset_edges_seen <= {reset_edges_seen[0], 1'b1};
  assign checks_on = reset_edges_seen[1];

  // The reference, from the pins: the values of the clock before, cleared while the block does
  // not register its pins.
  logic                                rst_n_d1_q;
  logic                                rst_n_d2_q;
  logic                                running_d1_q;
  logic                                time_clear_d1_q;
  logic [     TIME_W-1:0]              time_d1_q;
  logic [   WINDOW_W-1:0]              pre_set_q;
  logic [   WINDOW_W-1:0]              post_set_q;
  logic [  HOLDOFF_W-1:0]              holdoff_set_q;
  logic [ WINDOW_MAX-1:0]              history_q;
  logic [    SINCE_W-1:0]              since_veto_q;
  logic [  HOLDOFF_W-1:0]              veto_holdoff_q;
  due_t [  DUE_DEPTH-1:0]              due_q;
  logic                                decision_pileup_d1_q;
  logic                                decision_vetoed_d1_q;
  logic [     TIME_W-1:0]              decision_stamp_d1_q;
  logic [COUNT_DELAY-1:0]              real_hist_q;
  logic [COUNT_DELAY-1:0]              live_hist_q;
  logic [COUNT_DELAY-1:0]              clear_hist_q;
  logic [   COUNTERS-1:0][COUNT_W-1:0] count_d1_q;

  logic                                running;
  logic                                restart;
  logic                                flush_now;
  logic                                trig_kept;
  logic [     TIME_W-1:0]              time_now;
  logic [   WINDOW_W-1:0]              pre_now;
  logic [   WINDOW_W-1:0]              post_now;
  logic [  HOLDOFF_W-1:0]              holdoff_now;
  logic [ WINDOW_MAX-1:0]              history_now;
  logic                                pre_flag;
  logic                                dead_now;
  due_t [  DUE_DEPTH-1:0]              due_next;
  due_t                                due_now;
  logic [   COUNTERS-1:0][COUNT_W-1:0] count;
  logic [   COUNTERS-1:0]              counted;
  logic                                cleared;

  // The block registers the pins of a clock when rst_n was high in it and the two before, with no
  // fall between (the synchronizer's release seen from the pin): the specification's cycle r+1
  // is the first.
  assign running   = rst_n && rst_n_d1_q && rst_n_d2_q;
  assign restart   = running && (!running_d1_q || flush);
  assign flush_now = running && flush;
  assign trig_kept = running && in_trig && !flush;

  // The time base: 0 in reset and in the first clock out of it, then 0 after a time_clear, else
  // one more, modulo 2^TIME_W.
  assign time_now  = (!running || !running_d1_q || time_clear_d1_q) ? '0 : time_d1_q + TIME_W'(1);

  // The set in force for this clock's pins: captured, clamped, at the last restart clock.
  always_comb begin
    if (restart) begin
      pre_now = (int'(pre_window) > WINDOW_MAX) ? WINDOW_W'(WINDOW_MAX) : WINDOW_W'(pre_window);
      post_now = (int'(post_window) > WINDOW_MAX) ? WINDOW_W'(WINDOW_MAX) : WINDOW_W'(post_window);
      holdoff_now = (int'(veto_holdoff) > HOLDOFF_MAX) ? HOLDOFF_W'(HOLDOFF_MAX) :
          HOLDOFF_W'(veto_holdoff);
    end else begin
      pre_now     = pre_set_q;
      post_now    = post_set_q;
      holdoff_now = holdoff_set_q;
    end
  end

  // A restart empties the history; pre: a trigger of the history 1 .. PRE clocks back.
  assign history_now = restart ? '0 : history_q;
  always_comb begin
    pre_flag = 1'b0;
    for (int back = 1; back <= WINDOW_MAX; back++) begin
      if (back <= int'(pre_now) && history_now[back-1]) pre_flag = 1'b1;
    end
  end

  // dead: veto now, or the last veto clock s lies at most H(s) clocks back.
  assign dead_now = running && (veto || int'(since_veto_q) <= int'(veto_holdoff_q));

  // The due line one clock on: a flush drops every trigger due 4 or more clocks from now (its post
  // window reaches the flush); a trigger of the history lies in the post window of each of those;
  // the trigger of this clock enters, due POST + 4 from now.
  always_comb begin
    for (int due = 0; due < DUE_DEPTH; due++) begin
      due_next[due] = '0;
      if (due + 1 < DUE_DEPTH && running) begin
        due_next[due] = due_q[due+1];
        if (due + 1 >= LATENCY && flush_now) due_next[due] = '0;
        if (due + 1 >= LATENCY && trig_kept) due_next[due].post = 1'b1;
      end
      if (trig_kept && due == int'(post_now) + LATENCY - 1) begin
        due_next[due].valid = 1'b1;
        due_next[due].pre   = pre_flag;
        due_next[due].post  = 1'b0;
        due_next[due].dead  = dead_now;
        due_next[due].stamp = time_now;
      end
    end
  end
  assign due_now = due_q[0];

  // rst_n of the clocks before and the pins histories behind the counts, cleared at once by rst_n
  // as the block's flops are: a reset pulse between two edges, which no edge samples, restarts
  // them all the same.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_n_d1_q   <= 1'b0;
      rst_n_d2_q   <= 1'b0;
      real_hist_q  <= '0;
      live_hist_q  <= '0;
      clear_hist_q <= '0;
    end else begin
      rst_n_d1_q   <= 1'b1;
      rst_n_d2_q   <= rst_n_d1_q;
      real_hist_q  <= {real_hist_q[COUNT_DELAY-2:0], running};
      live_hist_q  <= {live_hist_q[COUNT_DELAY-2:0], running && !dead_now};
      clear_hist_q <= {clear_hist_q[COUNT_DELAY-2:0], running && counters_clear};
    end
  end

  always_ff @(posedge clk) begin
    running_d1_q         <= running;
    time_clear_d1_q      <= time_clear;
    time_d1_q            <= time_now;
    pre_set_q            <= pre_now;
    post_set_q           <= post_now;
    holdoff_set_q        <= holdoff_now;
    due_q                <= due_next;
    decision_pileup_d1_q <= decision_pileup;
    decision_vetoed_d1_q <= decision_vetoed;
    decision_stamp_d1_q  <= decision_stamp;
    count_d1_q           <= count;
    if (!running) begin
      history_q      <= '0;
      since_veto_q   <= SINCE_W'(SINCE_MAX);
      veto_holdoff_q <= '0;
    end else begin
      history_q <= {history_now[WINDOW_MAX-2:0], trig_kept};
      if (veto) begin
        since_veto_q   <= SINCE_W'(1);
        veto_holdoff_q <= holdoff_now;
      end else if (int'(since_veto_q) < SINCE_MAX) begin
        since_veto_q <= since_veto_q + SINCE_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Decisions (proof: decision).

  a_decision_latency :
  assert property (@(posedge clk) disable iff (!checks_on)
      decision_valid == (running && due_now.valid))
  else
    $error(
        "decision_valid %b; a trigger of the history due now: %b",
        decision_valid,
        running && due_now.valid
    );

  a_decision_vetoed :
  assert property (@(posedge clk) disable iff (!checks_on)
      decision_valid |-> decision_vetoed == due_now.dead)
  else $error("decision_vetoed %b, its clock dead: %b", decision_vetoed, due_now.dead);

  a_decision_pileup :
  assert property (@(posedge clk) disable iff (!checks_on)
      decision_valid |-> decision_pileup == (!due_now.dead && (due_now.pre || due_now.post)))
  else
    $error(
        "decision_pileup %b; pre %b, post %b, dead %b",
        decision_pileup,
        due_now.pre,
        due_now.post,
        due_now.dead
    );

  a_decision_stamp :
  assert property (@(posedge clk) disable iff (!checks_on)
      decision_valid |-> decision_stamp == due_now.stamp)
  else $error("decision_stamp %0d, its pins clock's T %0d", decision_stamp, due_now.stamp);

  a_decision_hold :
  assert property (@(posedge clk) disable iff (!checks_on)
      running && running_d1_q && !decision_valid |-> decision_pileup == decision_pileup_d1_q
      && decision_vetoed == decision_vetoed_d1_q && decision_stamp == decision_stamp_d1_q)
  else $error("decision_pileup, decision_vetoed or decision_stamp changed without a decision");

  a_outputs_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!checks_on)
      !running || !running_d1_q |-> {decision_valid, decision_pileup, decision_vetoed,
      decision_stamp, real_time, live_time, trig_count, accepted_count, pileup_count, vetoed_count,
      config_error} == '0)
  else $error("an output pin is not 0 in reset or in the first clock out of it");

  // ---------------------------------------------------------------------------------------------
  // Counters (proof: counters).

  assign count   = {vetoed_count, pileup_count, accepted_count, trig_count, live_time, real_time};
  assign cleared = running && clear_hist_q[COUNT_DELAY-1];
  always_comb begin
    counted[REAL]     = running && real_hist_q[COUNT_DELAY-1];
    counted[LIVE]     = running && live_hist_q[COUNT_DELAY-1];
    counted[TRIG]     = decision_valid;
    counted[ACCEPTED] = decision_valid && !decision_pileup && !decision_vetoed;
    counted[PILEUP]   = decision_valid && decision_pileup;
    counted[VETOED]   = decision_valid && decision_vetoed;
  end

  logic any_saturated;
  always_comb begin
    any_saturated = 1'b0;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      if (count[counter] == COUNT_MAX) any_saturated = 1'b1;
    end
  end

  logic [COUNT_W+1:0] category_sum;
  assign category_sum = (COUNT_W + 2)'(accepted_count) + (COUNT_W + 2)'(pileup_count) +
      (COUNT_W + 2)'(vetoed_count);

  a_partition :
  assert property (@(posedge clk) disable iff (!checks_on)
      !any_saturated |-> category_sum == (COUNT_W + 2)'(trig_count))
  else
    $error(
        "accepted %0d + piled up %0d + vetoed %0d != trig_count %0d",
        accepted_count,
        pileup_count,
        vetoed_count,
        trig_count
    );

  // Each counter: 0 in reset; after a clear 0, or 1 with a count on the same edge; all ones
  // stays; otherwise one more exactly when its event lands.
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    logic [COUNT_W-1:0] count_expected;
    assign count_expected = !running ? '0 : cleared ? (counted[counter] ? COUNT_W'(1) : '0) :
        count_d1_q[counter] == COUNT_MAX ? COUNT_MAX :
        count_d1_q[counter] + (counted[counter] ? COUNT_W'(1) : '0);

    a_count_rule :
    assert property (@(posedge clk) disable iff (!checks_on) count[counter] == count_expected)
    else
      $error(
          "%s: %0d after %0d, expected %0d",
          counter_e'(counter),
          count[counter],
          count_d1_q[counter],
          count_expected
      );
  end

  final begin
    if (!checks_on) $error("%m: never two clock edges with rst_n low, nothing was checked");
  end

endmodule
