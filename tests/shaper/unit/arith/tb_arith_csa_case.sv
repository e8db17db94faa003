// tb_arith_csa_case: opah_csa_tree of ROWS rows plus a `+`, against the plain sum of its rows.
// Seeded random rows, every row all ones, and one row all ones with the others zero.
module tb_arith_csa_case #(
    parameter int ROWS = 3,
    parameter int WIDTH = opah_pkg::acc_width(opah_pkg::COEF_W_DEFAULT, opah_pkg::SAMPLE_W_DEFAULT),
    parameter int RANDOM_VECTORS = 20000,
    parameter longint unsigned SEED = 64'h1
) (
    output logic   case_done,
    output longint case_vectors
);

  import tb_arith_pkg::*;

  logic [ROWS-1:0][WIDTH-1:0] csa_in_rows;
  logic [WIDTH-1:0] csa_sum_row;
  logic [WIDTH-1:0] csa_carry_row;
  logic [WIDTH-1:0] adder_sum;

  opah_csa_tree #(
      .ROWS (ROWS),
      .WIDTH(WIDTH)
  ) u_csa_tree (
      .csa_in_rows  (csa_in_rows),
      .csa_sum_row  (csa_sum_row),
      .csa_carry_row(csa_carry_row)
  );

  assign adder_sum = csa_sum_row + csa_carry_row;

  task automatic check_rows();
    logic [WIDTH-1:0] expected;
    #1;
    expected = '0;
    for (int row = 0; row < ROWS; row++) expected += csa_in_rows[row];
    if (adder_sum !== expected)
      $fatal(
          1,
          "csa_tree ROWS %0d WIDTH %0d: sum %h + carry %h = %h, expected %h",
          ROWS,
          WIDTH,
          csa_sum_row,
          csa_carry_row,
          adder_sum,
          expected
      );
    case_vectors++;
  endtask

  initial begin
    longint unsigned random_state;
    longint unsigned random_high;
    longint unsigned random_low;
    case_done    = 1'b0;
    case_vectors = 0;
    random_state = SEED;
    csa_in_rows  = '1;
    check_rows();
    for (int hot_row = 0; hot_row < ROWS; hot_row++) begin
      csa_in_rows = '0;
      csa_in_rows[hot_row] = '1;
      check_rows();
    end
    for (int vector = 0; vector < RANDOM_VECTORS; vector++) begin
      for (int row = 0; row < ROWS; row++) begin
        // one row in four is all ones, so long carry chains through the tree are drawn often
        if (next_random(random_state) < 64'h4000_0000_0000_0000) csa_in_rows[row] = '1;
        else begin
          random_high = next_random(random_state);
          random_low = next_random(random_state);
          csa_in_rows[row] = WIDTH'({random_high, random_low});
        end
      end
      check_rows();
    end
    case_done = 1'b1;
  end

endmodule
