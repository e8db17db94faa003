// opah_pileup_history_checker: the test plan's cover points that need the trigger history of the
// whole block, bound into the opah_pileup top. It keeps running counts of the history's triggers
// and vetoed triggers per s2 clock, so that the neighbours of the record read in a window are one
// subtraction: a piled-up decision whose only neighbour is vetoed, restarts and resets with
// triggers still undecided, flush held and POST changed at a restart, time_clear with decisions
// pending, status_clear racing a clamping capture.
module opah_pileup_history_checker #(
    parameter  int WINDOW_MAX = opah_pileup_pkg::WINDOW_MAX_DEFAULT,
    localparam int WINDOW_W   = opah_pileup_pkg::value_w(WINDOW_MAX)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                reset_all_rst_n,
    input logic                flush,
    // slot s1 and the settings
    input logic                status_clear_s1,
    input logic                error_s1,
    input logic [WINDOW_W-1:0] pre,
    input logic [WINDOW_W-1:0] post,
    // slot s2 and the inspection
    input logic                live_s2,
    input logic                restart_s2,
    input logic                trig_s2,
    input logic                tclear_s2,
    input logic                dead_s2
);

  // Running counts of the last HISTORY s2 clocks: a window reaches at most 2 * WINDOW_MAX + 1.
  localparam int HISTORY = 4096;

  // Flops start from random values, so the checks start after two clock edges with rst_n low.
  bit [1:0] reset_edges_seen;
  bit       checks_on;
  initial reset_edges_seen = '0;
  always @(posedge clk) if (!rst_n) reset_edges_seen <= {reset_edges_seen[0], 1'b1};
  assign checks_on = reset_edges_seen[1];

  int unsigned                trig_sums        [HISTORY];
  int unsigned                vetoed_sums      [HISTORY];
  logic                       dead_at          [HISTORY];
  int                         clock_q;
  int unsigned                trig_total_q;
  int unsigned                vetoed_total_q;
  int                         start_q;
  int unsigned                trig_base_q;
  int unsigned                vetoed_base_q;
  logic                       restarted_q;
  logic                       flush_prev_q;
  logic        [WINDOW_W-1:0] post_prev_q;

  // This clock's history: a restart starts a new one at this clock.
  int                         start_now;
  int unsigned                trig_base_now;
  int unsigned                vetoed_base_now;
  int unsigned                trig_total_now;
  int unsigned                vetoed_total_now;
  assign start_now = restart_s2 ? clock_q : start_q;
  assign trig_base_now = restart_s2 ? trig_total_q : trig_base_q;
  assign vetoed_base_now = restart_s2 ? vetoed_total_q : vetoed_base_q;
  assign trig_total_now = trig_total_q + int'(trig_s2);
  assign vetoed_total_now = vetoed_total_q + int'(trig_s2 && dead_s2);

  // Triggers (or vetoed triggers) of the history up to and including s2 clock index; the current
  // clock is index clock_q. With old set, the history before this clock's restart.
  function automatic int unsigned count_to(int index, bit vetoed, bit old);
    int start;
    start = old ? start_q : start_now;
    if (index < start)
      return vetoed ? (old ? vetoed_base_q : vetoed_base_now) : (old ? trig_base_q : trig_base_now);
    if (index == clock_q) return vetoed ? vetoed_total_now : trig_total_now;
    return vetoed ? vetoed_sums[index%HISTORY] : trig_sums[index%HISTORY];
  endfunction

  always_ff @(posedge clk or negedge reset_all_rst_n) begin
    if (!reset_all_rst_n) begin
      clock_q        <= 0;
      trig_total_q   <= 0;
      vetoed_total_q <= 0;
      start_q        <= 0;
      trig_base_q    <= 0;
      vetoed_base_q  <= 0;
      restarted_q    <= 1'b0;
      flush_prev_q   <= 1'b0;
      post_prev_q    <= '0;
    end else begin
      flush_prev_q <= flush;
      post_prev_q  <= post;
      if (live_s2) begin
        trig_sums[clock_q%HISTORY]   <= trig_total_now;
        vetoed_sums[clock_q%HISTORY] <= vetoed_total_now;
        dead_at[clock_q%HISTORY]     <= dead_s2;
        trig_total_q                 <= trig_total_now;
        vetoed_total_q               <= vetoed_total_now;
        start_q                      <= start_now;
        trig_base_q                  <= trig_base_now;
        vetoed_base_q                <= vetoed_base_now;
        clock_q                      <= clock_q + 1;
        if (restart_s2) restarted_q <= 1'b1;
      end
    end
  end

  // The record read in this clock, of s2 clock read_index, and its neighbours in its windows.
  int          read_index;
  logic        read_real;
  logic        read_trig;
  logic        read_dead;
  int unsigned neighbours;
  int unsigned vetoed_neighbours;
  assign read_index = clock_q - int'(post);
  assign read_real = live_s2 && read_index >= start_now;
  assign read_trig = read_real && count_to(
      read_index, 1'b0, 1'b0
  ) != count_to(
      read_index - 1, 1'b0, 1'b0
  );
  assign read_dead = (read_index == clock_q) ? dead_s2 : dead_at[read_index%HISTORY];
  assign neighbours = count_to(
      clock_q, 1'b0, 1'b0
  ) - count_to(
      read_index, 1'b0, 1'b0
  ) + count_to(
      read_index - 1, 1'b0, 1'b0
  ) - count_to(
      read_index - 1 - int'(pre), 1'b0, 1'b0
  );
  assign vetoed_neighbours = count_to(
      clock_q, 1'b1, 1'b0
  ) - count_to(
      read_index, 1'b1, 1'b0
  ) + count_to(
      read_index - 1, 1'b1, 1'b0
  ) - count_to(
      read_index - 1 - int'(pre), 1'b1, 1'b0
  );

  // Triggers of the history whose decisions are not on the pins yet: in the last POST + 2 s2
  // clocks, or before this clock's restart the POST clocks the old set had not read.
  logic undecided_old;
  logic pending_now;
  logic pending_before_time_clear;
  assign undecided_old = count_to(
      clock_q - 1, 1'b0, 1'b1
  ) - count_to(
      clock_q - 1 - int'(post_prev_q), 1'b0, 1'b1
  ) != 0;
  assign pending_now = count_to(
      clock_q, 1'b0, 1'b0
  ) - count_to(
      clock_q - 2 - int'(post), 1'b0, 1'b0
  ) != 0;
  assign pending_before_time_clear = count_to(
      clock_q - 1, 1'b0, 1'b0
  ) - count_to(
      clock_q - 2 - int'(post), 1'b0, 1'b0
  ) != 0;

  // Pending decisions in the clock before, kept through a reset so that its clock knows.
  logic pending_before_q;
  always @(posedge clk) pending_before_q <= reset_all_rst_n && live_s2 && pending_now;

  typedef enum int {
    C_NEIGHBOUR_VETOED,
    C_FLUSH_PENDING,
    C_FLUSH_HELD,
    C_FLUSH_POST_CHANGE,
    C_RESET_PENDING,
    C_TIME_CLEAR_PENDING,
    C_STATUS_CLEAR_RACE,
    COVER_COUNT
  } cover_point_e;

  logic [COVER_COUNT-1:0] cover_now;
  assign cover_now[C_NEIGHBOUR_VETOED] = read_trig && !read_dead && neighbours == 1
      && vetoed_neighbours == 1;
  assign cover_now[C_FLUSH_PENDING] = live_s2 && restart_s2 && restarted_q && undecided_old;
  assign cover_now[C_FLUSH_HELD] = reset_all_rst_n && flush && flush_prev_q;
  assign cover_now[C_FLUSH_POST_CHANGE] = live_s2 && restart_s2 && restarted_q
      && post != post_prev_q;
  // The synchronized reset: low at the next edge also after a pulse of rst_n between two edges.
  assign cover_now[C_RESET_PENDING] = !reset_all_rst_n && pending_before_q;
  assign cover_now[C_TIME_CLEAR_PENDING] = live_s2 && tclear_s2 && pending_before_time_clear;
  assign cover_now[C_STATUS_CLEAR_RACE] = status_clear_s1 && error_s1;

  logic cover_on;
  assign cover_on = checks_on;

  // The simulator runs no action block of a cover property, so the hits are also counted here.
  int unsigned cover_hits[COVER_COUNT];
  initial cover_hits = '{default: 0};
  always @(posedge clk) begin
    if (cover_on) begin
      for (int point = 0; point < COVER_COUNT; point++) begin
        if (cover_now[point] && (reset_all_rst_n || point == C_RESET_PENDING)) begin
          cover_hits[point] <= cover_hits[point] + 1;
        end
      end
    end
  end

  c_neighbour_vetoed :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n)
      cover_now[C_NEIGHBOUR_VETOED]);
  c_flush_pending :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n)
      cover_now[C_FLUSH_PENDING]);
  c_flush_held :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n)
      cover_now[C_FLUSH_HELD]);
  c_flush_post_change :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n)
      cover_now[C_FLUSH_POST_CHANGE]);
  c_reset_pending :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_RESET_PENDING]);
  c_time_clear_pending :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n)
      cover_now[C_TIME_CLEAR_PENDING]);
  c_status_clear_race :
  cover property (@(posedge clk) disable iff (!cover_on || !reset_all_rst_n)
      cover_now[C_STATUS_CLEAR_RACE]);

  final begin
    cover_point_e point;
    if (!checks_on) $error("%m: never two clock edges with rst_n low, nothing was checked");
    point = point.first();
    for (int index = 0; index < COVER_COUNT; index++) begin
      $display("COVER opah_pileup_history_checker %s %0d", point.name().tolower(),
               cover_hits[index]);
      point = point.next();
    end
  end

endmodule
