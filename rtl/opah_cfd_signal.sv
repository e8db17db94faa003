// opah_cfd_signal: the constant-fraction signal of the s2 slot's sample. The polarity gives x'(n);
// c(n) = k x'(n) - 2^FRACTION_W x'(n-D), exact in C_W bits, from the Booth rows of k x'(n), the
// negated delayed term and one constant row in a carry-save tree and one adder. Combinational.
module opah_cfd_signal #(
    parameter  int DATA_W     = opah_cfd_pkg::DATA_W_DEFAULT,
    parameter  int FRACTION_W = opah_cfd_pkg::FRACTION_W_DEFAULT,
    localparam int C_W        = opah_cfd_pkg::c_w(DATA_W, FRACTION_W)
) (
    input  logic signed [    DATA_W-1:0] input_signal_data_s2,
    input  logic        [FRACTION_W-1:0] settings_signal_fraction,
    input  logic                         settings_signal_negative,
    input  logic signed [    DATA_W-1:0] delay_signal_tap_s2,
    output logic signed [    DATA_W-1:0] signal_all_sample_s2,
    output logic signed [       C_W-1:0] signal_arming_c_s2
);

  // The multiplier {0, k}: the unsigned code as a non-negative signed number.
  localparam int MPLIER_W = FRACTION_W + 1;
  localparam int DIGITS = opah_cfd_pkg::booth_digits(FRACTION_W);
  localparam int TREE_ROWS = opah_cfd_pkg::tree_rows(FRACTION_W);
  localparam logic signed [DATA_W-1:0] SAMPLE_MIN = {1'b1, {(DATA_W - 1) {1'b0}}};
  localparam logic signed [DATA_W-1:0] SAMPLE_MAX = {1'b0, {(DATA_W - 1) {1'b1}}};
  // The Booth rows' folded sign extensions, and the +1 that completes the one's complement of the
  // delayed term.
  localparam logic [C_W-1:0] TREE_CONST = C_W'(opah_pkg::booth_sign_const(
      DATA_W, MPLIER_W, C_W
  )) + C_W'(1);

  logic signed [ MPLIER_W-1:0]          signal_multiplier;
  logic        [     DIGITS:0][C_W-1:0] signal_booth_rows_s2;
  logic        [      C_W-1:0]          signal_delayed_row_s2;
  logic        [TREE_ROWS-1:0][C_W-1:0] signal_tree_rows_s2;
  logic        [      C_W-1:0]          signal_sum_row_s2;
  logic        [      C_W-1:0]          signal_carry_row_s2;

  // Negative pulses are negated; the most negative sample becomes the largest positive one
  // instead of wrapping onto itself.
  always_comb begin
    if (!settings_signal_negative) begin
      signal_all_sample_s2 = input_signal_data_s2;
    end else if (input_signal_data_s2 == SAMPLE_MIN) begin
      signal_all_sample_s2 = SAMPLE_MAX;
    end else begin
      signal_all_sample_s2 = -input_signal_data_s2;
    end
  end

  assign signal_multiplier = signed'({1'b0, settings_signal_fraction});

  opah_booth_pp #(
      .MCAND_W (DATA_W),
      .MPLIER_W(MPLIER_W),
      .PROD_W  (C_W)
  ) u_fraction_pp (
      .booth_mcand (signal_all_sample_s2),
      .booth_mplier(signal_multiplier),
      .booth_negate(1'b0),
      .booth_rows  (signal_booth_rows_s2)
  );

  // -2^FRACTION_W x'(n-D) as the one's complement of the shifted term; its +1 is in the constant.
  assign signal_delayed_row_s2 = ~{
    delay_signal_tap_s2[DATA_W-1], delay_signal_tap_s2, {FRACTION_W{1'b0}}
  };

  always_comb begin
    for (int row = 0; row <= DIGITS; row++) begin
      signal_tree_rows_s2[row] = signal_booth_rows_s2[row];
    end
    signal_tree_rows_s2[DIGITS+1] = signal_delayed_row_s2;
    signal_tree_rows_s2[DIGITS+2] = TREE_CONST;
  end

  opah_csa_tree #(
      .ROWS (TREE_ROWS),
      .WIDTH(C_W)
  ) u_signal_tree (
      .csa_in_rows  (signal_tree_rows_s2),
      .csa_sum_row  (signal_sum_row_s2),
      .csa_carry_row(signal_carry_row_s2)
  );

  // Modulo 2^C_W, which is exact: c(n) is strictly inside +-2^(C_W-1).
  assign signal_arming_c_s2 = signed'(signal_sum_row_s2 + signal_carry_row_s2);

endmodule
