// opah_booth_pp: radix-4 Booth partial products of one signed multiply, booth_mcand x booth_mplier.
// The multiplier is recoded into DIGITS digits in {-2..2}; each row is the digit's multiple of the
// multiplicand, with its sign bit inverted so that every row's sign extension folds into the
// constant opah_pkg::booth_sign_const. The last row holds the hot ones that complete the negative
// rows. booth_negate inverts every digit sign, so the rows sum to the negated product.
module opah_booth_pp #(
    parameter  int MCAND_W  = 28,
    parameter  int MPLIER_W = 27,
    parameter  int PROD_W   = 57,
    localparam int DIGITS   = (MPLIER_W + 1) / 2
) (
    input  logic signed [ MCAND_W-1:0]             booth_mcand,
    input  logic signed [MPLIER_W-1:0]             booth_mplier,
    input  logic                                   booth_negate,
    output logic        [    DIGITS:0][PROD_W-1:0] booth_rows
);

  // A multiple in {-2..2} of the multiplicand, less the hot one of a negative digit, fits one more bit.
  localparam int ROW_W = MCAND_W + 1;
  // The multiplier, sign-extended to whole digits.
  localparam int RECODE_W = DIGITS + DIGITS;

  if (PROD_W < MCAND_W + MPLIER_W) begin : g_bad_width
    $error("opah_booth_pp: PROD_W must hold the full product, MCAND_W + MPLIER_W bits");
  end

  // Recoding window: the multiplier with the implicit zero below its LSB at bit 0.
  logic [RECODE_W:0] booth_recode_window;
  logic [ ROW_W-1:0] booth_single_mcand;
  logic [ ROW_W-1:0] booth_double_mcand;

  assign booth_recode_window = {
    {(RECODE_W - MPLIER_W) {booth_mplier[MPLIER_W-1]}}, booth_mplier, 1'b0
  };
  assign booth_single_mcand = {booth_mcand[MCAND_W-1], booth_mcand};
  assign booth_double_mcand = {booth_mcand, 1'b0};

  logic [DIGITS-1:0] booth_digit_negative;

  for (genvar digit = 0; digit < DIGITS; digit++) begin : g_digit
    localparam int ROW_SHIFT = digit + digit;

    // Digit from the bit triplet (b[2i+1], b[2i], b[2i-1]): -2 b[2i+1] + b[2i] + b[2i-1].
    logic [2:0] digit_triplet;
    logic digit_one;
    logic digit_two;
    logic [ROW_W-1:0] digit_magnitude;
    logic [ROW_W-1:0] digit_row;

    assign digit_triplet = booth_recode_window[ROW_SHIFT+:3];
    assign digit_one = digit_triplet[1] ^ digit_triplet[0];
    assign digit_two = (digit_triplet[2] & ~digit_triplet[1] & ~digit_triplet[0])
                     | (~digit_triplet[2] & digit_triplet[1] & digit_triplet[0]);
    // A zero digit may come out "negative": its row is then all ones and its hot one makes it zero.
    assign booth_digit_negative[digit] = digit_triplet[2] ^ booth_negate;

    // The select mux is the only part that depends on the multiplicand; the recoding above depends
    // on the multiplier alone.
    assign digit_magnitude = ({ROW_W{digit_one}} & booth_single_mcand)
                           | ({ROW_W{digit_two}} & booth_double_mcand);
    // One's complement for a negative digit, then the sign bit inverted for the folded extension.
    assign digit_row = digit_magnitude ^ {~booth_digit_negative[digit], {(ROW_W - 1) {booth_digit_negative[digit]}}};

    for (genvar bit_index = 0; bit_index < PROD_W; bit_index++) begin : g_bit
      if (bit_index >= ROW_SHIFT && bit_index < ROW_SHIFT + ROW_W) begin : g_row_bit
        assign booth_rows[digit][bit_index] = digit_row[bit_index-ROW_SHIFT];
      end else begin : g_zero_bit
        assign booth_rows[digit][bit_index] = 1'b0;
      end
    end
  end

  // Hot-one row: a negative digit's +1 at the digit's weight.
  for (genvar bit_index = 0; bit_index < PROD_W; bit_index++) begin : g_hot_bit
    if (bit_index % 2 == 0 && bit_index < RECODE_W) begin : g_digit_weight
      assign booth_rows[DIGITS][bit_index] = booth_digit_negative[bit_index/2];
    end else begin : g_zero_bit
      assign booth_rows[DIGITS][bit_index] = 1'b0;
    end
  end

endmodule
