// opah_trigger_disc_checker: invariants of the threshold discriminator's one-clock trigger pulse.
// Bound to every opah_trigger_disc by tests/shaper/checkers/opah_control_binds.sv; parameters as the unit.
module opah_trigger_disc_checker #(
    parameter int DATA_W = opah_pkg::DATA_W_DEFAULT
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     flush,
    input logic signed [DATA_W-1:0] output_disc_sample_s4,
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

  // rst_n fell since the last rising edge. The unit's flops reset at once, so a reset pulse that
  // starts and ends between two edges ends the checks in flight at the next edge, where rst_n
  // itself reads high again; a longer reset is low at that edge anyway.
  int unsigned rst_n_falls = 0;
  int unsigned rst_n_falls_at_edge = 0;
  logic        reset_since_edge;
  logic        checks_off;
  always @(negedge rst_n) rst_n_falls <= rst_n_falls + 1;
  always @(posedge clk) rst_n_falls_at_edge <= rst_n_falls;
  assign reset_since_edge = rst_n_falls != rst_n_falls_at_edge;
  assign checks_off = !rst_n || reset_since_edge;

  a_pulse_one_clock :
  assert property (@(posedge clk) disable iff (checks_off) trig_pulse |=> !trig_pulse)
  else $error("trig_pulse high two clocks running");

  a_pulse_needs_valid :
  assert property (@(posedge clk) disable iff (checks_off) !output_disc_valid_s4 |=> !trig_pulse)
  else $error("trig_pulse without a valid sample the clock before");

  a_pulse_needs_armed :
  assert property (@(posedge clk) disable iff (checks_off) !armed_q |=> !trig_pulse)
  else $error("trig_pulse while disarmed");

  a_pulse_disarms :
  assert property (@(posedge clk) disable iff (checks_off) trig_pulse |-> !armed_q)
  else $error("still armed after a pulse");

  a_flush_disarms :
  assert property (@(posedge clk) disable iff (checks_off) flush |=> !armed_q && !trig_pulse)
  else $error("flush did not disarm the discriminator");

  // The first edge after any reset, a pulse between two edges included, and the edge after it.
  a_silent_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rst_n
  ) || reset_since_edge |-> !trig_pulse ##1 !trig_pulse)
  else $error("trig_pulse in the cycles after reset release");

  a_settings_registered :
  assert property (@(posedge clk) disable iff (checks_off) 1'b1 |=> threshold_q == $past(
      trig_threshold
  ) && hysteresis_q == $past(
      trig_hysteresis
  ) && negative_q == $past(
      trig_negative
  ))
  else $error("discriminator settings not registered every clock");

  // Twins of the disc_arming proof (formal/shaper/disc_arming_harness.sv): when it fires and when
  // it arms, against this checker's own settings registers (every clock, reset value 0), its own
  // level in plain integers (so the negation saturates by a compare and thr - hyst cannot wrap) and
  // its own armed flag.
  localparam int LEVEL_MAX = (1 << (DATA_W - 1)) - 1;

  int spec_threshold_q;
  int spec_hysteresis_q;
  bit spec_negative_q;
  bit spec_armed_q;
  int spec_level;
  bit spec_sample_taken;
  bit spec_reaches;
  bit spec_below_rearm;
  bit spec_fire;
  bit spec_rearm;

  always_comb begin
    spec_level = spec_negative_q ? -int'(output_disc_sample_s4) : int'(output_disc_sample_s4);
    if (spec_level > LEVEL_MAX) spec_level = LEVEL_MAX;
  end
  assign spec_sample_taken = output_disc_valid_s4 && !flush;
  assign spec_reaches = spec_level >= spec_threshold_q;
  assign spec_below_rearm = spec_level < spec_threshold_q - spec_hysteresis_q;
  assign spec_fire = spec_sample_taken && spec_armed_q && spec_reaches;
  assign spec_rearm = spec_sample_taken && !spec_armed_q && spec_below_rearm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_threshold_q  <= 0;
      spec_hysteresis_q <= 0;
      spec_negative_q   <= 1'b0;
      spec_armed_q      <= 1'b0;
    end else begin
      spec_threshold_q  <= int'(trig_threshold);
      spec_hysteresis_q <= int'({1'b0, trig_hysteresis});
      spec_negative_q   <= trig_negative;
      if (flush || spec_fire) spec_armed_q <= 1'b0;
      else if (spec_rearm) spec_armed_q <= 1'b1;
    end
  end

  a_pulse_exact :
  assert property (@(posedge clk) disable iff (checks_off) 1'b1 |=> trig_pulse == $past(spec_fire))
  else
    $error(
        "trig_pulse %0b, but armed and level against threshold say %0b",
        trig_pulse,
        $past(
            spec_fire
        )
    );

  a_armed_exact :
  assert property (@(posedge clk) disable iff (checks_off) armed_q == spec_armed_q)
  else $error("armed %0b, but the arming rules say %0b", armed_q, spec_armed_q);

  a_rearm_exact :
  assert property (@(posedge clk) disable iff (checks_off) !armed_q |=> armed_q == $past(
      spec_sample_taken && spec_below_rearm
  ))
  else $error("re-armed without a taken sample below threshold - hysteresis, or failed to");

  a_armed_holds :
  assert property (@(posedge clk) disable iff (checks_off)
      (armed_q && !flush) ##1 !trig_pulse |-> armed_q)
  else $error("disarmed without a pulse or a flush");

  a_disarmed_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rst_n
  ) || reset_since_edge |-> !armed_q)
  else $error("armed in the first clock after reset");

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

  // Also where rst_n rises, so a reset pulse that lies between two clock edges is checked too.
  a_silent_at_reset_end :
  assert property (@(posedge rst_n) disable iff (!clock_started) !trig_pulse && !armed_q)
  else $error("trig_pulse or armed at the end of a reset");

endmodule
