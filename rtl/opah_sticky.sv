// opah_sticky: bank of sticky status flags, set by one-clock event pulses, cleared by a host pulse.
// A set at the same edge as a clear wins, so an event is never lost to a racing clear.
module opah_sticky #(
    parameter int WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] sticky_set,
    input  logic             sticky_clear,
    output logic [WIDTH-1:0] sticky_flags
);

  logic [WIDTH-1:0] sticky_flags_next;
  logic             sticky_update;

  // Per bit: the clear drops the flag, and a set in the same clock raises it again.
  assign sticky_flags_next = (sticky_flags & ~{WIDTH{sticky_clear}}) | sticky_set;
  assign sticky_update = sticky_clear | (|sticky_set);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky_flags <= '0;
    end else if (sticky_update) begin
      sticky_flags <= sticky_flags_next;
    end
  end

endmodule
