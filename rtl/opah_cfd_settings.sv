// opah_cfd_settings: registers the setting pins into s1 every clock and captures them into the
// working set in the clock the first pins after reset or a flush's pins are in s1: D and W clamped
// to 1 .. their maxima (a clamp sets config_error), the re-arm level L = thr - hyst formed once.
module opah_cfd_settings #(
    parameter  int DATA_W       = opah_cfd_pkg::DATA_W_DEFAULT,
    parameter  int DELAY_MAX    = opah_cfd_pkg::DELAY_MAX_DEFAULT,
    parameter  int FRACTION_W   = opah_cfd_pkg::FRACTION_W_DEFAULT,
    parameter  int WINDOW_MAX   = opah_cfd_pkg::WINDOW_MAX_DEFAULT,
    localparam int DELAY_PIN_W  = opah_cfd_pkg::pin_w(DELAY_MAX),
    localparam int WINDOW_PIN_W = opah_cfd_pkg::pin_w(WINDOW_MAX),
    localparam int DELAY_W      = opah_cfd_pkg::value_w(DELAY_MAX),
    localparam int WINDOW_W     = opah_cfd_pkg::value_w(WINDOW_MAX),
    localparam int LEVEL_W      = opah_cfd_pkg::level_w(DATA_W)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           input_settings_flush_s1,
    input  logic        [ DELAY_PIN_W-1:0] cfd_delay,
    input  logic        [  FRACTION_W-1:0] cfd_fraction,
    input  logic                           cfd_negative,
    input  logic signed [      DATA_W-1:0] arm_threshold,
    input  logic        [      DATA_W-1:0] arm_hysteresis,
    input  logic        [WINDOW_PIN_W-1:0] cross_window,
    output logic        [     DELAY_W-1:0] settings_delay_tap,
    output logic        [  FRACTION_W-1:0] settings_signal_fraction,
    output logic                           settings_signal_negative,
    output logic signed [      DATA_W-1:0] settings_arming_threshold,
    output logic signed [     LEVEL_W-1:0] settings_arming_level,
    output logic        [    WINDOW_W-1:0] settings_arming_window,
    output logic                           settings_status_error_s1
);

  localparam logic [DELAY_PIN_W-1:0] DELAY_LIMIT = DELAY_PIN_W'(DELAY_MAX);
  localparam logic [WINDOW_PIN_W-1:0] WINDOW_LIMIT = WINDOW_PIN_W'(WINDOW_MAX);
  localparam logic [DELAY_W-1:0] DELAY_ONE = DELAY_W'(1);
  localparam logic [WINDOW_W-1:0] WINDOW_ONE = WINDOW_W'(1);

  if (DELAY_MAX < 1 || WINDOW_MAX < 1) begin : g_range_check
    $error("opah_cfd_settings: DELAY_MAX and WINDOW_MAX must be at least 1");
  end

  logic                           settings_first_q;
  logic                           settings_init_s1;
  logic                           settings_capture_s1;

  logic        [ DELAY_PIN_W-1:0] settings_delay_pins_s1;
  logic        [  FRACTION_W-1:0] settings_fraction_pins_s1;
  logic                           settings_negative_pins_s1;
  logic signed [      DATA_W-1:0] settings_threshold_pins_s1;
  logic        [      DATA_W-1:0] settings_hysteresis_pins_s1;
  logic        [WINDOW_PIN_W-1:0] settings_window_pins_s1;

  logic                           settings_delay_zero_s1;
  logic                           settings_delay_over_s1;
  logic                           settings_window_zero_s1;
  logic                           settings_window_over_s1;
  logic        [     DELAY_W-1:0] settings_delay_clamped_s1;
  logic        [    WINDOW_W-1:0] settings_window_clamped_s1;
  logic signed [     LEVEL_W-1:0] settings_threshold_wide_s1;
  logic signed [     LEVEL_W-1:0] settings_hysteresis_wide_s1;
  logic signed [     LEVEL_W-1:0] settings_level_s1;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_delay_pins_s1      <= '0;
      settings_fraction_pins_s1   <= '0;
      settings_negative_pins_s1   <= 1'b0;
      settings_threshold_pins_s1  <= '0;
      settings_hysteresis_pins_s1 <= '0;
      settings_window_pins_s1     <= '0;
    end else begin
      settings_delay_pins_s1      <= cfd_delay;
      settings_fraction_pins_s1   <= cfd_fraction;
      settings_negative_pins_s1   <= cfd_negative;
      settings_threshold_pins_s1  <= arm_threshold;
      settings_hysteresis_pins_s1 <= arm_hysteresis;
      settings_window_pins_s1     <= cross_window;
    end
  end

  assign settings_capture_s1 = settings_init_s1 | input_settings_flush_s1;

  // D and W are at least 1: a delay of 0 has no tap and a window of 0 could never be tested.
  assign settings_delay_zero_s1 = (settings_delay_pins_s1 == '0);
  assign settings_delay_over_s1 = (settings_delay_pins_s1 > DELAY_LIMIT);
  assign settings_window_zero_s1 = (settings_window_pins_s1 == '0);
  assign settings_window_over_s1 = (settings_window_pins_s1 > WINDOW_LIMIT);

  always_comb begin
    if (settings_delay_zero_s1) begin
      settings_delay_clamped_s1 = DELAY_ONE;
    end else if (settings_delay_over_s1) begin
      settings_delay_clamped_s1 = DELAY_W'(DELAY_MAX);
    end else begin
      settings_delay_clamped_s1 = settings_delay_pins_s1[DELAY_W-1:0];
    end
  end

  always_comb begin
    if (settings_window_zero_s1) begin
      settings_window_clamped_s1 = WINDOW_ONE;
    end else if (settings_window_over_s1) begin
      settings_window_clamped_s1 = WINDOW_W'(WINDOW_MAX);
    end else begin
      settings_window_clamped_s1 = settings_window_pins_s1[WINDOW_W-1:0];
    end
  end

  assign settings_status_error_s1 = settings_capture_s1 & (settings_delay_zero_s1 |
      settings_delay_over_s1 | settings_window_zero_s1 | settings_window_over_s1);

  // Two bits wider than a sample, so thr - hyst never wraps.
  assign settings_threshold_wide_s1 = LEVEL_W'(settings_threshold_pins_s1);
  assign settings_hysteresis_wide_s1 = LEVEL_W'(signed'({1'b0, settings_hysteresis_pins_s1}));
  assign settings_level_s1 = settings_threshold_wide_s1 - settings_hysteresis_wide_s1;

  // The working set: loaded at the edge that ends the capture clock. Every use is in s2 or later,
  // so the sample in s1 in that clock is already judged with it; between captures the pins have
  // no effect.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_delay_tap        <= DELAY_ONE;
      settings_signal_fraction  <= '0;
      settings_signal_negative  <= 1'b0;
      settings_arming_threshold <= '0;
      settings_arming_level     <= '0;
      settings_arming_window    <= WINDOW_ONE;
    end else if (settings_capture_s1) begin
      settings_delay_tap        <= settings_delay_clamped_s1;
      settings_signal_fraction  <= settings_fraction_pins_s1;
      settings_signal_negative  <= settings_negative_pins_s1;
      settings_arming_threshold <= settings_threshold_pins_s1;
      settings_arming_level     <= settings_level_s1;
      settings_arming_window    <= settings_window_clamped_s1;
    end
  end

endmodule
