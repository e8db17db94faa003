// tb_opah_cfd_if: the pins of opah_cfd as the top-level bench drives and samples them.
interface tb_opah_cfd_if #(
    parameter int DATA_W       = 16,
    parameter int DELAY_PIN_W  = 7,
    parameter int FRACTION_W   = 8,
    parameter int FINE_W       = 10,
    parameter int WINDOW_PIN_W = 9,
    parameter int MISSED_W     = 16,
    parameter int TIME_W       = 48
) (
    input logic clk
);
  logic                           rst_n;
  logic signed [      DATA_W-1:0] in_data;
  logic                           in_valid;
  logic                           flush;
  logic                           status_clear;
  logic                           time_clear;
  logic        [ DELAY_PIN_W-1:0] cfd_delay;
  logic        [  FRACTION_W-1:0] cfd_fraction;
  logic                           cfd_negative;
  logic signed [      DATA_W-1:0] arm_threshold;
  logic        [      DATA_W-1:0] arm_hysteresis;
  logic        [WINDOW_PIN_W-1:0] cross_window;
  logic                           cfd_trig;
  logic                           time_valid;
  logic        [      TIME_W-1:0] time_coarse;
  logic        [      FINE_W-1:0] time_fine;
  logic                           time_gap;
  logic                           cfd_missed;
  logic        [    MISSED_W-1:0] missed_count;
  logic                           config_error;
endinterface
