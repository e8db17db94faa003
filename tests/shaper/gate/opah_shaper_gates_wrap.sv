// opah_shaper stand-in for the Verilator build of the top-level bench on the synthesized netlist:
// the RTL top's parameters and ports around the netlist, whose module is renamed opah_shaper_gates
// in the build folder. The netlist is synthesized at the default parameters only.
module opah_shaper #(
    parameter int DATA_W = opah_pkg::DATA_W_DEFAULT,
    parameter int COEF_W = opah_pkg::COEF_W_DEFAULT,
    parameter int COEF_FRAC = opah_pkg::COEF_FRAC_DEFAULT,
    parameter int SECTIONS = opah_pkg::SECTIONS_DEFAULT,
    parameter int GUARD_W = opah_pkg::GUARD_W_DEFAULT
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic signed [  DATA_W-1:0] adc_data,
    input  logic                       adc_valid,
    input  logic                       adc_ovr,
    input  logic                       coef_load,
    input  logic                       coef_data,
    input  logic                       coef_commit,
    output logic                       coef_sdo,
    output logic                       coef_busy,
    output logic                       coef_error,
    input  logic signed [  DATA_W-1:0] trig_threshold,
    input  logic        [  DATA_W-1:0] trig_hysteresis,
    input  logic                       trig_negative,
    input  logic                       flush,
    input  logic                       status_clear,
    output logic        [SECTIONS-1:0] sat_sticky,
    output logic signed [  DATA_W-1:0] out_data,
    output logic                       out_valid,
    output logic                       out_ovr,
    output logic                       out_sat,
    output logic                       trig_pulse
);

  // The bench forces the RTL's synchronized reset net at power on so that every flop sees a
  // falling edge. The netlist's flops take reset as a level in their cell tables and clear at the
  // first clock edge in reset without it, so this net reaches nothing inside the netlist.
  logic reset_all_rst_n;

  initial begin
    if (DATA_W != opah_pkg::DATA_W_DEFAULT || COEF_W != opah_pkg::COEF_W_DEFAULT
        || COEF_FRAC != opah_pkg::COEF_FRAC_DEFAULT || SECTIONS != opah_pkg::SECTIONS_DEFAULT
        || GUARD_W != opah_pkg::GUARD_W_DEFAULT) begin
      $fatal(1, "the synthesized netlist exists at the default parameters only");
    end
  end

  opah_shaper_gates u_gates (
      .clk            (clk),
      .rst_n          (rst_n),
      .adc_data       (adc_data),
      .adc_valid      (adc_valid),
      .adc_ovr        (adc_ovr),
      .coef_load      (coef_load),
      .coef_data      (coef_data),
      .coef_commit    (coef_commit),
      .coef_sdo       (coef_sdo),
      .coef_busy      (coef_busy),
      .coef_error     (coef_error),
      .trig_threshold (trig_threshold),
      .trig_hysteresis(trig_hysteresis),
      .trig_negative  (trig_negative),
      .flush          (flush),
      .status_clear   (status_clear),
      .sat_sticky     (sat_sticky),
      .out_data       (out_data),
      .out_valid      (out_valid),
      .out_ovr        (out_ovr),
      .out_sat        (out_sat),
      .trig_pulse     (trig_pulse)
  );

endmodule
