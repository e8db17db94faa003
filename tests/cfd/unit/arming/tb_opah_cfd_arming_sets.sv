// tb_opah_cfd_arming_sets: the arming unit bench at each of its parameter sets, in one build and
// one run: default (DATA_W 16, FRACTION_W 8, WINDOW_MAX 255), reduced (8, 4, 15), smallest
// (4, 1, 1) and largest (16, 12, 1023); each set prints its own PASS line, and the run ends with
// one more when all have passed.
module tb_opah_cfd_arming_sets;

  localparam int SETS = 4;

  bit set_done[SETS];

  tb_opah_cfd_arming #(
      .DATA_W    (16),
      .FRACTION_W(8),
      .WINDOW_MAX(255),
      .SEED      (101)
  ) u_default (
      .done(set_done[0])
  );

  tb_opah_cfd_arming #(
      .DATA_W    (8),
      .FRACTION_W(4),
      .WINDOW_MAX(15),
      .SEED      (102)
  ) u_reduced (
      .done(set_done[1])
  );

  tb_opah_cfd_arming #(
      .DATA_W    (4),
      .FRACTION_W(1),
      .WINDOW_MAX(1),
      .SEED      (103)
  ) u_smallest (
      .done(set_done[2])
  );

  tb_opah_cfd_arming #(
      .DATA_W    (16),
      .FRACTION_W(12),
      .WINDOW_MAX(1023),
      .SEED      (104)
  ) u_largest (
      .done(set_done[3])
  );

  function automatic bit all_done();
    for (int set = 0; set < SETS; set++) if (!set_done[set]) return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    while (!all_done()) #1000;
    $display("PASS tb_opah_cfd_arming_sets: %0d parameter sets passed", SETS);
    $finish;
  end

endmodule
