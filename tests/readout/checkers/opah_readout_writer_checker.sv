// opah_readout_writer_checker: concurrent SVA on the ring's write side, bound into opah_readout so
// that it sees the writer, the window tracker, the descriptor FIFO and the stream. It keeps every
// unread event's start as a sample index since reset (the open event, the FIFO's events, the at most
// two on the stream) and checks, with the specification's used = W - a of the oldest unread event,
// that the write pointer never enters an unread event and that the RAM is written on odd samples.
module opah_readout_writer_checker #(
    parameter  int BUF_SAMPLES = opah_readout_pkg::BUF_SAMPLES_DEFAULT,
    parameter  int PRE_MAX     = opah_readout_pkg::PRE_MAX_DEFAULT,
    parameter  int DESC_DEPTH  = opah_readout_pkg::DESC_DEPTH_DEFAULT,
    localparam int ADDR_W      = $clog2(BUF_SAMPLES),
    localparam int PRE_W       = opah_readout_pkg::value_w(PRE_MAX)
) (
    input logic              clk,
    input logic              rst_n,
    // writer
    input logic [  ADDR_W:0] wr_ptr_q,
    input logic              slot_valid_s1,
    input logic              write_s1,
    input logic              flush_s1,
    input logic              ram_wr_en,
    input logic [ADDR_W-2:0] ram_wr_addr,
    input logic [ PRE_W-1:0] setting_pre,
    // window tracker: an event opens with its start, closes into the FIFO
    input logic              window_opening,
    input logic [ADDR_W-1:0] open_start,
    input logic              push,
    input logic [ADDR_W-1:0] push_start,
    // descriptor FIFO and stream
    input logic              pop,
    input logic              fifo_empty,
    input logic [ADDR_W-1:0] head_start,
    input logic              out_valid,
    input logic              out_ready,
    input logic              out_last
);

  // Sample indices since reset: wide enough for any bench run.
  localparam int INDEX_W = 40;
  localparam logic [INDEX_W-1:0] BUF_SIZE = INDEX_W'(BUF_SAMPLES);
  localparam int STREAM_MAX = 2;

  // W as an index, counted from the writes alone.
  logic        [INDEX_W-1:0] write_index_q;
  // The open event (unread from the clock after it opens), the FIFO's events oldest first, and the
  // events whose header has issued, oldest first, until their last word is taken.
  logic                      open_valid_q;
  logic        [INDEX_W-1:0] open_start_q;
  logic        [INDEX_W-1:0] fifo_start_q   [DESC_DEPTH];
  int unsigned               fifo_count_q;
  logic        [INDEX_W-1:0] stream_start_q [STREAM_MAX];
  int unsigned               stream_count_q;

  logic                      release_now;
  logic        [ ADDR_W-1:0] pre_offset;
  logic        [INDEX_W-1:0] opening_start;
  logic        [INDEX_W-1:0] closing_start;
  logic                      unread_any;
  logic        [INDEX_W-1:0] oldest_start;
  logic        [INDEX_W-1:0] used;
  logic                      bookkeeping_ok;

  assign release_now = out_valid && out_ready && out_last;
  // The opening event's start lies at most PRE_MAX samples behind W, so its ring address tells
  // its index.
  assign pre_offset = wr_ptr_q[ADDR_W-1:0] - open_start;
  assign opening_start = write_index_q - INDEX_W'(pre_offset);
  assign closing_start = window_opening ? opening_start : open_start_q;

  // The oldest unread event: on the stream, else the FIFO head, else the open event.
  always_comb begin
    unread_any   = 1'b1;
    oldest_start = '0;
    if (stream_count_q != 0) begin
      oldest_start = stream_start_q[0];
    end else if (fifo_count_q != 0) begin
      oldest_start = fifo_start_q[0];
    end else if (open_valid_q) begin
      oldest_start = open_start_q;
    end else begin
      unread_any = 1'b0;
    end
  end
  assign used = unread_any ? write_index_q - oldest_start : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q  <= '0;
      open_valid_q   <= 1'b0;
      open_start_q   <= '0;
      fifo_count_q   <= 0;
      stream_count_q <= 0;
      bookkeeping_ok <= 1'b1;
      for (int entry = 0; entry < DESC_DEPTH; entry++) fifo_start_q[entry] <= '0;
      for (int entry = 0; entry < STREAM_MAX; entry++) stream_start_q[entry] <= '0;
    end else begin
      automatic int unsigned fifo_count = fifo_count_q;
      automatic int unsigned stream_count = stream_count_q;
      automatic logic [INDEX_W-1:0] fifo_start[DESC_DEPTH] = fifo_start_q;
      automatic logic [INDEX_W-1:0] stream_start[STREAM_MAX] = stream_start_q;
      if (write_s1) write_index_q <= write_index_q + 1'b1;
      // Release of the oldest event on the stream, then the header issue of the FIFO head.
      if (release_now) begin
        if (stream_count == 0) bookkeeping_ok <= 1'b0;
        else begin
          for (int entry = 0; entry < STREAM_MAX - 1; entry++) begin
            stream_start[entry] = stream_start[entry+1];
          end
          stream_count--;
        end
      end
      if (pop) begin
        if (fifo_count == 0 || stream_count == STREAM_MAX) bookkeeping_ok <= 1'b0;
        else begin
          stream_start[stream_count] = fifo_start[0];
          stream_count++;
          for (int entry = 0; entry < DESC_DEPTH - 1; entry++) begin
            fifo_start[entry] = fifo_start[entry+1];
          end
          fifo_count--;
        end
      end
      if (flush_s1) begin
        fifo_count = 0;
        open_valid_q <= 1'b0;
      end else if (push) begin
        if (fifo_count == DESC_DEPTH) bookkeeping_ok <= 1'b0;
        else begin
          fifo_start[fifo_count] = closing_start;
          fifo_count++;
        end
        open_valid_q <= 1'b0;
      end else if (window_opening) begin
        open_valid_q <= 1'b1;
        open_start_q <= opening_start;
      end
      fifo_count_q   <= fifo_count;
      stream_count_q <= stream_count;
      fifo_start_q   <= fifo_start;
      stream_start_q <= stream_start;
    end
  end

  // The write pointer never enters an unread event: used <= BUF_SAMPLES, and a sample is written
  // only with free space (BUF_SAMPLES - used) of at least one.
  a_wp_never_enters_unread :
  assert property (@(posedge clk) disable iff (!rst_n) used <= BUF_SIZE)
  else $error("writer checker: used %0d exceeds BUF_SAMPLES", used);

  a_no_write_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) write_s1 |-> used < BUF_SIZE)
  else $error("writer checker: a sample written with free space 0 (used %0d)", used);

  // A valid sample is lost only to a full ring.
  a_lost_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid_s1 && !write_s1 |-> used == BUF_SIZE)
  else $error("writer checker: a sample lost with free space %0d", BUF_SIZE - used);

  // A write is a valid sample in s1; a flush discards its clock's sample.
  a_write_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) write_s1 |-> slot_valid_s1 && !flush_s1)
  else $error("writer checker: a write without a valid, unflushed sample");

  // W counts the writes and nothing else: a flush never moves it.
  a_wp_counts_writes :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ptr_q == write_index_q[ADDR_W:0])
  else $error("writer checker: write pointer %0d, %0d samples written", wr_ptr_q, write_index_q);

  // One RAM write per two samples, with the odd sample, at the word of W.
  a_ram_write_on_odd :
  assert property (@(posedge clk) disable iff (!rst_n) ram_wr_en == (write_s1 && wr_ptr_q[0]))
  else
    $error(
        "writer checker: RAM write %b with sample write %b at W %0d", ram_wr_en, write_s1, wr_ptr_q
    );

  a_ram_write_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_wr_en |-> ram_wr_addr == wr_ptr_q[ADDR_W-1:1])
  else $error("writer checker: RAM word %0d written for W %0d", ram_wr_addr, wr_ptr_q);

  // An event opens on a written sample with at most PRE samples of history before it.
  a_open_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_opening |-> write_s1 && pre_offset <= ADDR_W'(setting_pre))
  else
    $error("writer checker: event opened %0d samples behind W, PRE %0d", pre_offset, setting_pre);

  // The starts the checker follows are the ones the FIFO holds and the window pushes.
  a_push_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> push_start == closing_start[ADDR_W-1:0] && (window_opening || open_valid_q))
  else
    $error(
        "writer checker: pushed start %0d, the open event starts at %0d",
        push_start,
        closing_start[ADDR_W-1:0]
    );

  a_head_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fifo_empty |-> fifo_count_q != 0 && head_start == fifo_start_q[0][ADDR_W-1:0])
  else
    $error(
        "writer checker: FIFO head start %0d, expected %0d", head_start, fifo_start_q[0][ADDR_W-1:0]
    );

  a_bookkeeping :
  assert property (@(posedge clk) disable iff (!rst_n)
      bookkeeping_ok && (fifo_empty == (fifo_count_q == 0)))
  else $error("writer checker: a pop, push or release the event bookkeeping cannot follow");

endmodule
