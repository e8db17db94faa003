// opah_cfd: constant-fraction timing discriminator, the block top. Input stage and settings; in
// slot s2 the delay register, the signal c(n), arming and the event's stamp; the pipelined divider
// behind them; the time base, status flags and missed counter. Wiring only.
module opah_cfd #(
    parameter  int DATA_W       = opah_cfd_pkg::DATA_W_DEFAULT,
    parameter  int DELAY_MAX    = opah_cfd_pkg::DELAY_MAX_DEFAULT,
    parameter  int FRACTION_W   = opah_cfd_pkg::FRACTION_W_DEFAULT,
    parameter  int FINE_W       = opah_cfd_pkg::FINE_W_DEFAULT,
    parameter  int WINDOW_MAX   = opah_cfd_pkg::WINDOW_MAX_DEFAULT,
    parameter  int MISSED_W     = opah_cfd_pkg::MISSED_W_DEFAULT,
    parameter  int TIME_W       = opah_cfd_pkg::TIME_W_DEFAULT,
    localparam int DELAY_PIN_W  = opah_cfd_pkg::pin_w(DELAY_MAX),
    localparam int WINDOW_PIN_W = opah_cfd_pkg::pin_w(WINDOW_MAX)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // sample input, never refused
    input  logic signed [      DATA_W-1:0] in_data,
    input  logic                           in_valid,
    // control and settings
    input  logic                           flush,
    input  logic                           status_clear,
    input  logic                           time_clear,
    input  logic        [ DELAY_PIN_W-1:0] cfd_delay,
    input  logic        [  FRACTION_W-1:0] cfd_fraction,
    input  logic                           cfd_negative,
    input  logic signed [      DATA_W-1:0] arm_threshold,
    input  logic        [      DATA_W-1:0] arm_hysteresis,
    input  logic        [WINDOW_PIN_W-1:0] cross_window,
    // trigger and time event
    output logic                           cfd_trig,
    output logic                           time_valid,
    output logic        [      TIME_W-1:0] time_coarse,
    output logic        [      FINE_W-1:0] time_fine,
    output logic                           time_gap,
    // status
    output logic                           cfd_missed,
    output logic        [    MISSED_W-1:0] missed_count,
    output logic                           config_error
);

  localparam int DELAY_W = opah_cfd_pkg::value_w(DELAY_MAX);
  localparam int WINDOW_W = opah_cfd_pkg::value_w(WINDOW_MAX);
  localparam int LEVEL_W = opah_cfd_pkg::level_w(DATA_W);
  localparam int C_W = opah_cfd_pkg::c_w(DATA_W, FRACTION_W);

  if ((DATA_W < 4) || (DATA_W > 16)) begin : g_data_check
    $error("opah_cfd: DATA_W must be 4 to 16");
  end
  if ((DELAY_MAX < 1) || (DELAY_MAX > 64)) begin : g_delay_check
    $error("opah_cfd: DELAY_MAX must be 1 to 64");
  end
  if ((FRACTION_W < 1) || (FRACTION_W > 12)) begin : g_fraction_check
    $error("opah_cfd: FRACTION_W must be 1 to 12");
  end
  if ((FINE_W < 1) || (FINE_W > 16)) begin : g_fine_check
    $error("opah_cfd: FINE_W must be 1 to 16");
  end
  if ((WINDOW_MAX < 1) || (WINDOW_MAX > 1023)) begin : g_window_check
    $error("opah_cfd: WINDOW_MAX must be 1 to 1023");
  end
  if ((MISSED_W < 1) || (MISSED_W > 32)) begin : g_missed_check
    $error("opah_cfd: MISSED_W must be 1 to 32");
  end
  if ((TIME_W < 2) || (TIME_W > 64)) begin : g_time_check
    $error("opah_cfd: TIME_W must be 2 to 64");
  end

  typedef struct packed {
    logic                     valid;
    logic                     flush;
    logic                     clear;
    logic signed [DATA_W-1:0] data;
    logic [TIME_W-1:0]        stamp;
  } slot_t;

  logic                         reset_all_rst_n;
  logic        [    TIME_W-1:0] time_input_stamp_s0;
  slot_t                        input_all_slot_s1;
  slot_t                        input_all_slot_s2;
  logic        [   DELAY_W-1:0] settings_delay_tap;
  logic        [FRACTION_W-1:0] settings_signal_fraction;
  logic                         settings_signal_negative;
  logic signed [    DATA_W-1:0] settings_arming_threshold;
  logic signed [   LEVEL_W-1:0] settings_arming_level;
  logic        [  WINDOW_W-1:0] settings_arming_window;
  logic                         settings_status_error_s1;
  logic signed [    DATA_W-1:0] delay_signal_tap_s2;
  logic signed [    DATA_W-1:0] signal_all_sample_s2;
  logic signed [       C_W-1:0] signal_arming_c_s2;
  logic                         arming_all_crossing_s2;
  logic signed [       C_W-1:0] arming_divider_a_s2;
  logic                         arming_event_exact_s2;
  logic                         arming_status_missed_s2;
  logic                         divider_quotient_valid;
  logic        [    FINE_W-1:0] divider_quotient;

  opah_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(reset_all_rst_n)
  );

  // time_clear acts on the time base directly, so channels cleared by one pulse agree.
  opah_timebase #(
      .TIME_W(TIME_W)
  ) u_timebase (
      .clk       (clk),
      .rst_n     (reset_all_rst_n),
      .time_clear(time_clear),
      .time_now  (time_input_stamp_s0)
  );

  opah_cfd_input_stage #(
      .DATA_W(DATA_W),
      .TIME_W(TIME_W),
      .slot_t(slot_t)
  ) u_input_stage (
      .clk                (clk),
      .rst_n              (reset_all_rst_n),
      .in_data            (in_data),
      .in_valid           (in_valid),
      .flush              (flush),
      .status_clear       (status_clear),
      .time_input_stamp_s0(time_input_stamp_s0),
      .input_all_slot_s1  (input_all_slot_s1),
      .input_all_slot_s2  (input_all_slot_s2)
  );

  opah_cfd_settings #(
      .DATA_W    (DATA_W),
      .DELAY_MAX (DELAY_MAX),
      .FRACTION_W(FRACTION_W),
      .WINDOW_MAX(WINDOW_MAX)
  ) u_settings (
      .clk                      (clk),
      .rst_n                    (reset_all_rst_n),
      .input_settings_flush_s1  (input_all_slot_s1.flush),
      .cfd_delay                (cfd_delay),
      .cfd_fraction             (cfd_fraction),
      .cfd_negative             (cfd_negative),
      .arm_threshold            (arm_threshold),
      .arm_hysteresis           (arm_hysteresis),
      .cross_window             (cross_window),
      .settings_delay_tap       (settings_delay_tap),
      .settings_signal_fraction (settings_signal_fraction),
      .settings_signal_negative (settings_signal_negative),
      .settings_arming_threshold(settings_arming_threshold),
      .settings_arming_level    (settings_arming_level),
      .settings_arming_window   (settings_arming_window),
      .settings_status_error_s1 (settings_status_error_s1)
  );

  opah_cfd_delay #(
      .DATA_W   (DATA_W),
      .DELAY_MAX(DELAY_MAX)
  ) u_delay (
      .clk                   (clk),
      .rst_n                 (reset_all_rst_n),
      .input_delay_valid_s2  (input_all_slot_s2.valid),
      .input_delay_flush_s2  (input_all_slot_s2.flush),
      .signal_delay_sample_s2(signal_all_sample_s2),
      .settings_delay_tap    (settings_delay_tap),
      .delay_signal_tap_s2   (delay_signal_tap_s2)
  );

  opah_cfd_signal #(
      .DATA_W    (DATA_W),
      .FRACTION_W(FRACTION_W)
  ) u_signal (
      .input_signal_data_s2    (input_all_slot_s2.data),
      .settings_signal_fraction(settings_signal_fraction),
      .settings_signal_negative(settings_signal_negative),
      .delay_signal_tap_s2     (delay_signal_tap_s2),
      .signal_all_sample_s2    (signal_all_sample_s2),
      .signal_arming_c_s2      (signal_arming_c_s2)
  );

  opah_cfd_arming #(
      .DATA_W    (DATA_W),
      .FRACTION_W(FRACTION_W),
      .WINDOW_MAX(WINDOW_MAX)
  ) u_arming (
      .clk                      (clk),
      .rst_n                    (reset_all_rst_n),
      .input_arming_valid_s2    (input_all_slot_s2.valid),
      .input_arming_flush_s2    (input_all_slot_s2.flush),
      .signal_all_sample_s2     (signal_all_sample_s2),
      .signal_arming_c_s2       (signal_arming_c_s2),
      .settings_arming_threshold(settings_arming_threshold),
      .settings_arming_level    (settings_arming_level),
      .settings_arming_window   (settings_arming_window),
      .arming_all_crossing_s2   (arming_all_crossing_s2),
      .arming_divider_a_s2      (arming_divider_a_s2),
      .arming_event_exact_s2    (arming_event_exact_s2),
      .arming_status_missed_s2  (arming_status_missed_s2),
      .cfd_trig                 (cfd_trig)
  );

  opah_cfd_divider #(
      .C_W   (C_W),
      .FINE_W(FINE_W)
  ) u_divider (
      .clk                    (clk),
      .rst_n                  (reset_all_rst_n),
      .arming_divider_start_s2(arming_all_crossing_s2),
      .arming_divider_a_s2    (arming_divider_a_s2),
      .signal_divider_c_s2    (signal_arming_c_s2),
      .divider_quotient_valid (divider_quotient_valid),
      .divider_quotient       (divider_quotient)
  );

  opah_cfd_event #(
      .FINE_W(FINE_W),
      .TIME_W(TIME_W)
  ) u_event (
      .clk                   (clk),
      .rst_n                 (reset_all_rst_n),
      .input_event_valid_s2  (input_all_slot_s2.valid),
      .input_event_stamp_s2  (input_all_slot_s2.stamp),
      .arming_all_crossing_s2(arming_all_crossing_s2),
      .arming_event_exact_s2 (arming_event_exact_s2),
      .time_valid            (time_valid),
      .time_coarse           (time_coarse),
      .time_gap              (time_gap)
  );

  // Status: config_error clears with the clear of the s1 slot, where captures clamp; cfd_missed and
  // missed_count with the clear of the s2 slot, where a window ends. An event in the clearing
  // clock wins.
  opah_sticky #(
      .WIDTH(1)
  ) u_config_sticky (
      .clk         (clk),
      .rst_n       (reset_all_rst_n),
      .sticky_set  (settings_status_error_s1),
      .sticky_clear(input_all_slot_s1.clear),
      .sticky_flags(config_error)
  );

  opah_sticky #(
      .WIDTH(1)
  ) u_missed_sticky (
      .clk         (clk),
      .rst_n       (reset_all_rst_n),
      .sticky_set  (arming_status_missed_s2),
      .sticky_clear(input_all_slot_s2.clear),
      .sticky_flags(cfd_missed)
  );

  opah_sat_counter #(
      .WIDTH(MISSED_W)
  ) u_missed_counter (
      .clk        (clk),
      .rst_n      (reset_all_rst_n),
      .count_clear(input_all_slot_s2.clear),
      .count_incr (arming_status_missed_s2),
      .count_value(missed_count)
  );

  assign time_fine = divider_quotient;

  // The divider's own valid equals time_valid; it leaves only for the bound checkers. Slot s1's
  // sample only passes on to s2.
  logic unused_top_bits;
  assign unused_top_bits = ^{
    divider_quotient_valid,
    input_all_slot_s1.valid,
    input_all_slot_s1.data,
    input_all_slot_s1.stamp
  };

endmodule
