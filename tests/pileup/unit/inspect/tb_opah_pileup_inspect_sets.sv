// tb_opah_pileup_inspect_sets: the inspection bench at each of its parameter sets, in one build
// and one run: reduced (WINDOW_MAX 15, HOLDOFF_MAX 15), default (1023, 1023), smallest (1, 1) and
// mixed (6, 3); each set prints its own PASS line, and the run ends with one more when all have
// passed. The inspection's checker is bound to every instance, as in the block.
module tb_opah_pileup_inspect_sets;

  localparam int SETS = 4;

  bit set_done[SETS];

  tb_opah_pileup_inspect #(
      .WINDOW_MAX (15),
      .HOLDOFF_MAX(15),
      .SEED       (71)
  ) u_reduced (
      .done(set_done[0])
  );

  tb_opah_pileup_inspect #(
      .WINDOW_MAX (1023),
      .HOLDOFF_MAX(1023),
      .SEED       (72)
  ) u_default (
      .done(set_done[1])
  );

  tb_opah_pileup_inspect #(
      .WINDOW_MAX (1),
      .HOLDOFF_MAX(1),
      .SEED       (73)
  ) u_smallest (
      .done(set_done[2])
  );

  tb_opah_pileup_inspect #(
      .WINDOW_MAX (6),
      .HOLDOFF_MAX(3),
      .SEED       (74)
  ) u_mixed (
      .done(set_done[3])
  );

  function automatic bit all_done();
    for (int set = 0; set < SETS; set++) if (!set_done[set]) return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    while (!all_done()) #1000;
    $display("PASS tb_opah_pileup_inspect_sets: %0d parameter sets passed", SETS);
    $finish;
  end

endmodule

bind opah_pileup_inspect opah_pileup_inspect_checker #(
    .WINDOW_MAX (WINDOW_MAX),
    .HOLDOFF_MAX(HOLDOFF_MAX)
) u_inspect_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .live_s2   (input_inspect_live_s2),
    .restart_s2(input_inspect_restart_s2),
    .trig_s2   (input_inspect_trig_s2),
    .veto_s2   (input_inspect_veto_s2),
    .tclear_s2 (input_inspect_tclear_s2),
    .pre       (settings_inspect_pre),
    .post      (settings_all_post),
    .holdoff   (settings_inspect_holdoff),
    .write_s2  (inspect_line_write_s2),
    .record_s2 (inspect_line_record_s2),
    .post_s2   (inspect_decide_post_s2),
    .alive_s2  (inspect_counters_alive_s2),
    .age_q     (inspect_age_q),
    .holdoff_q (inspect_holdoff_q)
);
