// tb_opah_pileup_if: the pins of opah_pileup as the top-level bench drives and samples them.
interface tb_opah_pileup_if #(
    parameter int WINDOW_PIN_W  = 11,
    parameter int HOLDOFF_PIN_W = 11,
    parameter int COUNT_W       = 32,
    parameter int TIME_W        = 48
) (
    input logic clk
);
  logic                     rst_n;
  logic                     in_trig;
  logic                     veto;
  logic                     flush;
  logic                     status_clear;
  logic                     counters_clear;
  logic                     time_clear;
  logic [ WINDOW_PIN_W-1:0] pre_window;
  logic [ WINDOW_PIN_W-1:0] post_window;
  logic [HOLDOFF_PIN_W-1:0] veto_holdoff;
  logic                     decision_valid;
  logic                     decision_pileup;
  logic                     decision_vetoed;
  logic [       TIME_W-1:0] decision_stamp;
  logic [      COUNT_W-1:0] real_time;
  logic [      COUNT_W-1:0] live_time;
  logic [      COUNT_W-1:0] trig_count;
  logic [      COUNT_W-1:0] accepted_count;
  logic [      COUNT_W-1:0] pileup_count;
  logic [      COUNT_W-1:0] vetoed_count;
  logic                     config_error;
endinterface
