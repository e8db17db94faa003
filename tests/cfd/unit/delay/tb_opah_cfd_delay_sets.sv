// tb_opah_cfd_delay_sets: the delay register bench at each of its parameter sets, in one build and
// one run: default (DATA_W 16, DELAY_MAX 32), reduced (8, 4), longest (16, 64, the largest delay)
// and smallest (4, 1); each set prints its own PASS line, and the run ends with one more when all
// have passed.
module tb_opah_cfd_delay_sets;

  localparam int SETS = 4;

  bit set_done[SETS];

  tb_opah_cfd_delay #(
      .DATA_W   (16),
      .DELAY_MAX(32),
      .SEED     (91)
  ) u_default (
      .done(set_done[0])
  );

  tb_opah_cfd_delay #(
      .DATA_W   (8),
      .DELAY_MAX(4),
      .SEED     (92)
  ) u_reduced (
      .done(set_done[1])
  );

  tb_opah_cfd_delay #(
      .DATA_W   (16),
      .DELAY_MAX(64),
      .SEED     (93)
  ) u_longest (
      .done(set_done[2])
  );

  tb_opah_cfd_delay #(
      .DATA_W   (4),
      .DELAY_MAX(1),
      .SEED     (94)
  ) u_smallest (
      .done(set_done[3])
  );

  function automatic bit all_done();
    for (int set = 0; set < SETS; set++) if (!set_done[set]) return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    while (!all_done()) #1000;
    $display("PASS tb_opah_cfd_delay_sets: %0d parameter sets passed", SETS);
    $finish;
  end

endmodule
