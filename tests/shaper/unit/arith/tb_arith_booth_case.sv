// tb_arith_booth_case: one multiply through opah_booth_pp, its sign constant, opah_csa_tree and a
// plain `+`, compared with a `*` reference; exhaustive when RANDOM_VECTORS is 0, else seeded random.
module tb_arith_booth_case #(
    parameter int              MCAND_W        = 5,
    parameter int              MPLIER_W       = 4,
    parameter int              PROD_W         = 9,
    parameter int              RANDOM_VECTORS = 0,
    parameter longint unsigned SEED           = 64'h1
) (
    output logic   case_done,
    output longint case_vectors
);

  import tb_arith_pkg::*;

  localparam int DIGITS = (MPLIER_W + 1) / 2;
  // Booth rows, the negation hot-one row and the constant row.
  localparam int TREE_ROWS = DIGITS + 2;
  localparam logic [127:0] SIGN_CONST = opah_pkg::booth_sign_const(MCAND_W, MPLIER_W, PROD_W);
  localparam logic [PROD_W-1:0] PROD_MASK = {PROD_W{1'b1}};

  logic signed [  MCAND_W-1:0]             booth_mcand;
  logic signed [ MPLIER_W-1:0]             booth_mplier;
  logic                                    booth_negate;
  logic        [     DIGITS:0][PROD_W-1:0] booth_rows;
  logic        [TREE_ROWS-1:0][PROD_W-1:0] csa_in_rows;
  logic        [   PROD_W-1:0]             csa_sum_row;
  logic        [   PROD_W-1:0]             csa_carry_row;
  logic        [   PROD_W-1:0]             adder_sum;

  opah_booth_pp #(
      .MCAND_W (MCAND_W),
      .MPLIER_W(MPLIER_W),
      .PROD_W  (PROD_W)
  ) u_booth_pp (
      .booth_mcand (booth_mcand),
      .booth_mplier(booth_mplier),
      .booth_negate(booth_negate),
      .booth_rows  (booth_rows)
  );

  assign csa_in_rows = {SIGN_CONST[PROD_W-1:0], booth_rows};

  opah_csa_tree #(
      .ROWS (TREE_ROWS),
      .WIDTH(PROD_W)
  ) u_csa_tree (
      .csa_in_rows  (csa_in_rows),
      .csa_sum_row  (csa_sum_row),
      .csa_carry_row(csa_carry_row)
  );

  assign adder_sum = csa_sum_row + csa_carry_row;

  task automatic check_one(input logic signed [127:0] mcand, input logic signed [127:0] mplier,
                           input logic negate);
    logic signed [     127:0] product;
    logic        [     127:0] row_total;
    logic        [PROD_W-1:0] expected;
    booth_mcand  = mcand[MCAND_W-1:0];
    booth_mplier = mplier[MPLIER_W-1:0];
    booth_negate = negate;
    #1;
    product = mcand * mplier;
    if (negate) product = -product;
    expected  = product[PROD_W-1:0];
    row_total = SIGN_CONST;
    for (int row = 0; row <= DIGITS; row++) row_total += {{(128 - PROD_W) {1'b0}}, booth_rows[row]};
    if ((row_total[PROD_W-1:0] & PROD_MASK) !== expected)
      $fatal(
          1,
          "booth %0dx%0d->%0d: rows+const %h, expected %h (mcand %0d mplier %0d negate %0b)",
          MCAND_W,
          MPLIER_W,
          PROD_W,
          row_total[PROD_W-1:0],
          expected,
          mcand,
          mplier,
          negate
      );
    if (adder_sum !== expected)
      $fatal(
          1,
          "booth+csa %0dx%0d->%0d: sum %h, expected %h (mcand %0d mplier %0d negate %0b)",
          MCAND_W,
          MPLIER_W,
          PROD_W,
          adder_sum,
          expected,
          mcand,
          mplier,
          negate
      );
    case_vectors++;
  endtask

  initial begin
    longint unsigned random_state;
    logic signed [127:0] mcand;
    logic signed [127:0] mplier;
    case_done    = 1'b0;
    case_vectors = 0;
    random_state = SEED;
    if (PROD_W < MCAND_W + MPLIER_W) $fatal(1, "case parameters: PROD_W below MCAND_W + MPLIER_W");
    if (RANDOM_VECTORS == 0) begin
      for (int negate = 0; negate < 2; negate++) begin
        for (int mcand_value = 0; mcand_value < (1 << MCAND_W); mcand_value++) begin
          for (int mplier_value = 0; mplier_value < (1 << MPLIER_W); mplier_value++) begin
            mcand  = sign_extend(128'(mcand_value), MCAND_W);
            mplier = sign_extend(128'(mplier_value), MPLIER_W);
            check_one(mcand, mplier, negate[0]);
          end
        end
      end
    end else begin
      for (int vector = 0; vector < RANDOM_VECTORS; vector++) begin
        mcand  = random_operand(random_state, MCAND_W);
        mplier = random_operand(random_state, MPLIER_W);
        check_one(mcand, mplier, next_random(random_state) >= 64'h8000_0000_0000_0000);
      end
    end
    case_done = 1'b1;
  end

endmodule
