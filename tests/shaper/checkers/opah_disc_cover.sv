// opah_disc_cover: the test plan's discriminator cover points: fired, re-armed, and a sample at or
// above the threshold while disarmed. Bound to every opah_trigger_disc by opah_plan_cover_binds.sv.
module opah_disc_cover #(
    parameter int DATA_W = 16
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     flush,
    input logic signed [DATA_W-1:0] output_disc_sample_s4,
    input logic                     output_disc_valid_s4,
    input logic                     trig_pulse,
    input logic                     armed_q,
    input logic signed [DATA_W-1:0] threshold_q,
    input logic                     negative_q
);

  localparam logic signed [DATA_W-1:0] SAMPLE_MIN = {1'b1, {(DATA_W - 1) {1'b0}}};
  localparam logic signed [DATA_W-1:0] SAMPLE_MAX = {1'b0, {(DATA_W - 1) {1'b1}}};

  // The compared value of the specification's discriminator rules, negation saturated.
  logic signed [DATA_W-1:0] compared_value;
  logic                     sample_judged;

  assign compared_value = !negative_q ? output_disc_sample_s4 :
      (output_disc_sample_s4 == SAMPLE_MIN) ? SAMPLE_MAX : -output_disc_sample_s4;
  assign sample_judged = output_disc_valid_s4 && !flush;

  c_trigger_fired :
  cover property (@(posedge clk) disable iff (!rst_n) trig_pulse);
  c_trigger_rearmed :
  cover property (@(posedge clk) disable iff (!rst_n) !armed_q ##1 armed_q);
  c_trigger_suppressed :
  cover property (@(posedge clk) disable iff (!rst_n)
    sample_judged && !armed_q && compared_value >= threshold_q);

endmodule
