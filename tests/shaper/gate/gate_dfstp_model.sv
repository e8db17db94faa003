// Behavioral stand-in for the kit's set flop sky130_fd_sc_hd__dfstp_1, for the Verilator build only:
// under Verilator 5.052 one of the kit's table-based flops can take its neighbour's new value on the
// same edge, so that a shift chain moves two places in a clock. Port names are the cell's.
module sky130_fd_sc_hd__dfstp_1 (
    output logic Q,
    input  logic CLK,
    input  logic D,
    input  logic SET_B
);

  always_ff @(posedge CLK or negedge SET_B) begin
    if (!SET_B) Q <= 1'b1;
    else Q <= D;
  end

endmodule
