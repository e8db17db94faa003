// trigger_disc_harness: formal harness on opah_trigger_disc: the trigger is one clock and silent in
// reset. trig_pulse is never high two clocks running, never while rst_n is low or in the clock
// after it, and only for a valid, unflushed sample registered at the same edge.
module trigger_disc_harness #(
    parameter int DATA_W = 16
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     flush,
    input logic signed [DATA_W-1:0] output_disc_sample_s4,
    input logic                     output_disc_valid_s4,
    input logic signed [DATA_W-1:0] trig_threshold,
    input logic        [DATA_W-1:0] trig_hysteresis,
    input logic                     trig_negative
);

  logic trig_pulse;

  opah_trigger_disc #(
      .DATA_W(DATA_W)
  ) u_trigger_disc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flush                (flush),
      .output_disc_sample_s4(output_disc_sample_s4),
      .output_disc_valid_s4 (output_disc_valid_s4),
      .trig_threshold       (trig_threshold),
      .trig_hysteresis      (trig_hysteresis),
      .trig_negative        (trig_negative),
      .trig_pulse           (trig_pulse)
  );

  // History registers, one clock back. Initial values hold in the first step only, which is in
  // reset.
  logic started_q = 1'b0;
  logic rst_n_d1_q = 1'b0;
  logic pulse_d1_q = 1'b0;
  logic sample_d1_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q   <= 1'b1;
    rst_n_d1_q  <= rst_n;
    pulse_d1_q  <= trig_pulse;
    sample_d1_q <= output_disc_valid_s4 && !flush;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    if (trig_pulse) begin
      a_not_two_running : assert (!pulse_d1_q);
      a_not_in_reset : assert (rst_n);
      a_not_after_release : assert (rst_n_d1_q);
      a_with_sample : assert (sample_d1_q);
    end
  end

endmodule
