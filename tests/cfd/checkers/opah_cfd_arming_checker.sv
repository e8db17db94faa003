// opah_cfd_arming_checker: concurrent SVA on the arming unit, bound to every instance. A shadow of
// the specification's state table (state, window count, c(n-1)) checks every transition, the
// crossing and missed decisions and cfd_trig; cfd_trig is never high two clocks running and only
// after an ARMED evaluation; the window count is below W on every ARMED evaluation. Also the test
// plan's cover points of the arming decisions.
module opah_cfd_arming_checker #(
    parameter  int DATA_W     = opah_cfd_pkg::DATA_W_DEFAULT,
    parameter  int FRACTION_W = opah_cfd_pkg::FRACTION_W_DEFAULT,
    parameter  int WINDOW_MAX = opah_cfd_pkg::WINDOW_MAX_DEFAULT,
    localparam int C_W        = opah_cfd_pkg::c_w(DATA_W, FRACTION_W),
    localparam int LEVEL_W    = opah_cfd_pkg::level_w(DATA_W),
    localparam int WINDOW_W   = opah_cfd_pkg::value_w(WINDOW_MAX)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    // the unit's ports
    input logic                                    valid_s2,
    input logic                                    flush_s2,
    input logic signed              [  DATA_W-1:0] sample_s2,
    input logic signed              [     C_W-1:0] c_s2,
    input logic signed              [  DATA_W-1:0] threshold,
    input logic signed              [ LEVEL_W-1:0] level,
    input logic                     [WINDOW_W-1:0] window,
    input logic                                    crossing_s2,
    input logic signed              [     C_W-1:0] divider_a_s2,
    input logic                                    exact_s2,
    input logic                                    missed_s2,
    input logic                                    cfd_trig,
    // the unit's state registers
    input opah_cfd_pkg::arm_state_e                state_q,
    input logic                     [WINDOW_W-1:0] count_q,
    input logic signed              [     C_W-1:0] c_prev_q
);

  localparam longint FRACTION_ONE = 64'd1 << FRACTION_W;
  localparam longint DATA_MAX = (64'sd1 <<< (DATA_W - 1)) - 1;
  localparam longint DATA_MIN = -(64'sd1 <<< (DATA_W - 1));
  // The extremes of c(n) over every x'(n), x'(n-D) and code k (Number formats).
  localparam longint C_MAX = (FRACTION_ONE - 1) * DATA_MAX - FRACTION_ONE * DATA_MIN;
  localparam longint C_MIN = (FRACTION_ONE - 1) * DATA_MIN - FRACTION_ONE * DATA_MAX;
  // Valid samples after a crossing up to the next one at the closest spacing.
  localparam int CLOSEST_SPACING = 3;

  // Flops start from random values, so the checks start after two clock edges in reset; a run that
  // never gives them fails at the end.
  bit [1:0] reset_edges_seen;
  bit       checks_on;
  initial reset_edges_seen = '0;
  always @(posedge clk) if (!rst_n) reset_edges_seen <= {reset_edges_seen[0], 1'b1};
  assign checks_on = reset_edges_seen[1];

  // ---------------------------------------------------------------------------------------------
  // The specification's table, per valid sample in s2, from the shadow's state at the start of the
  // clock. A flush slot wins over a sample.
  opah_cfd_pkg::arm_state_e           shadow_state_q;
  int unsigned                        shadow_count_q;
  logic signed              [C_W-1:0] shadow_c_prev_q;
  logic                               take;
  logic                               below_level;
  logic                               at_threshold;
  logic                               expect_crossing;
  logic                               expect_missed;
  logic                               expect_arm;
  logic                               armed_evaluation;

  assign take = valid_s2 && !flush_s2;
  assign below_level = longint'(sample_s2) < longint'(level);
  assign at_threshold = sample_s2 >= threshold;
  assign armed_evaluation = take && shadow_state_q == opah_cfd_pkg::ARM_ARMED;
  assign expect_crossing = armed_evaluation && shadow_c_prev_q > 0 && c_s2 <= 0;
  assign expect_missed = armed_evaluation && !expect_crossing && shadow_count_q + 1 == int'(window);
  assign expect_arm = take && shadow_state_q == opah_cfd_pkg::ARM_READY && at_threshold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_state_q  <= opah_cfd_pkg::ARM_WAIT;
      shadow_count_q  <= 0;
      shadow_c_prev_q <= '0;
    end else if (flush_s2) begin
      shadow_state_q  <= opah_cfd_pkg::ARM_WAIT;
      shadow_count_q  <= 0;
      shadow_c_prev_q <= '0;
    end else if (take) begin
      shadow_c_prev_q <= c_s2;
      case (shadow_state_q)
        opah_cfd_pkg::ARM_WAIT: if (below_level) shadow_state_q <= opah_cfd_pkg::ARM_READY;
        opah_cfd_pkg::ARM_READY:
        if (at_threshold) begin
          shadow_state_q <= opah_cfd_pkg::ARM_ARMED;
          shadow_count_q <= 0;
        end
        default:
        if (expect_crossing || expect_missed) begin
          shadow_state_q <= opah_cfd_pkg::ARM_WAIT;
        end else begin
          shadow_count_q <= shadow_count_q + 1;
        end
      endcase
    end
  end

  // The previous clock: cfd_trig, and whether it held an ARMED evaluation of a valid sample.
  logic trig_prev_q;
  logic armed_evaluation_prev_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_prev_q             <= 1'b0;
      armed_evaluation_prev_q <= 1'b0;
    end else begin
      trig_prev_q             <= cfd_trig;
      armed_evaluation_prev_q <= state_q == opah_cfd_pkg::ARM_ARMED && take;
    end
  end

  // cfd_trig is never high two clocks running, and only in the clock after an ARMED evaluation.
  a_trig_single_armed :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      cfd_trig |-> !trig_prev_q && armed_evaluation_prev_q)
  else $error("cfd_trig high two clocks running or without an ARMED evaluation before it");

  // cfd_trig is the crossing of the clock before, registered.
  a_trig_follows_crossing :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) crossing_s2 |=> cfd_trig)
  else $error("a crossing without cfd_trig in the next clock");

  a_trig_only_after_crossing :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) !crossing_s2 |=> !cfd_trig)
  else $error("cfd_trig without a crossing in the clock before");

  // The state is one of the three named states.
  a_state_legal :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      state_q inside {opah_cfd_pkg::ARM_WAIT, opah_cfd_pkg::ARM_READY, opah_cfd_pkg::ARM_ARMED})
  else $error("arming state %0d is not a named state", state_q);

  // Every transition of the table, c(n-1), and the window count while ARMED.
  a_state_table :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      state_q == shadow_state_q && c_prev_q == shadow_c_prev_q)
  else
    $error(
        "arming state %0d, c(n-1) %0d; the table gives %0d, %0d",
        state_q,
        c_prev_q,
        shadow_state_q,
        shadow_c_prev_q
    );

  a_window_count :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      shadow_state_q == opah_cfd_pkg::ARM_ARMED |-> int'(count_q) == shadow_count_q)
  else $error("window count %0d while ARMED, the table gives %0d", count_q, shadow_count_q);

  // The window count is below W on every ARMED evaluation of a valid sample. It is not asserted in
  // the clock after a flush that captures a smaller W: that clock's slot is the flush's, empty.
  a_window_below :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      state_q == opah_cfd_pkg::ARM_ARMED && take |-> count_q < window)
  else $error("ARMED evaluation with window count %0d, W = %0d", count_q, window);

  // The crossing and the missed decision of the table, and the crossing's operands: a = c(n-1) > 0
  // >= c(n), with the coarse choice on c(n) = 0.
  a_crossing_rule :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      crossing_s2 == expect_crossing && missed_s2 == expect_missed)
  else
    $error(
        "crossing %b, missed %b; the table gives %b, %b",
        crossing_s2,
        missed_s2,
        expect_crossing,
        expect_missed
    );

  a_crossing_operands :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      crossing_s2 |-> divider_a_s2 == shadow_c_prev_q && divider_a_s2 > 0 && c_s2 <= 0
      && exact_s2 == (c_s2 == 0))
  else $error("crossing operands a %0d, c(n) %0d, exact %b", divider_a_s2, c_s2, exact_s2);

  // ---------------------------------------------------------------------------------------------
  // Cover points of the test plan.

  // Whether the block has been armed since its last capture (a later WAIT to READY is a re-arm
  // after the hysteresis), the previous clock's s2 slot, and the valid samples since the last
  // crossing.
  logic        armed_since_capture_q;
  logic        slot_valid_prev_q;
  int unsigned samples_since_crossing_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_since_capture_q    <= 1'b0;
      slot_valid_prev_q        <= 1'b0;
      samples_since_crossing_q <= 0;
    end else begin
      slot_valid_prev_q <= take;
      if (flush_s2) armed_since_capture_q <= 1'b0;
      else if (expect_arm) armed_since_capture_q <= 1'b1;
      if (take) begin
        if (crossing_s2) samples_since_crossing_q <= 0;
        else if (samples_since_crossing_q < CLOSEST_SPACING) begin
          samples_since_crossing_q <= samples_since_crossing_q + 1;
        end
      end
    end
  end

  typedef enum int {
    C_ARM,
    C_REARM,
    C_CROSS_NEGATIVE,
    C_CROSS_ZERO,
    C_CROSS_FIRST,
    C_CROSS_LAST,
    C_MISSED,
    C_CLOSE_CROSSINGS,
    C_CROSS_GAP,
    C_GAP_ARMED,
    C_FLUSH_WAIT,
    C_FLUSH_READY,
    C_FLUSH_ARMED,
    C_WINDOW_MIN,
    C_WINDOW_MAX,
    C_C_LARGEST,
    C_C_SMALLEST,
    COVER_COUNT
  } cover_point_e;

  logic [COVER_COUNT-1:0] cover_now;
  assign cover_now[C_ARM] = expect_arm;
  assign cover_now[C_REARM] = take && shadow_state_q == opah_cfd_pkg::ARM_WAIT && below_level
      && armed_since_capture_q;
  assign cover_now[C_CROSS_NEGATIVE] = crossing_s2 && c_s2 < 0;
  assign cover_now[C_CROSS_ZERO] = crossing_s2 && c_s2 == 0;
  assign cover_now[C_CROSS_FIRST] = crossing_s2 && count_q == '0;
  assign cover_now[C_CROSS_LAST] = crossing_s2 && int'(count_q) + 1 == int'(window);
  assign cover_now[C_MISSED] = missed_s2;
  assign cover_now[C_CLOSE_CROSSINGS] = crossing_s2 &&
      samples_since_crossing_q == CLOSEST_SPACING - 1;
  assign cover_now[C_CROSS_GAP] = crossing_s2 && !slot_valid_prev_q;
  assign cover_now[C_GAP_ARMED] = shadow_state_q == opah_cfd_pkg::ARM_ARMED && !valid_s2
      && !flush_s2;
  assign cover_now[C_FLUSH_WAIT] = flush_s2 && shadow_state_q == opah_cfd_pkg::ARM_WAIT;
  assign cover_now[C_FLUSH_READY] = flush_s2 && shadow_state_q == opah_cfd_pkg::ARM_READY;
  assign cover_now[C_FLUSH_ARMED] = flush_s2 && shadow_state_q == opah_cfd_pkg::ARM_ARMED;
  assign cover_now[C_WINDOW_MIN] = expect_arm && window == WINDOW_W'(1);
  assign cover_now[C_WINDOW_MAX] = expect_arm && window == WINDOW_W'(WINDOW_MAX);
  assign cover_now[C_C_LARGEST] = take && longint'(c_s2) == C_MAX;
  assign cover_now[C_C_SMALLEST] = take && longint'(c_s2) == C_MIN;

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

  c_arm :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_ARM]);
  c_rearm :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_REARM]);
  c_cross_negative :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_CROSS_NEGATIVE]);
  c_cross_zero :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_CROSS_ZERO]);
  c_cross_first :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_CROSS_FIRST]);
  c_cross_last :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_CROSS_LAST]);
  c_missed :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_MISSED]);
  c_close_crossings :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_CLOSE_CROSSINGS]);
  c_cross_gap :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_CROSS_GAP]);
  c_gap_armed :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_GAP_ARMED]);
  c_flush_wait :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_FLUSH_WAIT]);
  c_flush_ready :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_FLUSH_READY]);
  c_flush_armed :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_FLUSH_ARMED]);
  c_window_min :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_WINDOW_MIN]);
  c_window_max :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_WINDOW_MAX]);
  c_c_largest :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_C_LARGEST]);
  c_c_smallest :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_C_SMALLEST]);

  final begin
    cover_point_e point;
    if (!checks_on) $error("%m: never two clock edges in reset, nothing was checked");
    point = point.first();
    for (int index = 0; index < COVER_COUNT; index++) begin
      $display("COVER opah_cfd_arming_checker %s %0d", point.name().tolower(), cover_hits[index]);
      point = point.next();
    end
  end

endmodule
