// opah_timebase: free-running clock counter that stamps events, with a synchronous clear.
// T(t+1) is zero after a clock with time_clear high and after reset, else T(t) + 1, so blocks that
// clear together agree on every stamp.
module opah_timebase #(
    parameter int TIME_W = 48
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              time_clear,
    output logic [TIME_W-1:0] time_now
);

  if (TIME_W < 2) begin : g_width_check
    $error("opah_timebase: TIME_W must be at least 2");
  end

  logic [TIME_W-1:0] time_next;

  // Modular: at 25 MHz a 48-bit count wraps after more than four months.
  assign time_next = time_clear ? '0 : time_now + TIME_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_now <= '0;
    end else begin
      time_now <= time_next;
    end
  end

endmodule
