// tb_opah_baseline_if: the pins of opah_baseline as the top-level bench drives and samples them.
interface tb_opah_baseline_if #(
    parameter int DATA_W      = 16,
    parameter int S_W         = 26,
    parameter int AVG_PIN_W   = 5,
    parameter int HOLD_PIN_W  = 11,
    parameter int GUARD_PIN_W = 6
) (
    input logic clk
);
  logic                          rst_n;
  logic signed [     DATA_W-1:0] in_data;
  logic                          in_valid;
  logic                          in_trig;
  logic                          flush;
  logic                          status_clear;
  logic        [  AVG_PIN_W-1:0] avg_log2;
  logic        [     DATA_W-1:0] gate_threshold;
  logic        [ HOLD_PIN_W-1:0] gate_hold;
  logic        [GUARD_PIN_W-1:0] pre_guard;
  logic signed [     DATA_W-1:0] out_data;
  logic                          out_valid;
  logic                          out_sat;
  logic                          out_trig;
  logic                          out_admitted;
  logic                          restored_ok;
  logic                          baseline_valid;
  logic signed [        S_W-1:0] baseline_value;
  logic                          sat_sticky;
  logic                          config_error;
endinterface
