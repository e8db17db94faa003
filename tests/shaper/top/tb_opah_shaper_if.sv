// tb_opah_shaper_if: the pins of opah_shaper as the top-level bench drives and samples them.
interface tb_opah_shaper_if #(
    parameter int DATA_W   = 16,
    parameter int SECTIONS = 3
) (
    input logic clk
);
  logic                       rst_n;
  logic signed [  DATA_W-1:0] adc_data;
  logic                       adc_valid;
  logic                       adc_ovr;
  logic                       coef_load;
  logic                       coef_data;
  logic                       coef_commit;
  logic                       coef_sdo;
  logic                       coef_busy;
  logic                       coef_error;
  logic signed [  DATA_W-1:0] trig_threshold;
  logic        [  DATA_W-1:0] trig_hysteresis;
  logic                       trig_negative;
  logic                       flush;
  logic                       status_clear;
  logic        [SECTIONS-1:0] sat_sticky;
  logic signed [  DATA_W-1:0] out_data;
  logic                       out_valid;
  logic                       out_ovr;
  logic                       out_sat;
  logic                       trig_pulse;
endinterface
