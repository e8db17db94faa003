// tb_opah_pileup_line_sets: the record line bench at each of its parameter sets, in one build and
// one run: reduced (WINDOW_MAX 15, a line of 16), default (1023, 1024), odd (5, a line of 6 that
// is no power of two) and smallest (1, 2); each set prints its own PASS line, and the run ends with
// one more when all have passed. The line's checker and the RAM wrapper's are bound to every
// instance, as in the block.
module tb_opah_pileup_line_sets;

  localparam int SETS = 4;

  bit set_done[SETS];

  tb_opah_pileup_line #(
      .WINDOW_MAX(15),
      .SEED      (61)
  ) u_reduced (
      .done(set_done[0])
  );

  tb_opah_pileup_line #(
      .WINDOW_MAX(1023),
      .SEED      (62)
  ) u_default (
      .done(set_done[1])
  );

  tb_opah_pileup_line #(
      .WINDOW_MAX(5),
      .SEED      (63)
  ) u_odd (
      .done(set_done[2])
  );

  tb_opah_pileup_line #(
      .WINDOW_MAX(1),
      .SEED      (64)
  ) u_smallest (
      .done(set_done[3])
  );

  function automatic bit all_done();
    for (int set = 0; set < SETS; set++) if (!set_done[set]) return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    while (!all_done()) #1000;
    $display("PASS tb_opah_pileup_line_sets: %0d parameter sets passed", SETS);
    $finish;
  end

endmodule

bind opah_pileup_line opah_pileup_line_checker #(
    .WINDOW_MAX(WINDOW_MAX)
) u_line_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .write_s2    (inspect_line_write_s2),
    .record_s2   (inspect_line_record_s2),
    .post        (settings_all_post),
    .record_s3   (line_decide_record_s3),
    .write_addr_q(line_write_addr_q),
    .read_en_s2  (line_read_en_s2),
    .read_addr_s2(line_read_addr_s2)
);

bind opah_ram_1r1w opah_ram_1r1w_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_1r1w_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
);
