// Behavioral stand-in for the kit's reset flop sky130_fd_sc_hd__dfrtp_1, for the Verilator build only:
// under Verilator 5.052 one of the kit's table-based flops can take its neighbour's new value on the
// same edge, so that a shift chain moves two places in a clock. Port names are the cell's.
module sky130_fd_sc_hd__dfrtp_1 (
    output logic Q,
    input  logic CLK,
    input  logic D,
    input  logic RESET_B
);

  always_ff @(posedge CLK or negedge RESET_B) begin
    if (!RESET_B) Q <= 1'b0;
    else Q <= D;
  end

endmodule
