// opah_trapezoid_pz_mult: the pole-zero product Mi d(n) in the s2 cycle: radix-4 Booth rows of d
// (the multiplier) times the decay word (the multiplicand, zero-extended so it stays positive),
// one carry-save tree and one carry-propagate adder; registers it into slot s3.
module opah_trapezoid_pz_mult #(
    parameter  int  DATA_W  = opah_trapezoid_pkg::DATA_W_DEFAULT,
    parameter  int  DECAY_W = opah_trapezoid_pkg::DECAY_W_DEFAULT,
    parameter  type slot2_t = opah_trapezoid_pkg::slot2_t,
    parameter  type slot3_t = opah_trapezoid_pkg::slot3_t,
    localparam int  D_W     = opah_trapezoid_pkg::d_w(DATA_W),
    localparam int  MD_W    = opah_trapezoid_pkg::md_w(DECAY_W, DATA_W)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 input_all_flush_s1,
    input  logic   [DECAY_W-1:0] settings_mult_decay,
    input  slot2_t               comb_mult_slot_s2,
    output slot3_t               mult_all_slot_s3
);

  localparam int MCAND_W = DECAY_W + 1;
  // The leaf's minimum; the product Mi d fits MD_W = PROD_W - 1 bits.
  localparam int PROD_W = MCAND_W + D_W;
  localparam int DIGITS = (D_W + 1) / 2;
  // The digit rows, the hot-one row and the merged sign-extension constant.
  localparam int TREE_ROWS = DIGITS + 2;
  localparam logic [PROD_W-1:0] SIGN_CONST = PROD_W'(opah_pkg::booth_sign_const(
      MCAND_W, D_W, PROD_W
  ));

  if (PROD_W > 128) begin : g_prod_width_check
    $error("opah_trapezoid_pz_mult: the Booth sign constant is at most 128 bits wide");
  end
  if ($bits(comb_mult_slot_s2.data) != D_W) begin : g_d_width_check
    $error("opah_trapezoid_pz_mult: slot2_t data must be D_W bits wide");
  end
  if ($bits(mult_all_slot_s3.data) != MD_W) begin : g_md_width_check
    $error("opah_trapezoid_pz_mult: slot3_t data must be MD_W bits wide");
  end

  logic signed [  MCAND_W-1:0]             mult_mcand_s2;
  logic        [     DIGITS:0][PROD_W-1:0] mult_booth_rows_s2;
  logic        [TREE_ROWS-1:0][PROD_W-1:0] mult_tree_rows_s2;
  logic        [   PROD_W-1:0]             mult_sum_row_s2;
  logic        [   PROD_W-1:0]             mult_carry_row_s2;
  logic        [   PROD_W-1:0]             mult_product_s2;
  logic                                    mult_take_s2;
  logic                                    mult_valid_s3;
  logic                                    mult_trig_s3;
  logic signed [     MD_W-1:0]             mult_md_s3;

  // M is unsigned: a zero above its top bit makes it a positive signed multiplicand.
  assign mult_mcand_s2 = {1'b0, settings_mult_decay};

  // Recoding d rather than M: (D_W + 1) / 2 digit rows instead of (DECAY_W + 2) / 2.
  opah_booth_pp #(
      .MCAND_W (MCAND_W),
      .MPLIER_W(D_W),
      .PROD_W  (PROD_W)
  ) u_booth_pp (
      .booth_mcand (mult_mcand_s2),
      .booth_mplier(comb_mult_slot_s2.data),
      .booth_negate(1'b0),
      .booth_rows  (mult_booth_rows_s2)
  );

  for (genvar row = 0; row <= DIGITS; row++) begin : g_tree_rows
    assign mult_tree_rows_s2[row] = mult_booth_rows_s2[row];
  end
  assign mult_tree_rows_s2[TREE_ROWS-1] = SIGN_CONST;

  opah_csa_tree #(
      .ROWS (TREE_ROWS),
      .WIDTH(PROD_W)
  ) u_csa_tree (
      .csa_in_rows  (mult_tree_rows_s2),
      .csa_sum_row  (mult_sum_row_s2),
      .csa_carry_row(mult_carry_row_s2)
  );

  // The one carry-propagate addition, modulo 2^PROD_W: the rows' dropped carries cancel there.
  assign mult_product_s2 = mult_sum_row_s2 + mult_carry_row_s2;

  // The product's top bit only repeats its sign: abs(Mi d) < 2^(MD_W - 1).
  logic unused_mult_product_top;
  assign unused_mult_product_top = mult_product_s2[PROD_W-1];

  // A flush drops the sample in s2.
  assign mult_take_s2 = comb_mult_slot_s2.valid & ~input_all_flush_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mult_valid_s3 <= 1'b0;
      mult_trig_s3  <= 1'b0;
    end else begin
      mult_valid_s3 <= mult_take_s2;
      mult_trig_s3  <= mult_take_s2 & comb_mult_slot_s2.trig;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mult_md_s3 <= '0;
    end else if (mult_take_s2) begin
      mult_md_s3 <= mult_product_s2[MD_W-1:0];
    end
  end

  always_comb begin
    mult_all_slot_s3.valid = mult_valid_s3;
    mult_all_slot_s3.trig  = mult_trig_s3;
    mult_all_slot_s3.data  = mult_md_s3;
  end

endmodule
