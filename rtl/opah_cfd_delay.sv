// opah_cfd_delay: the delay register, DELAY_MAX flops of x' of the last valid samples, newest
// first. Shifts x'(n) in at the end of a valid s2 slot, so the delay counts samples, not clocks;
// cleared at the end of a flush's s2 slot. Tap D (1 .. DELAY_MAX) gives x'(n-D).
module opah_cfd_delay #(
    parameter  int DATA_W    = opah_cfd_pkg::DATA_W_DEFAULT,
    parameter  int DELAY_MAX = opah_cfd_pkg::DELAY_MAX_DEFAULT,
    localparam int DELAY_W   = opah_cfd_pkg::value_w(DELAY_MAX)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      input_delay_valid_s2,
    input  logic                      input_delay_flush_s2,
    input  logic signed [ DATA_W-1:0] signal_delay_sample_s2,
    input  logic        [DELAY_W-1:0] settings_delay_tap,
    output logic signed [ DATA_W-1:0] delay_signal_tap_s2
);

  if (DELAY_MAX < 1) begin : g_range_check
    $error("opah_cfd_delay: DELAY_MAX must be at least 1");
  end

  // delay_entries_q[i] is x'(n-1-i) in the s2 clock of sample n.
  logic [DELAY_MAX-1:0][DATA_W-1:0] delay_entries_q;
  logic [DELAY_MAX-1:0][DATA_W-1:0] delay_shifted_s2;
  logic                             delay_update_s2;
  // Tap sources by D: entry 0 stands for D = 0, which the settings never give.
  logic [  DELAY_MAX:0][DATA_W-1:0] delay_tap_sources;

  assign delay_update_s2 = input_delay_valid_s2 | input_delay_flush_s2;

  always_comb begin
    delay_shifted_s2[0] = signal_delay_sample_s2;
    for (int entry = 1; entry < DELAY_MAX; entry++) begin
      delay_shifted_s2[entry] = delay_entries_q[entry-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_entries_q <= '0;
    end else if (delay_update_s2) begin
      if (input_delay_flush_s2) begin
        // Samples before the capture count as 0.
        delay_entries_q <= '0;
      end else begin
        delay_entries_q <= delay_shifted_s2;
      end
    end
  end

  // Indexed by D itself, a balanced multiplexer with no decrement in front of it.
  assign delay_tap_sources   = {delay_entries_q, DATA_W'(0)};
  assign delay_signal_tap_s2 = delay_tap_sources[settings_delay_tap];

endmodule
