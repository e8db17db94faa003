// opah_pileup_settings_checker: concurrent SVA on the settings unit, bound to every instance. The
// setting pins are registered every clock; the working set changes only at the edge ending a
// capture's s1 clock and then takes min(pins, maximum); it is always in range; config_error's set
// is exactly a capture that clamps. Also the test plan's clamp cover points.
module opah_pileup_settings_checker #(
    parameter  int WINDOW_MAX    = opah_pileup_pkg::WINDOW_MAX_DEFAULT,
    parameter  int HOLDOFF_MAX   = opah_pileup_pkg::HOLDOFF_MAX_DEFAULT,
    localparam int WINDOW_PIN_W  = opah_pileup_pkg::pin_w(WINDOW_MAX),
    localparam int HOLDOFF_PIN_W = opah_pileup_pkg::pin_w(HOLDOFF_MAX),
    localparam int WINDOW_W      = opah_pileup_pkg::value_w(WINDOW_MAX),
    localparam int HOLDOFF_W     = opah_pileup_pkg::value_w(HOLDOFF_MAX)
) (
    input logic                     clk,
    input logic                     rst_n,
    // the unit's ports
    input logic                     capture_s1,
    input logic [ WINDOW_PIN_W-1:0] pre_window,
    input logic [ WINDOW_PIN_W-1:0] post_window,
    input logic [HOLDOFF_PIN_W-1:0] veto_holdoff,
    input logic [     WINDOW_W-1:0] pre,
    input logic [     WINDOW_W-1:0] post,
    input logic [    HOLDOFF_W-1:0] holdoff,
    input logic                     error_s1,
    // the setting pins registered into s1
    input logic [ WINDOW_PIN_W-1:0] pre_pins_s1,
    input logic [ WINDOW_PIN_W-1:0] post_pins_s1,
    input logic [HOLDOFF_PIN_W-1:0] holdoff_pins_s1
);

  // Flops start from random values, so the checks start after two clock edges in reset.
  bit [1:0] reset_edges_seen;
  bit       checks_on;
  initial reset_edges_seen = '0;
  always @(posedge clk) if (!rst_n) reset_edges_seen <= {reset_edges_seen[0], 1'b1};
  assign checks_on = reset_edges_seen[1];

  logic pre_over;
  logic post_over;
  logic holdoff_over;
  assign pre_over = int'(pre_pins_s1) > WINDOW_MAX;
  assign post_over = int'(post_pins_s1) > WINDOW_MAX;
  assign holdoff_over = int'(holdoff_pins_s1) > HOLDOFF_MAX;

  logic                     prev_ok_q;
  logic                     prev_capture_q;
  logic [ WINDOW_PIN_W-1:0] prev_pre_window_q;
  logic [ WINDOW_PIN_W-1:0] prev_post_window_q;
  logic [HOLDOFF_PIN_W-1:0] prev_veto_holdoff_q;
  int                       prev_pre_clamped_q;
  int                       prev_post_clamped_q;
  int                       prev_holdoff_clamped_q;
  logic [     WINDOW_W-1:0] prev_pre_q;
  logic [     WINDOW_W-1:0] prev_post_q;
  logic [    HOLDOFF_W-1:0] prev_holdoff_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prev_ok_q <= 1'b0;
    else prev_ok_q <= 1'b1;
  end
  always @(posedge clk) begin
    prev_capture_q <= capture_s1;
    prev_pre_window_q <= pre_window;
    prev_post_window_q <= post_window;
    prev_veto_holdoff_q <= veto_holdoff;
    prev_pre_clamped_q <= pre_over ? WINDOW_MAX : int'(pre_pins_s1);
    prev_post_clamped_q <= post_over ? WINDOW_MAX : int'(post_pins_s1);
    prev_holdoff_clamped_q <= holdoff_over ? HOLDOFF_MAX : int'(holdoff_pins_s1);
    prev_pre_q <= pre;
    prev_post_q <= post;
    prev_holdoff_q <= holdoff;
  end

  a_pins_registered :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      prev_ok_q |-> pre_pins_s1 == prev_pre_window_q && post_pins_s1 == prev_post_window_q
      && holdoff_pins_s1 == prev_veto_holdoff_q)
  else $error("the setting pins are not registered into s1");

  a_set_at_capture :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      prev_ok_q |-> (prev_capture_q ? int'(pre) == prev_pre_clamped_q
                     && int'(post) == prev_post_clamped_q
                     && int'(holdoff) == prev_holdoff_clamped_q :
                     pre == prev_pre_q && post == prev_post_q && holdoff == prev_holdoff_q))
  else
    $error(
        "working set PRE %0d, POST %0d, HOLDOFF %0d: not held, or not the clamped capture",
        pre,
        post,
        holdoff
    );

  a_set_in_range :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      int'(pre) <= WINDOW_MAX && int'(post) <= WINDOW_MAX && int'(holdoff) <= HOLDOFF_MAX)
  else $error("working set PRE %0d, POST %0d, HOLDOFF %0d out of range", pre, post, holdoff);

  a_error_is_clamp :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      error_s1 == (capture_s1 && (pre_over || post_over || holdoff_over)))
  else
    $error(
        "config_error set %b at capture %b with clamps %b %b %b",
        error_s1,
        capture_s1,
        pre_over,
        post_over,
        holdoff_over
    );

  // ---------------------------------------------------------------------------------------------
  // Cover points of the test plan.

  typedef enum int {
    C_CLAMP_PRE,
    C_CLAMP_POST,
    C_CLAMP_HOLDOFF,
    COVER_COUNT
  } cover_point_e;

  logic [COVER_COUNT-1:0] cover_now;
  assign cover_now[C_CLAMP_PRE] = capture_s1 && pre_over;
  assign cover_now[C_CLAMP_POST] = capture_s1 && post_over;
  assign cover_now[C_CLAMP_HOLDOFF] = capture_s1 && holdoff_over;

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

  c_clamp_pre :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_CLAMP_PRE]);
  c_clamp_post :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_CLAMP_POST]);
  c_clamp_holdoff :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[C_CLAMP_HOLDOFF]);

  final begin
    cover_point_e point;
    if (!checks_on) $error("%m: never two clock edges in reset, nothing was checked");
    point = point.first();
    for (int index = 0; index < COVER_COUNT; index++) begin
      $display("COVER opah_pileup_settings_checker %s %0d", point.name().tolower(),
               cover_hits[index]);
      point = point.next();
    end
  end

endmodule
