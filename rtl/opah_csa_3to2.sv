// opah_csa_3to2: one row of full adders (a 3:2 carry-save compressor) over WIDTH bits.
// The carry row comes out already weighted (shifted up one bit); the carry out of the top bit is
// dropped, as the tree works modulo 2^WIDTH.
module opah_csa_3to2 #(
    parameter int WIDTH = 57
) (
    input  logic [WIDTH-1:0] csa_a_row,
    input  logic [WIDTH-1:0] csa_b_row,
    input  logic [WIDTH-1:0] csa_c_row,
    output logic [WIDTH-1:0] csa_sum_row,
    output logic [WIDTH-1:0] csa_carry_row
);

  assign csa_sum_row = csa_a_row ^ csa_b_row ^ csa_c_row;

  if (WIDTH == 1) begin : g_single_bit
    assign csa_carry_row = 1'b0;
  end else begin : g_multi_bit
    logic [WIDTH-2:0] csa_majority;
    assign csa_majority = (csa_a_row[WIDTH-2:0] & csa_b_row[WIDTH-2:0])
                        | (csa_a_row[WIDTH-2:0] & csa_c_row[WIDTH-2:0])
                        | (csa_b_row[WIDTH-2:0] & csa_c_row[WIDTH-2:0]);
    assign csa_carry_row = {csa_majority, 1'b0};
  end

endmodule
