// tb_opah_arith: arithmetic unit bench. Booth partial products with their sign constant, the
// carry-save tree and one `+`, against `*` and `+`: exhaustive at small widths, seeded random at
// the default widths, the closing-sum shape at tiny widths, and the tree alone at several row counts.
module tb_opah_arith;

  localparam int CASES = 24;
  localparam longint WATCHDOG_TIME = 64'd20_000_000;

  logic   [CASES-1:0] case_done;
  longint             case_vectors[CASES];

  // Booth + constant + tree + adder, exhaustive: odd and even multiplier widths, exact row widths.
  tb_arith_booth_case #(5, 4, 9) u_booth_5x4 (
      case_done[0],
      case_vectors[0]
  );
  tb_arith_booth_case #(5, 5, 10) u_booth_5x5 (
      case_done[1],
      case_vectors[1]
  );
  tb_arith_booth_case #(5, 6, 11) u_booth_5x6 (
      case_done[2],
      case_vectors[2]
  );
  tb_arith_booth_case #(6, 4, 10) u_booth_6x4 (
      case_done[3],
      case_vectors[3]
  );
  tb_arith_booth_case #(6, 5, 11) u_booth_6x5 (
      case_done[4],
      case_vectors[4]
  );
  tb_arith_booth_case #(6, 6, 12) u_booth_6x6 (
      case_done[5],
      case_vectors[5]
  );
  tb_arith_booth_case #(4, 3, 7) u_booth_4x3 (
      case_done[6],
      case_vectors[6]
  );
  tb_arith_booth_case #(5, 2, 7) u_booth_5x2 (
      case_done[7],
      case_vectors[7]
  );
  tb_arith_booth_case #(8, 7, 15) u_booth_8x7 (
      case_done[8],
      case_vectors[8]
  );
  tb_arith_booth_case #(7, 8, 15) u_booth_7x8 (
      case_done[9],
      case_vectors[9]
  );
  // rows wider than the product, as the section's accumulator uses them
  tb_arith_booth_case #(6, 5, 14) u_booth_6x5_wide (
      case_done[10],
      case_vectors[10]
  );
  tb_arith_booth_case #(4, 5, 12) u_booth_4x5_wide (
      case_done[11],
      case_vectors[11]
  );

  // Seeded random at the default widths (the internal sample or the section-0 ADC sample by the
  // coefficient into ACC_W), exact-width rows, and the reduced parameter set (sample 12 or 8 by
  // coefficient 12 into 26).
  localparam int SAMPLE_W = opah_pkg::SAMPLE_W_DEFAULT;
  localparam int COEF_W = opah_pkg::COEF_W_DEFAULT;
  localparam int ACC_W = opah_pkg::acc_width(COEF_W, SAMPLE_W);
  tb_arith_booth_case #(SAMPLE_W, COEF_W, ACC_W, 100000, 64'h0123_4567_89ab_cdef) u_booth_sample (
      case_done[12],
      case_vectors[12]
  );
  tb_arith_booth_case #(opah_pkg::DATA_W_DEFAULT, COEF_W, ACC_W, 100000, 64'h2545_f491_4f6c_dd1d)
      u_booth_adc (
      case_done[13],
      case_vectors[13]
  );
  tb_arith_booth_case #(SAMPLE_W, COEF_W, SAMPLE_W + COEF_W, 20000, 64'h9e37_79b9_7f4a_7c15)
      u_booth_sample_exact (
      case_done[14],
      case_vectors[14]
  );
  tb_arith_booth_case #(12, 12, 26, 20000, 64'hbf58_476d_1ce4_e5b9) u_booth_12x12 (
      case_done[15],
      case_vectors[15]
  );
  tb_arith_booth_case #(8, 12, 26, 20000, 64'h94d0_49bb_1331_11eb) u_booth_8x12 (
      case_done[16],
      case_vectors[16]
  );

  // Closing-sum shape, exhaustive: aligned narrow x (section 0 form) and equal widths.
  tb_arith_closing_case #(3, 4, 3, 1, 5, 2) u_closing_aligned (
      case_done[17],
      case_vectors[17]
  );
  tb_arith_closing_case #(4, 4, 3, 0, 4, 2) u_closing_equal (
      case_done[18],
      case_vectors[18]
  );

  // The tree alone: pass-through row counts, one compressor, and the closing-path row count.
  tb_arith_csa_case #(1, ACC_W, 5000, 64'h1111_2222_3333_4444) u_csa_1 (
      case_done[19],
      case_vectors[19]
  );
  tb_arith_csa_case #(2, ACC_W, 5000, 64'h5555_6666_7777_8888) u_csa_2 (
      case_done[20],
      case_vectors[20]
  );
  tb_arith_csa_case #(3, ACC_W, 20000, 64'h9999_aaaa_bbbb_cccc) u_csa_3 (
      case_done[21],
      case_vectors[21]
  );
  tb_arith_csa_case #(7, ACC_W, 20000, 64'hdddd_eeee_ffff_0001) u_csa_7 (
      case_done[22],
      case_vectors[22]
  );

  tb_arith_csa_case #(33, ACC_W, 20000, 64'h0f0f_1e1e_2d2d_3c3c) u_csa_33 (
      case_done[23],
      case_vectors[23]
  );

  initial begin
    longint total_vectors;
    fork
      begin
        wait (&case_done);
      end
      begin
        #(WATCHDOG_TIME);
        $fatal(1, "tb_opah_arith: watchdog, cases done %b", case_done);
      end
    join_any
    disable fork;
    total_vectors = 0;
    for (int index = 0; index < CASES; index++) total_vectors += case_vectors[index];
    $display(
        "PASS tb_opah_arith: %0d vectors in %0d cases (Booth exhaustive 12, random 5, closing 2, csa_tree 5)",
        total_vectors, CASES);
    $finish;
  end

endmodule
