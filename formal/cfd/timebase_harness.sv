// timebase_harness: formal harness on opah_timebase alone. The time base reads 0 in reset and in
// the first clock out of it; after that T(t+1) = 0 when time_clear was high in cycle t, else
// T(t) + 1 modulo 2^TIME_W: it counts by one and clears only on time_clear or reset.
module timebase_harness #(
    parameter int TIME_W = 48
) (
    input logic clk,
    input logic rst_n,
    input logic time_clear
);

  logic [TIME_W-1:0] time_now;

  opah_timebase #(
      .TIME_W(TIME_W)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .time_clear(time_clear),
      .time_now  (time_now)
  );

  // History registers. Their initial values hold in the first proof step only, which is forced
  // into reset; the unit's counter starts unconstrained, so the base case shows reset clears it.
  logic              started_q = 1'b0;
  logic              rst_n_d1_q = 1'b0;
  logic              time_clear_d1_q = 1'b0;
  logic [TIME_W-1:0] time_d1_q = '0;
  logic [TIME_W-1:0] time_expected;

  always_ff @(posedge clk) begin
    started_q       <= 1'b1;
    rst_n_d1_q      <= rst_n;
    time_clear_d1_q <= time_clear;
    time_d1_q       <= time_now;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // The clock's expected value from the clock before, modulo 2^TIME_W.
  always_comb begin
    if (!rst_n || !rst_n_d1_q || time_clear_d1_q) begin
      time_expected = '0;
    end else begin
      time_expected = time_d1_q + TIME_W'(1);
    end
  end

  always_comb begin
    a_timebase_count : assert (time_now == time_expected);
  end

  // The cases the proof speaks of occur: a clear, and a wrap from all ones to 0 without a clear.
  always_comb begin
    if (rst_n && rst_n_d1_q) begin
      c_clear : cover (time_clear_d1_q && time_d1_q != '0);
      c_wrap : cover (!time_clear_d1_q && time_d1_q == '1 && time_now == '0);
    end
  end

endmodule
