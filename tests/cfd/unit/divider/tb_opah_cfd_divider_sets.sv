// tb_opah_cfd_divider_sets: the divider bench at each of its parameter sets, in one build and one
// run: reduced (C_W 13, FINE_W 4) and narrow (C_W 6, FINE_W 1, the smallest widths) with the
// exhaustive sweep, default (C_W 25, FINE_W 10) and wide (C_W 29, FINE_W 16, the largest) with
// random pairs only; each set prints its own PASS line, and the run ends with one more when all
// have passed.
module tb_opah_cfd_divider_sets;

  localparam int SETS = 4;

  bit set_done[SETS];

  tb_opah_cfd_divider #(
      .DATA_W       (8),
      .FRACTION_W   (4),
      .FINE_W       (4),
      .EXHAUSTIVE   (1'b1),
      .RANDOM_CYCLES(200000),
      .SEED         (81)
  ) u_reduced (
      .done(set_done[0])
  );

  tb_opah_cfd_divider #(
      .DATA_W       (16),
      .FRACTION_W   (8),
      .FINE_W       (10),
      .EXHAUSTIVE   (1'b0),
      .RANDOM_CYCLES(300000),
      .SEED         (82)
  ) u_default (
      .done(set_done[1])
  );

  tb_opah_cfd_divider #(
      .DATA_W       (4),
      .FRACTION_W   (1),
      .FINE_W       (1),
      .EXHAUSTIVE   (1'b1),
      .RANDOM_CYCLES(100000),
      .SEED         (83)
  ) u_narrow (
      .done(set_done[2])
  );

  tb_opah_cfd_divider #(
      .DATA_W       (16),
      .FRACTION_W   (12),
      .FINE_W       (16),
      .EXHAUSTIVE   (1'b0),
      .RANDOM_CYCLES(200000),
      .SEED         (84)
  ) u_wide (
      .done(set_done[3])
  );

  function automatic bit all_done();
    for (int set = 0; set < SETS; set++) if (!set_done[set]) return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    while (!all_done()) #1000;
    $display("PASS tb_opah_cfd_divider_sets: %0d parameter sets passed", SETS);
    $finish;
  end

endmodule
