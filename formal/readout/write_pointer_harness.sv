// write_pointer_harness: formal harness on opah_readout: the write pointer never enters an unread
// event. The harness keeps its own record of every unread event (start from its own history and
// PRE, samples written while open, FIFO order, at most two on the stream, release on the pins) and
// its own W and free space, and checks every sample write and every RAM write against it.
module write_pointer_harness #(
    parameter  int DATA_W      = 2,
    parameter  int BUF_SAMPLES = 8,
    parameter  int PRE_MAX     = 1,
    parameter  int POST_MAX    = 2,
    parameter  int MAX_EVENT   = 4,
    parameter  int DESC_DEPTH  = 2,
    parameter  int COUNT_W     = 1,
    parameter  int TIME_W      = 33,
    // the lemmas below, for k-induction; abc pdr needs none
    parameter  bit LEMMAS      = 1'b1,
    localparam int SETTING_W   = opah_readout_pkg::setting_w(MAX_EVENT)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic signed [   DATA_W-1:0] in_data,
    input logic                        in_valid,
    input logic                        in_trig,
    input logic                        flush,
    input logic                        status_clear,
    input logic                        time_clear,
    input logic        [SETTING_W-1:0] window_pre,
    input logic        [SETTING_W-1:0] window_post,
    input logic                        out_ready
);

  localparam int ADDR_W = $clog2(BUF_SAMPLES);
  localparam int PRE_W = opah_readout_pkg::value_w(PRE_MAX);
  localparam int POST_W = opah_readout_pkg::value_w(POST_MAX);
  // Event lengths in the record: one bit above the ring address, so a length of BUF_SAMPLES or
  // more (an event over the whole ring) is seen as such.
  localparam int HLEN_W = ADDR_W + 1;
  localparam int LEN_W = opah_readout_pkg::LEN_W;
  localparam int FIFO_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int PTR_W = $clog2(DESC_DEPTH);
  localparam int STREAM_MAX = 2;
  localparam logic [ADDR_W-1:0] RING_LAST = ADDR_W'(BUF_SAMPLES - 1);
  localparam logic [ADDR_W-1:0] ROOM_LIMIT_BASE = ADDR_W'(BUF_SAMPLES - 2);

  logic [       31:0] out_data;
  logic               out_valid;
  logic               out_last;
  logic               overflow;
  logic               config_error;
  logic               trig_orphan;
  logic [COUNT_W-1:0] events_stored;
  logic [COUNT_W-1:0] events_dropped;

  opah_readout #(
      .DATA_W     (DATA_W),
      .BUF_SAMPLES(BUF_SAMPLES),
      .PRE_MAX    (PRE_MAX),
      .POST_MAX   (POST_MAX),
      .MAX_EVENT  (MAX_EVENT),
      .DESC_DEPTH (DESC_DEPTH),
      .COUNT_W    (COUNT_W),
      .TIME_W     (TIME_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_data       (in_data),
      .in_valid      (in_valid),
      .in_trig       (in_trig),
      .flush         (flush),
      .status_clear  (status_clear),
      .time_clear    (time_clear),
      .window_pre    (window_pre),
      .window_post   (window_post),
      .out_data      (out_data),
      .out_valid     (out_valid),
      .out_ready     (out_ready),
      .out_last      (out_last),
      .overflow      (overflow),
      .config_error  (config_error),
      .trig_orphan   (trig_orphan),
      .events_stored (events_stored),
      .events_dropped(events_dropped)
  );

  // The design's decisions the record follows, read by name: a sample is written, an event opens,
  // closes into the FIFO, its header issues. The record checks each against the specification's
  // rule (write unless full, accept with room); the write pointer, the RAM write port and the
  // pushed descriptor are checked, never followed.
  logic              dut_write;
  logic [  ADDR_W:0] dut_wr_ptr;
  logic              dut_ram_wr_en;
  logic [ADDR_W-2:0] dut_ram_wr_addr;
  logic              dut_opening;
  logic              dut_push;
  logic [ADDR_W-1:0] dut_push_start;
  logic [ LEN_W-1:0] dut_push_length;
  logic              dut_pop;

  assign dut_write = u_dut.writer_window_write_s1;
  assign dut_wr_ptr = u_dut.u_writer.writer_wr_ptr_q;
  assign dut_ram_wr_en = u_dut.writer_ram_wr_en;
  assign dut_ram_wr_addr = u_dut.writer_ram_wr_addr;
  assign dut_opening = u_dut.u_window.window_opening;
  assign dut_push = u_dut.window_fifo_push_s1;
  assign dut_push_start = u_dut.window_fifo_desc_s1.start;
  assign dut_push_length = u_dut.window_fifo_desc_s1.length;
  assign dut_pop = u_dut.seq_fifo_pop;

  // ---------------------------------------------------------------------------------------------
  // Reset, as the specification times it: the block's flops leave reset at the second edge with
  // rst_n high. Harness flops with this reset start from their reset values in the first step,
  // which is forced into reset; the design's own flops start unconstrained.
  logic started_q = 1'b0;
  logic sync_meta_q;
  logic run_q;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_q <= 1'b0;
      run_q       <= 1'b0;
    end else begin
      sync_meta_q <= 1'b1;
      run_q       <= sync_meta_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Slot s1 from the pins, and the settings captured from the first pins out of reset and from a
  // flush's pins, clamped.
  logic                 first_q;
  logic                 first_s1_q;
  logic                 valid_s1_q;
  logic                 trig_s1_q;
  logic                 flush_s1_q;
  logic                 release_now;
  logic [SETTING_W-1:0] pre_pins_s1_q;
  logic [SETTING_W-1:0] post_pins_s1_q;
  logic [    PRE_W-1:0] pre_q;
  logic [   POST_W-1:0] post_q;
  logic                 capture_s1;
  logic [    PRE_W-1:0] pre_now;
  logic [   POST_W-1:0] post_now;

  always_ff @(posedge clk or negedge run_q) begin
    if (!run_q) begin
      first_q        <= 1'b1;
      first_s1_q     <= 1'b0;
      valid_s1_q     <= 1'b0;
      trig_s1_q      <= 1'b0;
      flush_s1_q     <= 1'b0;
      pre_pins_s1_q  <= '0;
      post_pins_s1_q <= '0;
    end else begin
      first_q        <= 1'b0;
      first_s1_q     <= first_q;
      valid_s1_q     <= in_valid && !flush;
      trig_s1_q      <= in_valid && !flush && in_trig;
      flush_s1_q     <= flush;
      pre_pins_s1_q  <= window_pre;
      post_pins_s1_q <= window_post;
    end
  end

  assign capture_s1 = first_s1_q || flush_s1_q;
  assign pre_now = !capture_s1 ? pre_q :
      (pre_pins_s1_q > SETTING_W'(PRE_MAX)) ? PRE_W'(PRE_MAX) : pre_pins_s1_q[PRE_W-1:0];
  assign post_now = !capture_s1 ? post_q :
      (post_pins_s1_q > SETTING_W'(POST_MAX)) ? POST_W'(POST_MAX) : post_pins_s1_q[POST_W-1:0];

  always_ff @(posedge clk or negedge run_q) begin
    if (!run_q) begin
      pre_q  <= '0;
      post_q <= '0;
    end else begin
      pre_q  <= pre_now;
      post_q <= post_now;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // The record: W, the history, and every unread event as (start, samples so far). The open event
  // grows by each sample written while it is open; FIFO and stream entries are oldest first.
  logic [        ADDR_W:0] wr_ptr_q;
  logic [       PRE_W-1:0] history_q;
  logic                    open_q;
  logic [      ADDR_W-1:0] open_start_q;
  logic [      HLEN_W-1:0] open_len_q;
  logic [      ADDR_W-1:0] fifo_start_q   [DESC_DEPTH];
  logic [      HLEN_W-1:0] fifo_len_q     [DESC_DEPTH];
  logic [FIFO_COUNT_W-1:0] fifo_count_q;
  logic [      ADDR_W-1:0] stream_start_q [STREAM_MAX];
  logic [      HLEN_W-1:0] stream_len_q   [STREAM_MAX];
  logic [             1:0] stream_count_q;

  logic [      ADDR_W-1:0] wr_addr;
  logic                    unread_any;
  logic [      ADDR_W-1:0] oldest_start;
  logic [      ADDR_W-1:0] used_m1;
  logic                    ring_full;
  logic [      ADDR_W-1:0] room_limit;
  logic                    room;
  logic                    write_rule;
  logic                    accept_rule;
  logic [      ADDR_W-1:0] accept_start;
  logic [       PRE_W-1:0] accept_pre;
  logic                    wr_in_unread;

  assign wr_addr = wr_ptr_q[ADDR_W-1:0];
  assign release_now = out_valid && out_ready && out_last;

  // The oldest unread event: on the stream, else the FIFO head, else the open event.
  always_comb begin
    unread_any   = 1'b1;
    oldest_start = '0;
    if (stream_count_q != '0) begin
      oldest_start = stream_start_q[0];
    end else if (fifo_count_q != '0) begin
      oldest_start = fifo_start_q[0];
    end else if (open_q) begin
      oldest_start = open_start_q;
    end else begin
      unread_any = 1'b0;
    end
  end

  // used = ((W - 1 - a) mod BUF_SAMPLES) + 1 while an event is unread: full at BUF_SAMPLES, room
  // for a window while free = BUF_SAMPLES - used is at least POST + 1.
  assign used_m1 = wr_addr - oldest_start - ADDR_W'(1);
  assign ring_full = unread_any && (used_m1 == RING_LAST);
  assign room_limit = ROOM_LIMIT_BASE - ADDR_W'(post_now);
  assign room = !unread_any || (used_m1 <= room_limit);
  assign write_rule = valid_s1_q && !ring_full;
  assign accept_pre = (history_q < pre_now) ? history_q : pre_now;
  assign accept_start = wr_addr - ADDR_W'(accept_pre);
  assign accept_rule = trig_s1_q && write_rule && !open_q &&
      (fifo_count_q != FIFO_COUNT_W'(DESC_DEPTH)) && room;

  // A ring address lies in an event when its distance from the start is below the event's length.
  function automatic logic in_event(input logic [ADDR_W-1:0] addr, input logic [ADDR_W-1:0] start,
                                    input logic [HLEN_W-1:0] length);
    logic [ADDR_W-1:0] distance;
    distance = addr - start;
    return {1'b0, distance} < length;
  endfunction

  always_comb begin
    wr_in_unread = open_q && in_event(wr_addr, open_start_q, open_len_q);
    for (int entry = 0; entry < DESC_DEPTH; entry++) begin
      if (FIFO_COUNT_W'(entry) < fifo_count_q && in_event(
              wr_addr, fifo_start_q[entry], fifo_len_q[entry]
          )) begin
        wr_in_unread = 1'b1;
      end
    end
    for (int entry = 0; entry < STREAM_MAX; entry++) begin
      if (2'(entry) < stream_count_q && in_event(
              wr_addr, stream_start_q[entry], stream_len_q[entry]
          )) begin
        wr_in_unread = 1'b1;
      end
    end
  end

  // The history: consecutive samples written since reset, a flush or a lost sample, kept up to
  // PRE_MAX (only min(PRE, history) matters).
  always_ff @(posedge clk or negedge run_q) begin
    if (!run_q) begin
      wr_ptr_q  <= '0;
      history_q <= '0;
    end else begin
      if (dut_write) begin
        wr_ptr_q <= wr_ptr_q + (ADDR_W + 1)'(1);
      end
      if (flush_s1_q || (valid_s1_q && !dut_write)) begin
        history_q <= '0;
      end else if (dut_write && history_q != PRE_W'(PRE_MAX)) begin
        history_q <= history_q + PRE_W'(1);
      end
    end
  end

  // Event bookkeeping at each edge: the release of the oldest event on the stream (its last word
  // taken), the header issue of the FIFO head, the flush, then the close and the open.
  always_ff @(posedge clk or negedge run_q) begin
    if (!run_q) begin
      open_q         <= 1'b0;
      open_start_q   <= '0;
      open_len_q     <= '0;
      fifo_count_q   <= '0;
      stream_count_q <= '0;
      for (int entry = 0; entry < DESC_DEPTH; entry++) begin
        fifo_start_q[entry] <= '0;
        fifo_len_q[entry]   <= '0;
      end
      for (int entry = 0; entry < STREAM_MAX; entry++) begin
        stream_start_q[entry] <= '0;
        stream_len_q[entry]   <= '0;
      end
    end else begin
      automatic logic [ADDR_W-1:0] fifo_start[DESC_DEPTH] = fifo_start_q;
      automatic logic [HLEN_W-1:0] fifo_len[DESC_DEPTH] = fifo_len_q;
      automatic logic [FIFO_COUNT_W-1:0] fifo_count = fifo_count_q;
      automatic logic [ADDR_W-1:0] stream_start[STREAM_MAX] = stream_start_q;
      automatic logic [HLEN_W-1:0] stream_len[STREAM_MAX] = stream_len_q;
      automatic logic [1:0] stream_count = stream_count_q;
      automatic logic [ADDR_W-1:0] closing_start = open_start_q;
      automatic logic [HLEN_W-1:0] closing_len = open_len_q + HLEN_W'(1);
      if (release_now && stream_count != '0) begin
        stream_start[0] = stream_start[1];
        stream_len[0]   = stream_len[1];
        stream_count    = stream_count - 2'd1;
      end
      if (dut_pop && fifo_count != '0 && stream_count != 2'(STREAM_MAX)) begin
        stream_start[stream_count[0]] = fifo_start[0];
        stream_len[stream_count[0]]   = fifo_len[0];
        stream_count                  = stream_count + 2'd1;
        for (int entry = 0; entry < DESC_DEPTH - 1; entry++) begin
          fifo_start[entry] = fifo_start[entry+1];
          fifo_len[entry]   = fifo_len[entry+1];
        end
        fifo_count = fifo_count - FIFO_COUNT_W'(1);
      end
      if (dut_opening) begin
        closing_start = accept_start;
        closing_len   = HLEN_W'(accept_pre) + HLEN_W'(1);
      end
      if (flush_s1_q) begin
        fifo_count = '0;
        open_q <= 1'b0;
      end else if (dut_push && (open_q || dut_opening)) begin
        if (fifo_count != FIFO_COUNT_W'(DESC_DEPTH)) begin
          fifo_start[fifo_count[PTR_W-1:0]] = closing_start;
          fifo_len[fifo_count[PTR_W-1:0]]   = closing_len;
          fifo_count                        = fifo_count + FIFO_COUNT_W'(1);
        end
        open_q <= 1'b0;
      end else if (dut_opening || (open_q && dut_write)) begin
        open_q       <= 1'b1;
        open_start_q <= closing_start;
        open_len_q   <= closing_len;
      end
      fifo_start_q   <= fifo_start;
      fifo_len_q     <= fifo_len;
      fifo_count_q   <= fifo_count;
      stream_start_q <= stream_start;
      stream_len_q   <= stream_len;
      stream_count_q <= stream_count;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Properties, from the first cycle the block's flops are out of reset.
  always_comb begin
    if (run_q) begin
      // The write pointer never enters an unread event: the block writes no sample at an address
      // that an unread event holds.
      if (dut_write) begin
        a_wp_never_enters_unread : assert (!wr_in_unread);
      end
      // A valid sample is written exactly when the ring is not full (lost only to a full ring),
      // and W counts the writes and nothing else.
      a_write_unless_full : assert (dut_write == write_rule);
      a_wp_counts_writes : assert (dut_wr_ptr == wr_ptr_q);
      // The RAM is written only with the odd sample of a word: the word {W, W - 1}, W - 1 having
      // been written (and checked) in its turn.
      a_ram_write_word : assert (dut_ram_wr_en == (dut_write && wr_ptr_q[0]));
      if (dut_ram_wr_en) begin
        a_ram_write_addr : assert (dut_ram_wr_addr == wr_addr[ADDR_W-1:1]);
      end
      // An event opens exactly on the specification's accept rule, and the descriptor it closes
      // into is the extent the record protects: its start and every sample written while open.
      a_accept_rule : assert (dut_opening == accept_rule);
      if (dut_push) begin
        a_push_of_open : assert (open_q || dut_opening);
        a_push_start : assert (dut_push_start == (dut_opening ? accept_start : open_start_q));
        a_push_length :
        assert (dut_push_length == LEN_W'(dut_opening ?
            HLEN_W'(accept_pre) + HLEN_W'(1) : open_len_q + HLEN_W'(1)));
        a_push_not_full : assert (fifo_count_q != FIFO_COUNT_W'(DESC_DEPTH));
      end
      // The open event alone never exceeds MAX_EVENT, so it never fills the ring; at most two
      // events are on the stream, and a header issues only with a descriptor in the FIFO.
      if (open_q) begin
        a_open_within_max : assert (open_len_q < HLEN_W'(MAX_EVENT));
      end
      if (dut_pop) begin
        a_pop_not_empty : assert (fifo_count_q != '0);
        a_pop_stream_room : assert (stream_count_q != 2'(STREAM_MAX) || release_now);
      end
    end
  end

  // Reachability of the cases the properties are about (cover task): a write that fills the
  // ring, a sample lost to a full ring with one and with two events on the stream, a full FIFO,
  // the release of the older of two events on the stream, a trigger dropped for space, an event
  // whose pre part reaches into an unread event, a flush with events on the stream and in the
  // FIFO, and W wrapping with an event on the stream.
  logic pre_shared;
  always_comb begin
    pre_shared = 1'b0;
    for (int entry = 0; entry < STREAM_MAX; entry++) begin
      if (2'(entry) < stream_count_q && in_event(
              accept_start, stream_start_q[entry], stream_len_q[entry]
          )) begin
        pre_shared = 1'b1;
      end
    end
    for (int entry = 0; entry < DESC_DEPTH; entry++) begin
      if (FIFO_COUNT_W'(entry) < fifo_count_q && in_event(
              accept_start, fifo_start_q[entry], fifo_len_q[entry]
          )) begin
        pre_shared = 1'b1;
      end
    end
  end

  always_comb begin
    if (run_q) begin
      c_write_fills_ring : cover (dut_write && unread_any && used_m1 == RING_LAST - ADDR_W'(1));
      c_lost_stream : cover (valid_s1_q && ring_full && stream_count_q != '0);
      c_lost_two_on_stream : cover (valid_s1_q && ring_full && stream_count_q == 2'd2);
      c_fifo_full : cover (fifo_count_q == FIFO_COUNT_W'(DESC_DEPTH));
      c_release_with_second : cover (release_now && stream_count_q == 2'd2);
      c_drop_for_space : cover (trig_s1_q && dut_write && !open_q && !room);
      c_pre_shared : cover (dut_opening && pre_shared);
      c_flush_streaming : cover (flush_s1_q && stream_count_q != '0 && fifo_count_q != '0);
      c_wrap : cover (dut_write && wr_ptr_q == '1 && stream_count_q != '0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Lemmas, proven with the properties, that make them inductive (k-induction checks
  // a property only against states that satisfy all assertions for a few steps). They read the
  // block's state by name: the record equals the design's own copy of it, and the events lie in
  // order within [a, W).
  if (LEMMAS) begin : g_lemmas
    localparam int SEQ_IDLE = 0;
    logic [HLEN_W-1:0] used;
    logic [HLEN_W-1:0] pre_part;
    logic [       1:0] lasts_in_flight;
    logic [       1:0] stream_expected;
    logic [       2:0] words_committed;

    assign used = unread_any ? {1'b0, used_m1} + HLEN_W'(1) : '0;
    assign pre_part = HLEN_W'((history_q < pre_q) ? history_q : pre_q);
    assign lasts_in_flight = 2'(u_dut.u_sequencer.out_valid && u_dut.u_sequencer.out_last) +
        2'(u_dut.u_sequencer.queue_tail_valid_q && u_dut.u_sequencer.queue_tail_last_q) +
        2'(u_dut.u_sequencer.issue_valid_s1 && u_dut.u_sequencer.issue_last_s1);
    assign stream_expected = lasts_in_flight + 2'(u_dut.u_sequencer.seq_state_q != SEQ_IDLE);
    assign words_committed = 3'(u_dut.u_sequencer.out_valid) +
        3'(u_dut.u_sequencer.queue_tail_valid_q) + 3'(u_dut.u_sequencer.issue_valid_s1);

    // Offset of an event's start from a, and its end, within the ring's order from a.
    function automatic logic [HLEN_W-1:0] offset(input logic [ADDR_W-1:0] start);
      return {1'b0, start - oldest_start};
    endfunction

    always_comb begin
      // Reset, slot s1 and settings.
      l_sync :
      assert (sync_meta_q == u_dut.u_reset_sync.reset_sync_meta_q &&
                       run_q == u_dut.u_reset_sync.rst_sync_n);
      if (run_q) begin
        l_slot :
        assert (valid_s1_q == u_dut.u_input_stage.in_input_valid_s1 &&
                         trig_s1_q == u_dut.u_input_stage.in_input_trig_s1 &&
                         flush_s1_q == u_dut.input_all_flush_s1 && (!trig_s1_q || valid_s1_q) &&
                         !(flush_s1_q && valid_s1_q));
        l_settings :
        assert (first_q == u_dut.u_settings.settings_first_q &&
                             first_s1_q == u_dut.u_settings.settings_init_s1 &&
                             pre_pins_s1_q == u_dut.u_settings.settings_pre_pins_s1 &&
                             post_pins_s1_q == u_dut.u_settings.settings_post_pins_s1 &&
                             pre_q == u_dut.u_settings.settings_pre_q &&
                             post_q == u_dut.u_settings.settings_post_q &&
                             u_dut.u_settings.settings_writer_space_limit ==
                             ROOM_LIMIT_BASE - ADDR_W'(post_q) && (!first_s1_q || !unread_any) &&
                             pre_q <= PRE_W'(PRE_MAX) && post_q <= POST_W'(POST_MAX) &&
                             history_q <= PRE_W'(PRE_MAX));
        // Out of reset the ring is empty, with no history, until the first sample is in s1.
        if (first_q || first_s1_q) begin
          l_first :
          assert (wr_ptr_q == '0 && history_q == '0 && !unread_any &&
                            !(first_q && (first_s1_q || valid_s1_q || flush_s1_q)));
        end
        // The writer's history as min(PRE, history), and its start that far behind W.
        l_history :
        assert (HLEN_W'(u_dut.writer_window_pre_len) == pre_part &&
                            u_dut.writer_window_pre_start == wr_addr - ADDR_W'(pre_part));
        // The open event: the window tracker's copy, its end E not beyond MAX_EVENT, and no full
        // ring while it is open (it closes at the write that fills the ring).
        l_open : assert (open_q == u_dut.u_window.window_open_q);
        if (open_q) begin
          l_open_state :
          assert (u_dut.u_window.window_start_q == open_start_q &&
                                 u_dut.u_window.window_length_q == LEN_W'(open_len_q) &&
                                 u_dut.u_window.window_room_q ==
                                 LEN_W'(MAX_EVENT) - LEN_W'(open_len_q) &&
                                 u_dut.u_window.window_remain_q != '0 &&
                                 LEN_W'(u_dut.u_window.window_remain_q) <=
                                 u_dut.u_window.window_room_q && open_len_q != '0 &&
                                 fifo_count_q != FIFO_COUNT_W'(DESC_DEPTH) && !ring_full);
          l_open_extent :
          assert (offset(
              open_start_q
          ) + open_len_q == used && offset(
              open_start_q
          ) + pre_part <= used);
        end
        // The FIFO: count and pointers, and each entry against the record, oldest first.
        l_fifo_count :
        assert (fifo_count_q <= FIFO_COUNT_W'(DESC_DEPTH) &&
                               (u_dut.u_desc_fifo.write_ptr_q -
                                             u_dut.u_desc_fifo.read_ptr_q) == fifo_count_q);
        // The stream: the sequencer's protected and pending starts, one event per last word in
        // flight or being issued, and at most two words committed to the queue.
        l_stream :
        assert (stream_count_q <= 2'(STREAM_MAX) &&
                           stream_count_q == 2'(u_dut.u_sequencer.protect_valid_q) +
                           2'(u_dut.u_sequencer.pending_valid_q) &&
                           (!u_dut.u_sequencer.pending_valid_q ||
                            u_dut.u_sequencer.protect_valid_q) &&
                           stream_count_q == stream_expected && words_committed <= 3'd2 &&
                           (!u_dut.u_sequencer.queue_tail_valid_q ||
                            u_dut.u_sequencer.out_valid));
        if (stream_count_q != '0) begin
          l_stream_first : assert (u_dut.u_sequencer.protect_start_q == stream_start_q[0]);
        end
        if (stream_count_q == 2'd2) begin
          l_stream_second : assert (u_dut.u_sequencer.pending_start_q == stream_start_q[1]);
        end
        if (unread_any) begin
          l_used : assert (used <= HLEN_W'(BUF_SAMPLES) && pre_part <= used);
        end
      end
    end

    // Each unread event lies within [a, W), in the order they leave, with a length of 1 to
    // MAX_EVENT; a FIFO entry is the design's entry at the read pointer plus its place.
    for (genvar entry = 0; entry < STREAM_MAX; entry++) begin : g_stream_entry
      always_comb begin
        if (run_q && 2'(entry) < stream_count_q) begin
          l_stream_extent :
          assert (offset(
              stream_start_q[entry]
          ) + stream_len_q[entry] <= used && offset(
              stream_start_q[entry]
          ) + pre_part <= used && stream_len_q[entry] != '0 &&
              stream_len_q[entry] <= HLEN_W'(MAX_EVENT) && (entry == 0 || offset(
              stream_start_q[entry]
          ) >= offset(
              stream_start_q[0]
          )));
          if (2'(entry + 1) == stream_count_q) begin
            l_stream_before_fifo :
            assert (fifo_count_q == '0 || offset(stream_start_q[entry]) <= offset(fifo_start_q[0]));
            l_stream_before_open :
            assert (!open_q || offset(stream_start_q[entry]) <= offset(open_start_q));
          end
        end
      end
    end

    for (genvar entry = 0; entry < DESC_DEPTH; entry++) begin : g_fifo_entry
      localparam int PREVIOUS = (entry > 0) ? entry - 1 : 0;
      // the design's array slot that holds this entry
      logic [PTR_W-1:0] slot;
      assign slot = u_dut.u_desc_fifo.read_ptr_q[PTR_W-1:0] + PTR_W'(entry);

      always_comb begin
        if (run_q && FIFO_COUNT_W'(entry) < fifo_count_q) begin
          l_fifo_extent :
          assert (offset(
              fifo_start_q[entry]
          ) + fifo_len_q[entry] <= used && offset(
              fifo_start_q[entry]
          ) + pre_part <= used && fifo_len_q[entry] != '0 &&
              fifo_len_q[entry] <= HLEN_W'(MAX_EVENT) && (entry == 0 || offset(
              fifo_start_q[entry]
          ) >= offset(
              fifo_start_q[PREVIOUS]
          )) && (!open_q || offset(
              fifo_start_q[entry]
          ) <= offset(
              open_start_q
          )));
          l_fifo_entry :
          assert (
              u_dut.u_desc_fifo.entries_q[slot].start == fifo_start_q[entry] &&
              u_dut.u_desc_fifo.entries_q[slot].length == LEN_W'(fifo_len_q[entry]));
        end
      end
    end
  end

endmodule
