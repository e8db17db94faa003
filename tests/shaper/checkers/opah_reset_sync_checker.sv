// opah_reset_sync_checker: asynchronous assert and two-edge synchronous release of the reset.
// Bound to every opah_reset_sync by tests/shaper/checkers/opah_control_binds.sv.
module opah_reset_sync_checker (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n
);

  // Flops with an asynchronous reset that is already low at time zero take it at the first rising
  // edge; the falling-edge checks start after that edge.
  bit clock_started;
  initial clock_started = 1'b0;
  always @(posedge clk) clock_started <= 1'b1;

  // The release checks start once a reset has been seen: before it the flops are random by design.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Rising edges since rst_n was last low, stopping at 2. rst_n clears the count at once, so a
  // reset pulse that starts and ends between two edges, where rst_n reads high at both, restarts
  // it as any reset does: sampled at an edge, 0 means the first edge since rst_n rose.
  logic [1:0] edges_since_release_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) edges_since_release_q <= 2'd0;
    else if (edges_since_release_q != 2'd2) edges_since_release_q <= edges_since_release_q + 2'd1;
  end

  // Sampled at the falling edge: a reset asserted after a rising edge must show before the next
  // rising edge, so an output that only fell at a clock edge reads high here.
  a_assert_at_once :
  assert property (@(negedge clk) disable iff (!clock_started) !rst_n |-> !rst_sync_n)
  else $error("rst_sync_n high while rst_n is low");

  // Sampled where rst_n rises, so also at the end of a pulse that lies between two clock edges and
  // is never low at a clock edge: the output fell at once and can rise only at a clock edge.
  a_low_at_reset_end :
  assert property (@(posedge rst_n) disable iff (!clock_started) !rst_sync_n)
  else $error("rst_sync_n high at the end of a reset");

  // rst_n high at edges r and r+1: the output rises after edge r+1, not before.
  a_release_not_early :
  assert property (@(posedge clk) disable iff (!reset_seen)
      edges_since_release_q != 2'd2 |-> !rst_sync_n)
  else $error("rst_sync_n released before the second edge with rst_n high");

  a_release_not_late :
  assert property (@(posedge clk) disable iff (!reset_seen)
      edges_since_release_q == 2'd2 |-> rst_sync_n)
  else $error("rst_sync_n still low two edges after rst_n rose");

endmodule
