// opah_readout_desc_fifo: first-word fall-through FIFO of closed-event descriptors.
// A register array: the head is a read mux on the array, so an entry pushed at an edge is the head
// in the next cycle. A push when full or a pop when empty is refused; flush empties the FIFO and
// wins over a push or pop in its clock.
module opah_readout_desc_fifo #(
    parameter  int  DESC_DEPTH = opah_readout_pkg::DESC_DEPTH_DEFAULT,
    parameter  type desc_t     = opah_readout_pkg::desc_t,
    localparam int  PTR_W      = (DESC_DEPTH > 1) ? $clog2(DESC_DEPTH) : 1,
    localparam int  COUNT_W    = PTR_W + 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                flush,
    input  logic                push,
    input  desc_t               push_desc,
    input  logic                pop,
    output desc_t               head_desc,
    output logic                empty,
    output logic                full,
    output logic  [COUNT_W-1:0] count
);

  if ((DESC_DEPTH < 2) || ((DESC_DEPTH & (DESC_DEPTH - 1)) != 0)) begin : g_depth_check
    $error("opah_readout_desc_fifo: DESC_DEPTH must be a power of two, at least 2");
  end

  // Pointers carry one wrap bit above the entry index, so a full FIFO and an empty one differ.
  logic  [PTR_W:0] write_ptr_q;
  logic  [PTR_W:0] read_ptr_q;
  desc_t           entries_q    [DESC_DEPTH];

  logic            push_take;
  logic            pop_take;
  logic  [PTR_W:0] ptr_distance;

  assign ptr_distance = write_ptr_q - read_ptr_q;
  assign count = ptr_distance;
  assign empty = (write_ptr_q == read_ptr_q);
  assign full = (ptr_distance == (PTR_W + 1)'(DESC_DEPTH));
  assign head_desc = entries_q[read_ptr_q[PTR_W-1:0]];

  // A refused request changes nothing; the flush discards whatever arrives in its clock.
  assign push_take = push & ~full & ~flush;
  assign pop_take = pop & ~empty & ~flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (flush) begin
      write_ptr_q <= '0;
    end else if (push_take) begin
      write_ptr_q <= write_ptr_q + (PTR_W + 1)'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q <= '0;
    end else if (flush) begin
      read_ptr_q <= '0;
    end else if (pop_take) begin
      read_ptr_q <= read_ptr_q + (PTR_W + 1)'(1);
    end
  end

  // The slot behind the tail takes push_desc in every clock the FIFO is not full; a push only
  // advances the pointer over it. So the late push reaches one pointer, not every entry's enable,
  // and the slot is invisible until then: the head means something only when the FIFO is not empty.
  for (genvar entry = 0; entry < DESC_DEPTH; entry++) begin : g_entry
    logic entry_write;

    assign entry_write = ~full & (write_ptr_q[PTR_W-1:0] == PTR_W'(entry));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entries_q[entry] <= '0;
      end else if (entry_write) begin
        entries_q[entry] <= push_desc;
      end
    end
  end

endmodule
