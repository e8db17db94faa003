// tb_arith_closing_case: the closing-sum shape, b0*x (aligned left by ALIGN) - a1*y + P + round,
// as Booth rows of two products, the pre-term, one merged constant row, one opah_csa_tree and one
// `+`, against a `*`-and-`+` reference; exhaustive over every operand at tiny widths.
module tb_arith_closing_case #(
    parameter int X_W   = 3,  // x width (the narrow section-0 input when ALIGN > 0)
    parameter int Y_W   = 4,  // y width
    parameter int C_W   = 3,  // coefficient width
    parameter int ALIGN = 1,  // zero bits that align the x product to the y product
    parameter int P_W   = 5,  // the pre-term runs over every value of this many signed bits
    parameter int FRAC  = 2   // coefficient fraction bits: round half up, drop FRAC bits
) (
    output logic   case_done,
    output longint case_vectors
);

  import tb_arith_pkg::*;

  localparam int ACC_W = C_W + Y_W + 2;
  localparam int X_PROD_W = ACC_W - ALIGN;
  localparam int C_DIGITS = (C_W + 1) / 2;
  localparam int TREE_ROWS = 2 * (C_DIGITS + 1) + 2;
  localparam logic [127:0] X_CONST = opah_pkg::booth_sign_const(X_W, C_W, X_PROD_W);
  localparam logic [127:0] Y_CONST = opah_pkg::booth_sign_const(Y_W, C_W, ACC_W);
  localparam logic [127:0] ROUND_CONST = 128'd1 << (FRAC - 1);
  localparam logic [127:0] MERGED_CONST = (X_CONST << ALIGN) + Y_CONST + ROUND_CONST;

  logic signed [X_W-1:0] sample_x;
  logic signed [Y_W-1:0] sample_y;
  logic signed [C_W-1:0] coef_b0;
  logic signed [C_W-1:0] coef_a1;
  logic signed [ACC_W-1:0] pre_term;
  logic [C_DIGITS:0][X_PROD_W-1:0] x_rows;
  logic [C_DIGITS:0][ACC_W-1:0] y_rows;
  logic [C_DIGITS:0][ACC_W-1:0] x_rows_aligned;
  logic [TREE_ROWS-1:0][ACC_W-1:0] csa_in_rows;
  logic [ACC_W-1:0] csa_sum_row;
  logic [ACC_W-1:0] csa_carry_row;
  logic signed [ACC_W-1:0] closing_sum;
  logic signed [ACC_W-FRAC-1:0] closing_rounded;

  opah_booth_pp #(
      .MCAND_W (X_W),
      .MPLIER_W(C_W),
      .PROD_W  (X_PROD_W)
  ) u_booth_x (
      .booth_mcand (sample_x),
      .booth_mplier(coef_b0),
      .booth_negate(1'b0),
      .booth_rows  (x_rows)
  );

  opah_booth_pp #(
      .MCAND_W (Y_W),
      .MPLIER_W(C_W),
      .PROD_W  (ACC_W)
  ) u_booth_y (
      .booth_mcand (sample_y),
      .booth_mplier(coef_a1),
      .booth_negate(1'b1),
      .booth_rows  (y_rows)
  );

  for (genvar row = 0; row <= C_DIGITS; row++) begin : g_align
    logic [ACC_W-1:0] x_row_wide;
    assign x_row_wide          = {{ALIGN{1'b0}}, x_rows[row]};
    assign x_rows_aligned[row] = x_row_wide << ALIGN;
  end

  assign csa_in_rows = {MERGED_CONST[ACC_W-1:0], pre_term, y_rows, x_rows_aligned};

  opah_csa_tree #(
      .ROWS (TREE_ROWS),
      .WIDTH(ACC_W)
  ) u_csa_tree (
      .csa_in_rows  (csa_in_rows),
      .csa_sum_row  (csa_sum_row),
      .csa_carry_row(csa_carry_row)
  );

  assign closing_sum = csa_sum_row + csa_carry_row;
  assign closing_rounded = closing_sum[ACC_W-1:FRAC];

  initial begin
    logic signed [127:0] exact;
    logic signed [127:0] exact_rounded;
    case_done    = 1'b0;
    case_vectors = 0;
    if (ALIGN == 0 && X_W != Y_W) $fatal(1, "case parameters: X_W and Y_W differ without ALIGN");
    for (int x_value = 0; x_value < (1 << X_W); x_value++) begin
      for (int y_value = 0; y_value < (1 << Y_W); y_value++) begin
        for (int b0_value = 0; b0_value < (1 << C_W); b0_value++) begin
          for (int a1_value = 0; a1_value < (1 << C_W); a1_value++) begin
            for (int p_value = 0; p_value < (1 << P_W); p_value++) begin
              sample_x = X_W'(x_value);
              sample_y = Y_W'(y_value);
              coef_b0  = C_W'(b0_value);
              coef_a1  = C_W'(a1_value);
              pre_term = ACC_W'(sign_extend(128'(p_value), P_W));
              #1;
              exact = sign_extend(128'(x_value), X_W) * sign_extend(128'(b0_value), C_W);
              exact = (exact <<< ALIGN) + sign_extend(128'(p_value), P_W) + ROUND_CONST -
                  sign_extend(128'(y_value), Y_W) * sign_extend(128'(a1_value), C_W);
              // the accumulator width must hold the exact sum, or the reference itself wraps
              if (exact !== sign_extend(exact, ACC_W))
                $fatal(1, "closing case: exact sum %0d does not fit %0d bits", exact, ACC_W);
              exact_rounded = exact >>> FRAC;
              if (closing_sum !== exact[ACC_W-1:0] ||
                  closing_rounded !== exact_rounded[ACC_W-FRAC-1:0])
                $fatal(
                    1,
                    "closing x%0d y%0d c%0d align %0d: sum %0d, expected %0d (x %0d y %0d b0 %0d a1 %0d P %0d)",
                    X_W,
                    Y_W,
                    C_W,
                    ALIGN,
                    closing_sum,
                    exact,
                    sample_x,
                    sample_y,
                    coef_b0,
                    coef_a1,
                    pre_term
                );
              case_vectors++;
            end
          end
        end
      end
    end
    case_done = 1'b1;
  end

endmodule
