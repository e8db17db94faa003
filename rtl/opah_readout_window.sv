// opah_readout_window: the window tracker. Accepts or drops a trigger, opens the event, extends it
// on later triggers in its post part up to MAX_EVENT, closes it at its last sample or when the
// ring fills, and pushes its descriptor into the descriptor FIFO at the close. It relies on its
// neighbours: the input stage empties the slot of a flush clock, and the writer's space check
// fails whenever the sample is lost to a full ring.
module opah_readout_window #(
    parameter  int  BUF_SAMPLES = opah_readout_pkg::BUF_SAMPLES_DEFAULT,
    parameter  int  PRE_MAX     = opah_readout_pkg::PRE_MAX_DEFAULT,
    parameter  int  POST_MAX    = opah_readout_pkg::POST_MAX_DEFAULT,
    parameter  int  MAX_EVENT   = opah_readout_pkg::MAX_EVENT_DEFAULT,
    parameter  int  TIME_W      = opah_readout_pkg::TIME_W_DEFAULT,
    parameter  type slot_t      = opah_readout_pkg::slot_t,
    parameter  type desc_t      = opah_readout_pkg::desc_t,
    localparam int  PRE_W       = opah_readout_pkg::value_w(PRE_MAX),
    localparam int  POST_W      = opah_readout_pkg::value_w(POST_MAX),
    localparam int  ADDR_W      = $clog2(BUF_SAMPLES),
    localparam int  LEN_W       = opah_readout_pkg::LEN_W,
    localparam int  TRIG_W      = opah_readout_pkg::TRIG_COUNT_W
) (
    input  logic               clk,
    input  logic               rst_n,
    input  slot_t              input_all_slot_s1,
    input  logic               input_all_flush_s1,
    input  logic  [ PRE_W-1:0] settings_all_pre,
    input  logic  [POST_W-1:0] settings_all_post,
    input  logic               writer_window_write_s1,
    input  logic               writer_window_space_ok_s1,
    input  logic               writer_window_fills_ring_s1,
    input  logic  [ADDR_W-1:0] writer_window_pre_start,
    input  logic  [ PRE_W-1:0] writer_window_pre_len,
    input  logic               fifo_full,
    output logic               window_fifo_push_s1,
    output desc_t              window_fifo_desc_s1,
    output logic               window_status_drop_s1
);

  if (MAX_EVENT > (1 << LEN_W) - 1) begin : g_max_event_check
    $error("opah_readout_window: MAX_EVENT must fit the header's length field");
  end
  if (PRE_MAX + 1 + POST_MAX > MAX_EVENT) begin : g_window_check
    $error("opah_readout_window: PRE_MAX + 1 + POST_MAX must not exceed MAX_EVENT");
  end
  if (2 * MAX_EVENT > BUF_SAMPLES) begin : g_ring_check
    $error("opah_readout_window: BUF_SAMPLES must hold two events of MAX_EVENT samples");
  end
  if ($bits(
          window_fifo_desc_s1.start
      ) != ADDR_W || $bits(
          window_fifo_desc_s1.stamp
      ) != TIME_W) begin : g_desc_check
    $error("opah_readout_window: desc_t start or stamp width does not match the parameters");
  end

  localparam logic [LEN_W-1:0] ROOM_AFTER_FIRST = LEN_W'(MAX_EVENT - 1);
  localparam logic [TRIG_W-1:0] TRIG_COUNT_MAX = opah_readout_pkg::TRIG_COUNT_MAX;

  // The open event. Its samples so far run from start to the last written sample; remain counts
  // the samples still to be written up to its end E, room those allowed up to MAX_EVENT.
  logic              window_open_q;
  logic [ADDR_W-1:0] window_start_q;
  logic [ LEN_W-1:0] window_length_q;
  logic [ LEN_W-1:0] window_room_q;
  logic [POST_W-1:0] window_remain_q;
  logic [TIME_W-1:0] window_stamp_q;
  logic [TRIG_W-1:0] window_trig_count_q;
  logic              window_truncated_q;
  logic              window_short_q;

  logic              window_accept;
  logic              window_opening;
  logic              window_extending;
  logic              window_update;
  logic              window_close;
  logic              window_end_reached;
  logic              window_cut;
  logic [ LEN_W-1:0] window_post_wide;
  logic [ LEN_W-1:0] window_pre_len_wide;
  logic [ADDR_W-1:0] window_start_next;
  logic [ LEN_W-1:0] window_length_next;
  logic [ LEN_W-1:0] window_room_next;
  logic [POST_W-1:0] window_remain_next;
  logic [TIME_W-1:0] window_stamp_next;
  logic [TRIG_W-1:0] window_trig_count_next;
  logic              window_truncated_next;
  logic              window_short_next;

  // The tracker follows triggers and writes; the sample values are the writer's.
  logic              unused_window_slot_bits;
  assign unused_window_slot_bits = ^{input_all_slot_s1.valid, input_all_slot_s1.data};

  // Settings at the length field's width; PRE_MAX or POST_MAX may need all of it.
  if (POST_W < LEN_W) begin : g_post_extend
    assign window_post_wide = {{(LEN_W - POST_W) {1'b0}}, settings_all_post};
  end else begin : g_post_full
    assign window_post_wide = settings_all_post;
  end
  if (PRE_W < LEN_W) begin : g_pre_extend
    assign window_pre_len_wide = {{(LEN_W - PRE_W) {1'b0}}, writer_window_pre_len};
  end else begin : g_pre_full
    assign window_pre_len_wide = writer_window_pre_len;
  end

  // A trigger with no event open is judged from the register state at the start of the clock;
  // a trigger on a sample the full ring could not take has no space either.
  assign window_accept = ~fifo_full & writer_window_space_ok_s1;
  assign window_opening = ~window_open_q & input_all_slot_s1.trig & window_accept;
  assign window_status_drop_s1 = ~window_open_q & input_all_slot_s1.trig & ~window_accept;
  // An open event never meets a full ring (it closes at the write that fills it), so every
  // sample while it is open is written and belongs to it.
  assign window_extending = window_open_q & writer_window_write_s1;
  assign window_update = window_opening | window_extending;

  // A retrigger moves E to n + POST, cut at S + MAX_EVENT - 1: room after this sample is
  // room - 1, so the cut applies when POST >= room.
  assign window_cut = window_extending & input_all_slot_s1.trig &
      (window_post_wide >= window_room_q);

  always_comb begin
    if (window_opening) begin
      window_start_next      = writer_window_pre_start;
      window_length_next     = window_pre_len_wide + LEN_W'(1);
      window_room_next       = ROOM_AFTER_FIRST - window_pre_len_wide;
      window_remain_next     = settings_all_post;
      window_stamp_next      = input_all_slot_s1.stamp;
      window_trig_count_next = TRIG_W'(1);
      window_truncated_next  = 1'b0;
      window_short_next      = (writer_window_pre_len < settings_all_pre);
      window_end_reached     = (settings_all_post == '0);
    end else begin
      window_start_next = window_start_q;
      window_length_next = window_length_q + LEN_W'(1);
      window_room_next = window_room_q - LEN_W'(1);
      window_stamp_next = window_stamp_q;
      window_short_next = window_short_q;
      window_truncated_next = window_truncated_q | window_cut;
      if (input_all_slot_s1.trig) begin
        window_remain_next = window_cut ? window_room_next[POST_W-1:0] : settings_all_post;
        window_trig_count_next = (window_trig_count_q == TRIG_COUNT_MAX) ?
            TRIG_COUNT_MAX : window_trig_count_q + TRIG_W'(1);
        window_end_reached = window_cut ? (window_room_q == LEN_W'(1)) : (settings_all_post == '0);
      end else begin
        window_remain_next     = window_remain_q - POST_W'(1);
        window_trig_count_next = window_trig_count_q;
        window_end_reached     = (window_remain_q == POST_W'(1));
      end
    end
  end

  // The write that fills the ring ends the event early: that sample is its last, and it is
  // truncated unless it was the planned end anyway.
  assign window_close = window_end_reached | writer_window_fills_ring_s1;
  assign window_fifo_push_s1 = window_update & window_close;

  always_comb begin
    window_fifo_desc_s1               = '0;
    window_fifo_desc_s1.start         = window_start_next;
    window_fifo_desc_s1.length        = window_length_next;
    window_fifo_desc_s1.stamp         = window_stamp_next;
    window_fifo_desc_s1.trig_count    = window_trig_count_next;
    window_fifo_desc_s1.truncated     = window_truncated_next | ~window_end_reached;
    window_fifo_desc_s1.short_history = window_short_next;
  end

  // A flush discards the open event; it is counted neither as stored nor as dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open_q <= 1'b0;
    end else if (input_all_flush_s1) begin
      window_open_q <= 1'b0;
    end else if (window_update) begin
      window_open_q <= ~window_close;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_start_q      <= '0;
      window_length_q     <= '0;
      window_room_q       <= '0;
      window_remain_q     <= '0;
      window_stamp_q      <= '0;
      window_trig_count_q <= '0;
      window_truncated_q  <= 1'b0;
      window_short_q      <= 1'b0;
    end else if (window_update) begin
      window_start_q      <= window_start_next;
      window_length_q     <= window_length_next;
      window_room_q       <= window_room_next;
      window_remain_q     <= window_remain_next;
      window_stamp_q      <= window_stamp_next;
      window_trig_count_q <= window_trig_count_next;
      window_truncated_q  <= window_truncated_next;
      window_short_q      <= window_short_next;
    end
  end

endmodule
