// opah_reset_sync: reset synchronizer wrapper for the block's asynchronous active-low reset.
// Asserts its output at once with rst_n and releases it two clock edges after rst_n goes high.
module opah_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  // The first flop may go metastable when rst_n rises near an edge; the second gives it a clock
  // to settle before the release reaches the block's flops.
  logic reset_sync_meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_sync_meta_q <= 1'b0;
    end else begin
      reset_sync_meta_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_sync_n <= 1'b0;
    end else begin
      rst_sync_n <= reset_sync_meta_q;
    end
  end

endmodule
