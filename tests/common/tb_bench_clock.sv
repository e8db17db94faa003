// tb_bench_clock: the clock, power-on reset pulse and cycle watchdog of the companion blocks'
// top-level benches. The pulse acts on u_dut.reset_all_rst_n, the synchronized reset net of the
// block the instantiating bench names u_dut.
module tb_bench_clock #(
    parameter realtime PERIOD       = tb_vector_pkg::ClkPeriod,
    parameter realtime PULSE        = 2ns,
    parameter int      CYCLE_MARGIN = tb_vector_pkg::WATCHDOG_MARGIN
) (
    output logic clk
);

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = ~clk;

  // A derived reset that starts low in simulation sees no falling edge, so edge-triggered flops
  // would keep their random start values until the first clock edge, where in silicon a held reset
  // clears them at once. One pulse on the synchronized reset before the first edge, while rst_n is
  // already low, gives every flop that falling edge.
  initial begin
    force u_dut.reset_all_rst_n = 1'b1;
    #(PULSE);
    force u_dut.reset_all_rst_n = 1'b0;
    #(PULSE);
    release u_dut.reset_all_rst_n;
  end

  // Cycle watchdog: the case must end within its own length plus a margin.
  int unsigned watchdog_cycles;
  int unsigned watchdog_limit;
  initial begin
    watchdog_cycles = 0;
    watchdog_limit  = CYCLE_MARGIN;
  end
  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles > watchdog_limit) begin
      $fatal(1, "watchdog: %0d cycles without the end of the case", watchdog_cycles);
    end
  end

  // The case's length in cycles, once its vectors are read.
  function automatic void expect_cycles(int unsigned cycles);
    watchdog_limit = cycles + CYCLE_MARGIN;
  endfunction

endmodule
