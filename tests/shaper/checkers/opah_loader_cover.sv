// opah_loader_cover: the test plan's wrong-count classes of a commit, one cover property each, from
// the pins and the bit counter. Bound to every opah_coef_loader by opah_plan_cover_binds.sv.
module opah_loader_cover #(
    parameter  int COEF_W     = 27,
    parameter  int SECTIONS   = 3,
    localparam int FRAME_BITS = SECTIONS * 5 * COEF_W,
    localparam int COUNT_W    = $clog2(FRAME_BITS + 2)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               coef_load,
    input logic               coef_commit,
    input logic               coef_busy,
    input logic [COUNT_W-1:0] bit_count_q,
    input logic               frame_bad_q
);

  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(FRAME_BITS);
  // The counter saturates here, so a count of exactly FRAME_BITS + 1 and more look alike in it.
  localparam logic [COUNT_W-1:0] COUNT_CEILING = COUNT_W'(FRAME_BITS + 1);

  logic shift_accepted;
  logic commit_seen;
  logic count_past_ceiling;
  logic past_ceiling_q;
  int   count_with_this_bit;

  assign shift_accepted = coef_load && !coef_busy;
  assign commit_seen = coef_commit && !coef_busy;
  assign count_with_this_bit = int'(bit_count_q) + (shift_accepted ? 1 : 0);
  // A bit shifted onto the saturated counter: the frame now has at least FRAME_BITS + 2 bits.
  assign count_past_ceiling = past_ceiling_q || (shift_accepted && bit_count_q == COUNT_CEILING);

  // Remembers, until the next commit seen, that the frame went past the counter's ceiling.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_ceiling_q <= 1'b0;
    else if (commit_seen) past_ceiling_q <= 1'b0;
    else if (count_past_ceiling) past_ceiling_q <= 1'b1;
  end

  c_commit_count_zero :
  cover property (@(posedge clk) disable iff (!rst_n) commit_seen && count_with_this_bit == 0);
  c_commit_count_one_short :
  cover property (@(posedge clk) disable iff (!rst_n)
    commit_seen && count_with_this_bit == FRAME_BITS - 1);
  c_commit_count_one_long :
  cover property (@(posedge clk) disable iff (!rst_n)
    commit_seen && !count_past_ceiling &&
        ((bit_count_q == COUNT_FULL && shift_accepted) ||
         (bit_count_q == COUNT_CEILING && !shift_accepted)));
  c_commit_far_too_many :
  cover property (@(posedge clk) disable iff (!rst_n) commit_seen && count_past_ceiling);
  c_commit_marked_bad :
  cover property (@(posedge clk) disable iff (!rst_n)
    commit_seen && count_with_this_bit == FRAME_BITS && frame_bad_q);

endmodule
