// opah_baseline_settings: registers the setting pins into s1 every clock and captures them,
// clamped, into the working set in the clock the first pins after reset or a flush's pins are in
// s1; a clamp sets config_error. In that clock H and G are handed straight to their units.
module opah_baseline_settings #(
    parameter  int DATA_W        = opah_baseline_pkg::DATA_W_DEFAULT,
    parameter  int AVG_LOG2_MAX  = opah_baseline_pkg::AVG_LOG2_MAX_DEFAULT,
    parameter  int PRE_GUARD_MAX = opah_baseline_pkg::PRE_GUARD_MAX_DEFAULT,
    parameter  int HOLD_MAX      = opah_baseline_pkg::HOLD_MAX_DEFAULT,
    localparam int N_W           = opah_baseline_pkg::value_w(AVG_LOG2_MAX),
    localparam int G_W           = opah_baseline_pkg::value_w(PRE_GUARD_MAX),
    localparam int H_W           = opah_baseline_pkg::value_w(HOLD_MAX),
    localparam int AVG_PIN_W     = opah_baseline_pkg::pin_w(AVG_LOG2_MAX),
    localparam int GUARD_PIN_W   = opah_baseline_pkg::pin_w(PRE_GUARD_MAX),
    localparam int HOLD_PIN_W    = opah_baseline_pkg::pin_w(HOLD_MAX)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   input_all_flush_s1,
    input  logic [  AVG_PIN_W-1:0] avg_log2,
    input  logic [     DATA_W-1:0] gate_threshold,
    input  logic [ HOLD_PIN_W-1:0] gate_hold,
    input  logic [GUARD_PIN_W-1:0] pre_guard,
    output logic [        N_W-1:0] settings_window_avg_log2,
    output logic [     DATA_W-1:0] settings_gate_threshold,
    output logic [        H_W-1:0] settings_gate_hold,
    output logic [        G_W-1:0] settings_guard_pre_guard,
    output logic                   settings_status_error_s1
);

  localparam logic [AVG_PIN_W-1:0] AVG_LIMIT = AVG_PIN_W'(AVG_LOG2_MAX);
  localparam logic [GUARD_PIN_W-1:0] GUARD_LIMIT = GUARD_PIN_W'(PRE_GUARD_MAX);
  localparam logic [HOLD_PIN_W-1:0] HOLD_LIMIT = HOLD_PIN_W'(HOLD_MAX);

  logic                   settings_first_q;
  logic                   settings_init_s1;
  logic                   settings_capture_s1;

  logic [  AVG_PIN_W-1:0] settings_avg_pins_s1;
  logic [     DATA_W-1:0] settings_threshold_pins_s1;
  logic [ HOLD_PIN_W-1:0] settings_hold_pins_s1;
  logic [GUARD_PIN_W-1:0] settings_guard_pins_s1;

  logic                   settings_avg_over_s1;
  logic                   settings_hold_over_s1;
  logic                   settings_guard_over_s1;

  logic [        N_W-1:0] settings_n_clamped_s1;
  logic [        H_W-1:0] settings_h_clamped_s1;
  logic [        G_W-1:0] settings_g_clamped_s1;

  logic [        H_W-1:0] settings_h_q;
  logic [        G_W-1:0] settings_g_q;

  // settings_first_q marks the first clock out of reset, the first whose pins are registered;
  // settings_init_s1 marks the next clock, when those pins are in s1: the reset capture.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_first_q <= 1'b1;
      settings_init_s1 <= 1'b0;
    end else begin
      settings_first_q <= 1'b0;
      settings_init_s1 <= settings_first_q;
    end
  end

  // The pins with the sample of their clock, every clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_avg_pins_s1       <= '0;
      settings_threshold_pins_s1 <= '0;
      settings_hold_pins_s1      <= '0;
      settings_guard_pins_s1     <= '0;
    end else begin
      settings_avg_pins_s1       <= avg_log2;
      settings_threshold_pins_s1 <= gate_threshold;
      settings_hold_pins_s1      <= gate_hold;
      settings_guard_pins_s1     <= pre_guard;
    end
  end

  assign settings_capture_s1 = settings_init_s1 | input_all_flush_s1;

  // Each clamped setting to its maximum; the threshold is legal at every value.
  assign settings_avg_over_s1 = (settings_avg_pins_s1 > AVG_LIMIT);
  assign settings_hold_over_s1 = (settings_hold_pins_s1 > HOLD_LIMIT);
  assign settings_guard_over_s1 = (settings_guard_pins_s1 > GUARD_LIMIT);

  assign settings_n_clamped_s1 = settings_avg_over_s1 ? N_W'(AVG_LOG2_MAX) :
      settings_avg_pins_s1[N_W-1:0];
  assign settings_h_clamped_s1 = settings_hold_over_s1 ? H_W'(HOLD_MAX) :
      settings_hold_pins_s1[H_W-1:0];
  assign settings_g_clamped_s1 = settings_guard_over_s1 ? G_W'(PRE_GUARD_MAX) :
      settings_guard_pins_s1[G_W-1:0];

  assign settings_status_error_s1 = settings_capture_s1 &
      (settings_avg_over_s1 | settings_hold_over_s1 | settings_guard_over_s1);

  // The working set; between captures the pins have no effect.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_window_avg_log2 <= '0;
      settings_gate_threshold  <= '0;
      settings_h_q             <= '0;
      settings_g_q             <= '0;
    end else if (settings_capture_s1) begin
      settings_window_avg_log2 <= settings_n_clamped_s1;
      settings_gate_threshold  <= settings_threshold_pins_s1;
      settings_h_q             <= settings_h_clamped_s1;
      settings_g_q             <= settings_g_clamped_s1;
    end
  end

  // The gate and the line act on the s1 slot of the capture clock itself (after reset, the first
  // sample), so they take the new H and G in that clock. N is first used by the window in s2 and
  // T only once the window is full, both after the working set is loaded.
  assign settings_gate_hold = settings_capture_s1 ? settings_h_clamped_s1 : settings_h_q;
  assign settings_guard_pre_guard = settings_capture_s1 ? settings_g_clamped_s1 : settings_g_q;

endmodule
