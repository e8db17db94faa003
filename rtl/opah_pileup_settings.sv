// opah_pileup_settings: registers pre_window, post_window and veto_holdoff into s1 every clock and
// captures them, clamped to WINDOW_MAX and HOLDOFF_MAX, in the clock a restart's pins are in s1;
// a clamp sets config_error. Every use of the working set is in s2 or later.
module opah_pileup_settings #(
    parameter  int WINDOW_MAX    = opah_pileup_pkg::WINDOW_MAX_DEFAULT,
    parameter  int HOLDOFF_MAX   = opah_pileup_pkg::HOLDOFF_MAX_DEFAULT,
    localparam int WINDOW_PIN_W  = opah_pileup_pkg::pin_w(WINDOW_MAX),
    localparam int HOLDOFF_PIN_W = opah_pileup_pkg::pin_w(HOLDOFF_MAX),
    localparam int WINDOW_W      = opah_pileup_pkg::value_w(WINDOW_MAX),
    localparam int HOLDOFF_W     = opah_pileup_pkg::value_w(HOLDOFF_MAX)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     input_settings_capture_s1,
    input  logic [ WINDOW_PIN_W-1:0] pre_window,
    input  logic [ WINDOW_PIN_W-1:0] post_window,
    input  logic [HOLDOFF_PIN_W-1:0] veto_holdoff,
    output logic [     WINDOW_W-1:0] settings_inspect_pre,
    output logic [     WINDOW_W-1:0] settings_all_post,
    output logic [    HOLDOFF_W-1:0] settings_inspect_holdoff,
    output logic                     settings_status_error_s1
);

  localparam logic [WINDOW_PIN_W-1:0] WINDOW_LIMIT = WINDOW_PIN_W'(WINDOW_MAX);
  localparam logic [HOLDOFF_PIN_W-1:0] HOLDOFF_LIMIT = HOLDOFF_PIN_W'(HOLDOFF_MAX);

  if (WINDOW_MAX < 1 || HOLDOFF_MAX < 1) begin : g_range_check
    $error("opah_pileup_settings: WINDOW_MAX and HOLDOFF_MAX must be at least 1");
  end

  logic [ WINDOW_PIN_W-1:0] settings_pre_pins_s1;
  logic [ WINDOW_PIN_W-1:0] settings_post_pins_s1;
  logic [HOLDOFF_PIN_W-1:0] settings_holdoff_pins_s1;
  logic                     settings_pre_over_s1;
  logic                     settings_post_over_s1;
  logic                     settings_holdoff_over_s1;
  logic [     WINDOW_W-1:0] settings_pre_clamped_s1;
  logic [     WINDOW_W-1:0] settings_post_clamped_s1;
  logic [    HOLDOFF_W-1:0] settings_holdoff_clamped_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_pre_pins_s1     <= '0;
      settings_post_pins_s1    <= '0;
      settings_holdoff_pins_s1 <= '0;
    end else begin
      settings_pre_pins_s1     <= pre_window;
      settings_post_pins_s1    <= post_window;
      settings_holdoff_pins_s1 <= veto_holdoff;
    end
  end

  // Every value from 0 to the maximum is legal: a window of 0 is empty, a hold-off of 0 makes only
  // the veto clocks dead. Only values above the maximum clamp.
  assign settings_pre_over_s1 = (settings_pre_pins_s1 > WINDOW_LIMIT);
  assign settings_post_over_s1 = (settings_post_pins_s1 > WINDOW_LIMIT);
  assign settings_holdoff_over_s1 = (settings_holdoff_pins_s1 > HOLDOFF_LIMIT);

  assign settings_pre_clamped_s1 = settings_pre_over_s1 ? WINDOW_W'(WINDOW_MAX) :
      settings_pre_pins_s1[WINDOW_W-1:0];
  assign settings_post_clamped_s1 = settings_post_over_s1 ? WINDOW_W'(WINDOW_MAX) :
      settings_post_pins_s1[WINDOW_W-1:0];
  assign settings_holdoff_clamped_s1 = settings_holdoff_over_s1 ? HOLDOFF_W'(HOLDOFF_MAX) :
      settings_holdoff_pins_s1[HOLDOFF_W-1:0];

  assign settings_status_error_s1 = input_settings_capture_s1 &
      (settings_pre_over_s1 | settings_post_over_s1 | settings_holdoff_over_s1);

  // The working set, loaded at the edge that ends the capture clock; between captures the pins
  // have no effect.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_inspect_pre     <= '0;
      settings_all_post        <= '0;
      settings_inspect_holdoff <= '0;
    end else if (input_settings_capture_s1) begin
      settings_inspect_pre     <= settings_pre_clamped_s1;
      settings_all_post        <= settings_post_clamped_s1;
      settings_inspect_holdoff <= settings_holdoff_clamped_s1;
    end
  end

endmodule
