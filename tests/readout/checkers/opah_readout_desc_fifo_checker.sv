// opah_readout_desc_fifo_checker: concurrent SVA on the descriptor FIFO, bound to every instance:
// no push when full, no pop when empty, the count in range and following the pushes, pops and
// flushes, a flush empties it, and the head is the oldest descriptor pushed and not yet popped.
module opah_readout_desc_fifo_checker #(
    parameter  int  DESC_DEPTH = opah_readout_pkg::DESC_DEPTH_DEFAULT,
    parameter  type desc_t     = opah_readout_pkg::desc_t,
    localparam int  PTR_W      = (DESC_DEPTH > 1) ? $clog2(DESC_DEPTH) : 1,
    localparam int  COUNT_W    = PTR_W + 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                flush,
    input logic                push,
    input desc_t               push_desc,
    input logic                pop,
    input desc_t               head_desc,
    input logic                empty,
    input logic                full,
    input logic  [COUNT_W-1:0] count
);

  localparam logic [COUNT_W-1:0] DEPTH = COUNT_W'(DESC_DEPTH);

  // The descriptors pushed and not yet popped, oldest first, as the requests say; a refused request
  // (which the properties below forbid) changes nothing.
  desc_t               shadow_q       [DESC_DEPTH];
  logic  [COUNT_W-1:0] shadow_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count_q <= '0;
      for (int entry = 0; entry < DESC_DEPTH; entry++) shadow_q[entry] <= '0;
    end else if (flush) begin
      shadow_count_q <= '0;
    end else begin
      automatic desc_t entries[DESC_DEPTH] = shadow_q;
      automatic logic [COUNT_W-1:0] entry_count = shadow_count_q;
      if (pop && entry_count != '0) begin
        for (int entry = 0; entry < DESC_DEPTH - 1; entry++) entries[entry] = entries[entry+1];
        entry_count = entry_count - 1'b1;
      end
      if (push && shadow_count_q != DEPTH) begin
        entries[entry_count[PTR_W-1:0]] = push_desc;
        entry_count = entry_count + 1'b1;
      end
      shadow_q <= entries;
      shadow_count_q <= entry_count;
    end
  end

  // The FIFO never overflows: the window tracker pushes only into a FIFO with room.
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("descriptor FIFO checker: push into a full FIFO");

  // The FIFO never underflows: the sequencer pops only a FIFO that holds a descriptor.
  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("descriptor FIFO checker: pop from an empty FIFO");

  a_fifo_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      count <= DEPTH && empty == (count == '0) && full == (count == DEPTH))
  else $error("descriptor FIFO checker: count %0d, empty %b, full %b", count, empty, full);

  // The count is the pushes less the pops since the last reset or flush.
  a_fifo_count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) count == shadow_count_q)
  else
    $error(
        "descriptor FIFO checker: count %0d, %0d descriptors pushed and not popped",
        count,
        shadow_count_q
    );

  a_fifo_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> empty)
  else $error("descriptor FIFO checker: not empty after a flush");

  // First in, first out: the head is the oldest descriptor in the FIFO.
  a_fifo_head_order :
  assert property (@(posedge clk) disable iff (!rst_n) !empty |-> head_desc == shadow_q[0])
  else $error("descriptor FIFO checker: the head is not the oldest descriptor");

  c_fifo_push_and_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop);

  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) full);

endmodule
