// opah_readout_writer: the ring's write side: write pointer, pre-trigger history, write combining
// into two-sample RAM words, and the free-space checks the window tracker decides with. Every
// check uses the register state at the start of the clock, so it holds for the sample in s1.
module opah_readout_writer #(
    parameter  int  DATA_W      = opah_readout_pkg::DATA_W_DEFAULT,
    parameter  int  BUF_SAMPLES = opah_readout_pkg::BUF_SAMPLES_DEFAULT,
    parameter  int  PRE_MAX     = opah_readout_pkg::PRE_MAX_DEFAULT,
    parameter  type slot_t      = opah_readout_pkg::slot_t,
    localparam int  PRE_W       = opah_readout_pkg::value_w(PRE_MAX),
    localparam int  ADDR_W      = $clog2(BUF_SAMPLES),
    localparam int  WORD_ADDR_W = ADDR_W - 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  slot_t                         input_all_slot_s1,
    input  logic                          input_all_flush_s1,
    input  logic        [      PRE_W-1:0] settings_all_pre,
    input  logic        [     ADDR_W-1:0] settings_writer_space_limit,
    // oldest unread event: the one on the stream, else the descriptor FIFO's head
    input  logic                          seq_writer_protect_valid,
    input  logic        [     ADDR_W-1:0] seq_writer_protect_start,
    input  logic                          fifo_empty,
    input  logic        [     ADDR_W-1:0] fifo_writer_head_start,
    // RAM write port, written at the edge that ends the clock
    output logic                          writer_ram_wr_en,
    output logic        [WORD_ADDR_W-1:0] writer_ram_wr_addr,
    output logic        [   2*DATA_W-1:0] writer_ram_wr_data,
    // bypass for the sequencer: the sample not yet in the RAM
    output logic        [     ADDR_W-1:0] writer_seq_wr_ptr,
    output logic signed [     DATA_W-1:0] writer_seq_comb_data,
    // to the window tracker, for the sample in s1
    output logic                          writer_window_write_s1,
    output logic                          writer_window_space_ok_s1,
    output logic                          writer_window_fills_ring_s1,
    output logic        [     ADDR_W-1:0] writer_window_pre_start,
    output logic        [      PRE_W-1:0] writer_window_pre_len
);

  if (BUF_SAMPLES < 4 || (BUF_SAMPLES & (BUF_SAMPLES - 1)) != 0) begin : g_buf_check
    $error("opah_readout_writer: BUF_SAMPLES must be a power of two, at least 4");
  end

  localparam logic [ADDR_W-1:0] USED_FULL = ADDR_W'(BUF_SAMPLES - 1);
  localparam logic [ADDR_W-1:0] USED_ONE_LEFT = ADDR_W'(BUF_SAMPLES - 2);

  // The write pointer with one lap bit above the ring address. Every unread event has at least
  // one sample written, so the samples from its start to the write pointer number 1 to
  // BUF_SAMPLES; that count minus one fits the ring address modulo BUF_SAMPLES, so the checks
  // below need no lap bit: BUF_SAMPLES - 1 is a full ring. The lap bit tells a full ring from an
  // empty one to the checkers and proofs.
  logic [  ADDR_W:0] writer_wr_ptr_q;
  logic              unused_writer_lap;
  logic [ADDR_W-1:0] protect_used_m1;
  logic [ADDR_W-1:0] head_used_m1;
  logic              protect_space_ok;
  logic              head_space_ok;
  logic              protect_full;
  logic              head_full;
  logic              protect_one_left;
  logic              head_one_left;
  logic              writer_ring_full;
  logic              writer_sample_write;
  logic              writer_sample_lost;
  logic              writer_pre_saturated;

  // The oldest unread event bounds the free space. The open event never does: it is the newest
  // and at most MAX_EVENT <= BUF_SAMPLES / 2 samples long, so on its own it never fills the ring.
  // Both candidates are compared in parallel and only the one-bit results are selected.
  assign protect_used_m1 = writer_seq_wr_ptr + ~seq_writer_protect_start;
  assign head_used_m1 = writer_seq_wr_ptr + ~fifo_writer_head_start;
  assign protect_space_ok = (protect_used_m1 <= settings_writer_space_limit);
  assign head_space_ok = (head_used_m1 <= settings_writer_space_limit);
  assign protect_full = (protect_used_m1 == USED_FULL);
  assign head_full = (head_used_m1 == USED_FULL);
  assign protect_one_left = (protect_used_m1 == USED_ONE_LEFT);
  assign head_one_left = (head_used_m1 == USED_ONE_LEFT);

  always_comb begin
    if (seq_writer_protect_valid) begin
      writer_window_space_ok_s1   = protect_space_ok;
      writer_ring_full            = protect_full;
      writer_window_fills_ring_s1 = protect_one_left;
    end else if (!fifo_empty) begin
      writer_window_space_ok_s1   = head_space_ok;
      writer_ring_full            = head_full;
      writer_window_fills_ring_s1 = head_one_left;
    end else begin
      writer_window_space_ok_s1   = 1'b1;
      writer_ring_full            = 1'b0;
      writer_window_fills_ring_s1 = 1'b0;
    end
  end

  // The writer stores samples; triggers and stamps are the window tracker's.
  logic unused_writer_slot_bits;
  assign unused_writer_slot_bits = ^{input_all_slot_s1.trig, input_all_slot_s1.stamp};

  // A sample in a full ring is lost; it is never written over an unread event.
  assign writer_sample_write = input_all_slot_s1.valid & ~writer_ring_full;
  assign writer_sample_lost = input_all_slot_s1.valid & writer_ring_full;
  assign writer_window_write_s1 = writer_sample_write;

  // One RAM write per two samples: the even sample waits in the combining register and goes in
  // with the odd one, the even sample in the low half.
  assign writer_ram_wr_en = writer_sample_write & writer_seq_wr_ptr[0];
  assign writer_ram_wr_addr = writer_seq_wr_ptr[ADDR_W-1:1];
  assign writer_ram_wr_data = {input_all_slot_s1.data, writer_seq_comb_data};

  // A flush never moves the write pointer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_wr_ptr_q <= '0;
    end else if (writer_sample_write) begin
      writer_wr_ptr_q <= writer_wr_ptr_q + (ADDR_W + 1)'(1);
    end
  end

  assign writer_seq_wr_ptr = writer_wr_ptr_q[ADDR_W-1:0];
  assign unused_writer_lap = writer_wr_ptr_q[ADDR_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_seq_comb_data <= '0;
    end else if (writer_sample_write && !writer_seq_wr_ptr[0]) begin
      writer_seq_comb_data <= input_all_slot_s1.data;
    end
  end

  // History, kept as min(PRE, samples written since the last reset, flush or lost sample) and the
  // ring address that far back, so a trigger's window start needs no subtraction. PRE changes only
  // at a capture, which comes with a reset or flush that restarts the history.
  assign writer_pre_saturated = (writer_window_pre_len >= settings_all_pre);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_window_pre_len   <= '0;
      writer_window_pre_start <= '0;
    end else if (input_all_flush_s1 || writer_sample_lost) begin
      writer_window_pre_len   <= '0;
      writer_window_pre_start <= writer_seq_wr_ptr;
    end else if (writer_sample_write && writer_pre_saturated) begin
      writer_window_pre_start <= writer_window_pre_start + ADDR_W'(1);
    end else if (writer_sample_write) begin
      writer_window_pre_len <= writer_window_pre_len + PRE_W'(1);
    end
  end

endmodule
