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

  // Sampled at the falling edge: a reset asserted after a rising edge must show before the next
  // rising edge, so an output that only fell at a clock edge reads high here.
  a_assert_at_once :
  assert property (@(negedge clk) disable iff (!clock_started) !rst_n |-> !rst_sync_n)
  else $error("rst_sync_n high while rst_n is low");

  // rst_n high at edges r and r+1: the output rises after edge r+1, not before.
  a_release_not_early :
  assert property (@(posedge clk) $rose(rst_n) |-> !rst_sync_n ##1 !rst_sync_n)
  else $error("rst_sync_n released before the second edge with rst_n high");

  a_release_not_late :
  assert property (@(posedge clk) rst_n [* 3] |-> rst_sync_n)
  else $error("rst_sync_n still low two edges after rst_n rose");

endmodule
