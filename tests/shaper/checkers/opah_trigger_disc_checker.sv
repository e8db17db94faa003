// opah_trigger_disc_checker: invariants of the threshold discriminator's one-clock trigger pulse.
// Bound to every opah_trigger_disc by tests/shaper/checkers/opah_control_binds.sv; parameters as the unit.
module opah_trigger_disc_checker #(
    parameter int DATA_W = opah_pkg::DATA_W_DEFAULT
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     flush,
    input logic                     output_disc_valid_s4,
    input logic signed [DATA_W-1:0] trig_threshold,
    input logic        [DATA_W-1:0] trig_hysteresis,
    input logic                     trig_negative,
    input logic                     trig_pulse,
    input logic                     armed_q,
    input logic signed [DATA_W-1:0] threshold_q,
    input logic        [DATA_W-1:0] hysteresis_q,
    input logic                     negative_q
);

  a_pulse_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) trig_pulse |=> !trig_pulse)
  else $error("trig_pulse high two clocks running");

  a_pulse_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !output_disc_valid_s4 |=> !trig_pulse)
  else $error("trig_pulse without a valid sample the clock before");

  a_pulse_needs_armed :
  assert property (@(posedge clk) disable iff (!rst_n) !armed_q |=> !trig_pulse)
  else $error("trig_pulse while disarmed");

  a_pulse_disarms :
  assert property (@(posedge clk) disable iff (!rst_n) trig_pulse |-> !armed_q)
  else $error("still armed after a pulse");

  a_flush_disarms :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !armed_q && !trig_pulse)
  else $error("flush did not disarm the discriminator");

  a_silent_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rst_n) |-> !trig_pulse ##1 !trig_pulse)
  else $error("trig_pulse in the cycles after reset release");

  a_settings_registered :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> threshold_q == $past(
      trig_threshold
  ) && hysteresis_q == $past(
      trig_hysteresis
  ) && negative_q == $past(
      trig_negative
  ))
  else $error("discriminator settings not registered every clock");

  // Flops with an asynchronous reset that is already low at time zero take it at the first rising
  // edge; the falling-edge checks start after that edge.
  bit clock_started;
  initial clock_started = 1'b0;
  always @(posedge clk) clock_started <= 1'b1;

  // Asynchronous reset: silent and disarmed while reset is asserted. Sampled at the falling edge,
  // half a cycle after any rising edge, so a reset asserted at time 0 has been seen by then.
  a_silent_in_reset :
  assert property (@(negedge clk) disable iff (!clock_started) !rst_n |-> !trig_pulse && !armed_q)
  else $error("trig_pulse or armed during reset");

endmodule
