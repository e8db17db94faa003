// opah_sat_counter: event counter that stops at all ones and clears with a host pulse.
// An increment in the clearing clock wins: the count becomes one, so no event is lost to a clear.
module opah_sat_counter #(
    parameter int WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             count_clear,
    input  logic             count_incr,
    output logic [WIDTH-1:0] count_value
);

  if (WIDTH < 1) begin : g_width_check
    $error("opah_sat_counter: WIDTH must be at least 1");
  end

  localparam logic [WIDTH-1:0] COUNT_MAX = '1;
  localparam logic [WIDTH-1:0] COUNT_ONE = COUNT_MAX >> (WIDTH - 1);

  logic [WIDTH-1:0] count_next;
  logic             count_update;

  always_comb begin
    if (count_incr && count_clear) begin
      count_next = COUNT_ONE;
    end else if (count_incr) begin
      // Saturates rather than wrapping: a full counter means "at least this many".
      count_next = (count_value == COUNT_MAX) ? COUNT_MAX : count_value + COUNT_ONE;
    end else begin
      count_next = '0;
    end
  end

  assign count_update = count_incr | count_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_value <= '0;
    end else if (count_update) begin
      count_value <= count_next;
    end
  end

endmodule
