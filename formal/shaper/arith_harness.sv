// arith_harness: formal harness on opah_booth_pp and opah_csa_tree against plain `*` multiplies.
// CONTRACT: one multiply's rows plus its sign constant, summed by `+` and by the tree, equal the
// signed product, which lies within +-2^(MCAND_W+MPLIER_W-2). MAC: with that contract assumed, two
// multiplies, an addend and the merged constant in one tree and one `+` equal the multiply-add.
module arith_harness #(
    parameter  int MCAND_W  = 8,
    parameter  int MPLIER_W = 8,
    parameter  int PROD_W   = MCAND_W + MPLIER_W + 2,
    parameter  bit MAC      = 1'b0,
    localparam int EXACT_W  = MCAND_W + MPLIER_W
) (
    input logic signed [ MCAND_W-1:0]             mcand_a,
    input logic signed [MPLIER_W-1:0]             mplier_a,
    input logic                                   negate_a,
    input logic signed [ MCAND_W-1:0]             mcand_b,
    input logic signed [MPLIER_W-1:0]             mplier_b,
    input logic                                   negate_b,
    input logic        [  PROD_W-1:0]             addend,
    input logic        [         4:0][PROD_W-1:0] free_rows
);

  localparam int DIGITS = (MPLIER_W + 1) / 2;
  localparam int BOOTH_ROWS = DIGITS + 1;
  localparam int MAC_ROWS = 2 * BOOTH_ROWS + 2;
  localparam logic [PROD_W-1:0] SIGN_CONST = PROD_W'(opah_pkg::booth_sign_const(
      MCAND_W, MPLIER_W, PROD_W
  ));
  // the largest magnitude of a signed product: (-2^(MCAND_W-1)) x (-2^(MPLIER_W-1))
  localparam logic signed [EXACT_W:0] PRODUCT_BOUND = (EXACT_W + 1)'(1) <<< (EXACT_W - 2);

  logic [BOOTH_ROWS-1:0][PROD_W-1:0] rows_a;
  logic [BOOTH_ROWS-1:0][PROD_W-1:0] rows_b;
  logic signed [EXACT_W-1:0] product_a;
  logic signed [EXACT_W-1:0] product_b;
  logic [PROD_W-1:0] signed_product_a;
  logic [PROD_W-1:0] signed_product_b;
  logic [PROD_W-1:0] rows_total_a;
  logic [PROD_W-1:0] rows_total_b;

  opah_booth_pp #(
      .MCAND_W (MCAND_W),
      .MPLIER_W(MPLIER_W),
      .PROD_W  (PROD_W)
  ) u_booth_a (
      .booth_mcand (mcand_a),
      .booth_mplier(mplier_a),
      .booth_negate(negate_a),
      .booth_rows  (rows_a)
  );

  opah_booth_pp #(
      .MCAND_W (MCAND_W),
      .MPLIER_W(MPLIER_W),
      .PROD_W  (PROD_W)
  ) u_booth_b (
      .booth_mcand (mcand_b),
      .booth_mplier(mplier_b),
      .booth_negate(negate_b),
      .booth_rows  (rows_b)
  );

  // the reference: plain signed multiplies, exact at MCAND_W + MPLIER_W bits
  assign product_a = mcand_a * mplier_a;
  assign product_b = mcand_b * mplier_b;
  assign signed_product_a = negate_a ? -PROD_W'(product_a) : PROD_W'(product_a);
  assign signed_product_b = negate_b ? -PROD_W'(product_b) : PROD_W'(product_b);

  always_comb begin
    rows_total_a = SIGN_CONST;
    rows_total_b = SIGN_CONST;
    for (int row = 0; row < BOOTH_ROWS; row++) begin
      rows_total_a = rows_total_a + rows_a[row];
      rows_total_b = rows_total_b + rows_b[row];
    end
  end

  if (!MAC) begin : g_contract
    logic [BOOTH_ROWS:0][PROD_W-1:0] single_rows;
    logic [  PROD_W-1:0]             single_sum_row;
    logic [  PROD_W-1:0]             single_carry_row;
    logic [  PROD_W-1:0]             single_result;

    assign single_rows = {rows_a, SIGN_CONST};

    opah_csa_tree #(
        .ROWS (BOOTH_ROWS + 1),
        .WIDTH(PROD_W)
    ) u_single_tree (
        .csa_in_rows  (single_rows),
        .csa_sum_row  (single_sum_row),
        .csa_carry_row(single_carry_row)
    );

    assign single_result = single_sum_row + single_carry_row;

    always_comb begin
      a_booth_contract : assert (rows_total_a == signed_product_a);
      a_booth_tree : assert (single_result == signed_product_a);
      a_product_range :
      assert ((EXACT_W + 1)'(product_a) <= PRODUCT_BOUND
                                && (EXACT_W + 1)'(product_a) >= -PRODUCT_BOUND);
    end
  end else begin : g_mac
    // multiply-add: both products' rows, the addend and one merged constant, one tree, one adder
    logic [MAC_ROWS-1:0][PROD_W-1:0] mac_rows;
    logic [  PROD_W-1:0]             mac_sum_row;
    logic [  PROD_W-1:0]             mac_carry_row;
    logic [  PROD_W-1:0]             mac_result;
    logic [  PROD_W-1:0]             tree1_sum_row;
    logic [  PROD_W-1:0]             tree1_carry_row;
    logic [  PROD_W-1:0]             tree2_sum_row;
    logic [  PROD_W-1:0]             tree2_carry_row;
    logic [  PROD_W-1:0]             tree5_sum_row;
    logic [  PROD_W-1:0]             tree5_carry_row;

    assign mac_rows = {rows_a, rows_b, addend, PROD_W'(SIGN_CONST + SIGN_CONST)};

    opah_csa_tree #(
        .ROWS (MAC_ROWS),
        .WIDTH(PROD_W)
    ) u_mac_tree (
        .csa_in_rows  (mac_rows),
        .csa_sum_row  (mac_sum_row),
        .csa_carry_row(mac_carry_row)
    );

    assign mac_result = mac_sum_row + mac_carry_row;

    // the tree alone on free rows, including the pass-through sizes
    opah_csa_tree #(
        .ROWS (1),
        .WIDTH(PROD_W)
    ) u_tree1 (
        .csa_in_rows  (free_rows[0]),
        .csa_sum_row  (tree1_sum_row),
        .csa_carry_row(tree1_carry_row)
    );

    opah_csa_tree #(
        .ROWS (2),
        .WIDTH(PROD_W)
    ) u_tree2 (
        .csa_in_rows  (free_rows[1:0]),
        .csa_sum_row  (tree2_sum_row),
        .csa_carry_row(tree2_carry_row)
    );

    opah_csa_tree #(
        .ROWS (5),
        .WIDTH(PROD_W)
    ) u_tree5 (
        .csa_in_rows  (free_rows),
        .csa_sum_row  (tree5_sum_row),
        .csa_carry_row(tree5_carry_row)
    );

    always_comb begin
      // the contract, proven in CONTRACT mode at the same widths, taken as given here
      assume (rows_total_a == signed_product_a);
      assume (rows_total_b == signed_product_b);
      a_multiply_add : assert (mac_result == PROD_W'(signed_product_a + signed_product_b + addend));
      a_tree_1 : assert (PROD_W'(tree1_sum_row + tree1_carry_row) == free_rows[0]);
      a_tree_2 :
      assert (PROD_W'(tree2_sum_row + tree2_carry_row) == PROD_W'(free_rows[0] + free_rows[1]));
      a_tree_5 :
      assert (PROD_W'(tree5_sum_row + tree5_carry_row)
                         == PROD_W'(free_rows[0] + free_rows[1] + free_rows[2] + free_rows[3]
                                    + free_rows[4]));
    end
  end

endmodule
