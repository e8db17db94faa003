// tb_opah_readout_if: the pins of opah_readout as the top-level bench drives and samples them.
interface tb_opah_readout_if #(
    parameter int DATA_W    = 16,
    parameter int SETTING_W = 11,
    parameter int COUNT_W   = 32
) (
    input logic clk
);
  logic                        rst_n;
  logic signed [   DATA_W-1:0] in_data;
  logic                        in_valid;
  logic                        in_trig;
  logic                        flush;
  logic                        status_clear;
  logic                        time_clear;
  logic        [SETTING_W-1:0] window_pre;
  logic        [SETTING_W-1:0] window_post;
  logic        [         31:0] out_data;
  logic                        out_valid;
  logic                        out_ready;
  logic                        out_last;
  logic                        overflow;
  logic                        config_error;
  logic                        trig_orphan;
  logic        [  COUNT_W-1:0] events_stored;
  logic        [  COUNT_W-1:0] events_dropped;

  // The falls of rst_n, so that a monitor sees a reset pulse that is over before it samples.
  int unsigned                 rst_n_falls = 0;
  always @(negedge rst_n) rst_n_falls <= rst_n_falls + 1;
endinterface
