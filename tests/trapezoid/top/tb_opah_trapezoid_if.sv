// tb_opah_trapezoid_if: the pins of opah_trapezoid as the top-level bench drives and samples them.
interface tb_opah_trapezoid_if #(
    parameter int DATA_W      = 16,
    parameter int DECAY_W     = 24,
    parameter int ENERGY_W    = 24,
    parameter int RISE_PIN_W  = 9,
    parameter int FLAT_PIN_W  = 9,
    parameter int SHIFT_PIN_W = 6,
    parameter int PEAK_PIN_W  = 11
) (
    input logic clk
);
  logic                          rst_n;
  logic signed [     DATA_W-1:0] in_data;
  logic                          in_valid;
  logic                          in_trig;
  logic                          flush;
  logic                          status_clear;
  logic        [ RISE_PIN_W-1:0] rise;
  logic        [ FLAT_PIN_W-1:0] flat;
  logic        [    DECAY_W-1:0] decay;
  logic        [SHIFT_PIN_W-1:0] trap_shift;
  logic        [SHIFT_PIN_W-1:0] energy_shift;
  logic        [ PEAK_PIN_W-1:0] peak_delay;
  logic signed [     DATA_W-1:0] trap_data;
  logic                          trap_valid;
  logic                          trap_sat;
  logic                          energy_valid;
  logic signed [   ENERGY_W-1:0] energy;
  logic                          energy_sat;
  logic                          energy_pileup;
  logic                          config_error;
  logic                          trig_orphan;

  // The falls of rst_n, so that a monitor sees a reset pulse that is over before it samples.
  int unsigned                   rst_n_falls = 0;
  always @(negedge rst_n) rst_n_falls <= rst_n_falls + 1;
endinterface
