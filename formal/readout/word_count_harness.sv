// word_count_harness: formal harness on opah_readout, pins only: every event read has exactly the
// words its header announces. A counter of the words taken since the header: the first word after
// reset and after each last word is a header (marker, zero field, 1 <= L <= MAX_EVENT), and
// out_last is high on word 3 + ceil(L/2) - 1 of the event and on no other.
module word_count_harness #(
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

  localparam int LEN_W = opah_readout_pkg::LEN_W;
  localparam int HEADER_WORDS = 3;
  // Word index within an event: up to 3 + 1024 at LEN_W 11.
  localparam int INDEX_W = LEN_W + 1;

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

  // Reset: the harness's counter restarts whenever rst_n is low (the block's flops clear at once),
  // so an event cut by a reset is forgotten and the next word must be a header. The first step is
  // forced into reset; the design's flops start unconstrained.
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  logic [INDEX_W-1:0] word_index_q;
  logic [INDEX_W-1:0] event_words_q;
  logic [INDEX_W-1:0] event_words_now;
  logic [  LEN_W-1:0] header_length;
  logic               header_on_pins;
  logic               last_expected;
  logic               word_taken;

  assign word_taken = out_valid && out_ready;
  assign header_on_pins = out_valid && (word_index_q == '0);
  assign header_length = out_data[LEN_W-1:0];
  // 3 + ceil(L/2) from the header on the pins, held for the rest of the event.
  assign event_words_now = header_on_pins ?
      INDEX_W'(HEADER_WORDS) + (({1'b0, header_length} + (LEN_W + 1)'(1)) >> 1) :
      event_words_q;
  assign last_expected = (word_index_q + INDEX_W'(1)) == event_words_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_index_q  <= '0;
      event_words_q <= '0;
    end else if (word_taken) begin
      word_index_q  <= last_expected ? '0 : word_index_q + INDEX_W'(1);
      event_words_q <= event_words_now;
    end
  end

  always_comb begin
    if (rst_n && out_valid) begin
      // Exactly 3 + ceil(L/2) words: out_last on the last of them, on no other.
      a_event_word_count : assert (out_last == last_expected);
    end
    if (rst_n && header_on_pins) begin
      // What the counter takes for a header is one, with a length the block can send.
      a_header_marker : assert (out_data[31:28] == opah_readout_pkg::HDR_MARKER);
      a_header_zero : assert (out_data[17:11] == '0);
      a_header_length : assert (header_length >= LEN_W'(1) && header_length <= LEN_W'(MAX_EVENT));
    end
  end

  // Lemmas, proven with the properties, that make them inductive for k-induction. They
  // read the block's state by name. The words in flight (the queue's head and second entry, then
  // the word in the sequencer's data stage) continue the event on the pins: each one's distance
  // to its event's last word follows from the one before (a header after a last word, with its
  // own length), out_last and the last flags mark distance 0, and the words the sequencer has
  // still to issue are exactly the rest of the newest event. Lengths stay within 1 .. MAX_EVENT
  // from the window tracker through the FIFO.
  if (LEMMAS) begin : g_lemmas
    localparam int SEQ_IDLE = 0;
    localparam int SEQ_STAMP_HIGH = 1;
    localparam int SEQ_STAMP_LOW = 2;
    localparam int SEQ_SAMPLES = 3;
    localparam int PTR_W = $clog2(DESC_DEPTH);
    localparam int FIFO_COUNT_W = $clog2(DESC_DEPTH + 1);
    localparam int PRE_W = opah_readout_pkg::value_w(PRE_MAX);
    localparam int POST_W = opah_readout_pkg::value_w(POST_MAX);

    function automatic logic [INDEX_W-1:0] words_of(input logic [LEN_W-1:0] length);
      return INDEX_W'(HEADER_WORDS) + (({1'b0, length} + (LEN_W + 1)'(1)) >> 1);
    endfunction

    function automatic logic header_ok(input logic [31:0] word);
      return word[31:28] == opah_readout_pkg::HDR_MARKER && word[17:11] == '0 &&
          word[LEN_W-1:0] >= LEN_W'(1) && word[LEN_W-1:0] <= LEN_W'(MAX_EVENT);
    endfunction

    logic [        2:0] slot_valid;
    logic [        2:0] slot_last;
    logic [        2:0] slot_sample;
    logic [       31:0] slot_word     [3];
    logic [        2:0] slot_ok;
    logic [INDEX_W-1:0] slot_distance [3];
    logic               next_header;
    logic [INDEX_W-1:0] next_distance;
    logic [INDEX_W-1:0] to_issue;
    logic [        1:0] seq_state;
    logic [  LEN_W-1:0] words_left;

    assign seq_state = u_dut.u_sequencer.seq_state_q;
    assign words_left = u_dut.u_sequencer.event_words_left_q;
    assign slot_valid = {
      u_dut.u_sequencer.issue_valid_s1, u_dut.u_sequencer.queue_tail_valid_q, out_valid
    };
    assign slot_last = {
      u_dut.u_sequencer.issue_last_s1, u_dut.u_sequencer.queue_tail_last_q, out_last
    };
    assign slot_sample = {u_dut.u_sequencer.issue_sample_s1, 2'b00};
    assign slot_word[0] = out_data;
    assign slot_word[1] = u_dut.u_sequencer.queue_tail_data_q;
    assign slot_word[2] = u_dut.u_sequencer.issue_word_s1;

    // Words still to issue for the event being issued.
    always_comb begin
      unique case (seq_state)
        2'(SEQ_IDLE): to_issue = '0;
        2'(SEQ_STAMP_HIGH): to_issue = INDEX_W'(2) + INDEX_W'(words_left);
        2'(SEQ_STAMP_LOW): to_issue = INDEX_W'(1) + INDEX_W'(words_left);
        2'(SEQ_SAMPLES): to_issue = INDEX_W'(words_left);
      endcase
    end

    always_comb begin
      next_header   = (word_index_q == '0);
      next_distance = event_words_q - word_index_q - INDEX_W'(1);
      for (int slot = 0; slot < 3; slot++) begin
        slot_distance[slot] = next_header ? words_of(slot_word[slot][LEN_W-1:0]) - INDEX_W'(1) :
            next_distance;
        slot_ok[slot] = (slot_last[slot] == (slot_distance[slot] == '0)) &&
            (!next_header || (header_ok(slot_word[slot]) && !slot_sample[slot]));
        if (slot_valid[slot]) begin
          next_header   = (slot_distance[slot] == '0);
          next_distance = slot_distance[slot] - INDEX_W'(1);
        end
      end
    end

    always_comb begin
      // Reset: the synchronizer's second flop is set only behind its first; while the block is in
      // reset no word has been taken since rst_n was low.
      l_sync : assert (!u_dut.u_reset_sync.rst_sync_n || u_dut.u_reset_sync.reset_sync_meta_q);
      if (!u_dut.reset_all_rst_n) begin
        l_reset : assert (word_index_q == '0);
      end
      if (rst_n && u_dut.reset_all_rst_n) begin
        // The queue: the second entry only behind a head, at most two words committed.
        l_queue :
        assert ((!slot_valid[1] || slot_valid[0]) &&
                          (3'(slot_valid[0]) + 3'(slot_valid[1]) + 3'(slot_valid[2]) <= 3'd2));
        // The event on the pins, once its header is taken.
        if (word_index_q != '0) begin
          l_index :
          assert (event_words_q >= INDEX_W'(HEADER_WORDS + 1) && event_words_q <= words_of(
              LEN_W'(MAX_EVENT)
          ) && word_index_q < event_words_q);
        end
        l_slot0 : assert (!slot_valid[0] || slot_ok[0]);
        l_slot1 : assert (!slot_valid[1] || slot_ok[1]);
        l_slot2 : assert (!slot_valid[2] || slot_ok[2]);
        l_to_issue :
        assert (next_header ? seq_state == 2'(SEQ_IDLE) :
            (seq_state != 2'(SEQ_IDLE) && words_left != '0 &&
             to_issue == next_distance + INDEX_W'(1)));
        // Lengths on the write side: the captured settings within their range, the open event
        // within MAX_EVENT, and every descriptor in the FIFO of 1 .. MAX_EVENT samples.
        if (u_dut.u_settings.settings_first_q) begin
          l_first_slot :
          assert (!u_dut.u_settings.settings_init_s1 &&
                                 !u_dut.u_input_stage.in_input_valid_s1 &&
                                 !u_dut.u_input_stage.in_input_trig_s1 &&
                                 !u_dut.input_all_flush_s1);
        end
        if (u_dut.u_settings.settings_first_q || u_dut.u_settings.settings_init_s1) begin
          l_first :
          assert (u_dut.writer_window_pre_len == '0 && !u_dut.u_window.window_open_q &&
                            u_dut.fifo_count == '0);
        end
        l_settings :
        assert (u_dut.u_settings.settings_pre_q <= PRE_W'(PRE_MAX) &&
            u_dut.u_settings.settings_post_q <= POST_W'(POST_MAX) &&
            u_dut.writer_window_pre_len <= u_dut.u_settings.settings_pre_q);
        if (u_dut.u_window.window_open_q) begin
          l_open :
          assert (u_dut.u_window.window_length_q != '0 &&
                           u_dut.u_window.window_length_q < LEN_W'(MAX_EVENT) &&
                           u_dut.u_window.window_room_q ==
                           LEN_W'(MAX_EVENT) - u_dut.u_window.window_length_q &&
                           u_dut.u_window.window_remain_q != '0 &&
                           LEN_W'(u_dut.u_window.window_remain_q) <= u_dut.u_window.window_room_q);
        end
        l_fifo_count : assert (u_dut.fifo_count <= FIFO_COUNT_W'(DESC_DEPTH));
      end
    end

    for (genvar entry = 0; entry < DESC_DEPTH; entry++) begin : g_fifo_entry
      // the design's array slot that holds this entry
      logic [PTR_W-1:0] slot;
      assign slot = u_dut.u_desc_fifo.read_ptr_q[PTR_W-1:0] + PTR_W'(entry);

      always_comb begin
        if (rst_n && u_dut.reset_all_rst_n && FIFO_COUNT_W'(entry) < u_dut.fifo_count) begin
          l_fifo_length :
          assert (u_dut.u_desc_fifo.entries_q[slot].length >= LEN_W'(1) &&
                                  u_dut.u_desc_fifo.entries_q[slot].length <= LEN_W'(MAX_EVENT));
        end
      end
    end
  end

  // Reachability (cover task): events of an odd and of an even length taken whole, the longest
  // event, a header right after a last word taken, a last word held on the pins, and a reset
  // with an event part-read.
  logic [  LEN_W-1:0] event_length_q;
  logic [  LEN_W-1:0] event_length_now;
  logic               last_taken_d1_q = 1'b0;
  logic [INDEX_W-1:0] word_index_d1_q = '0;

  assign event_length_now = header_on_pins ? header_length : event_length_q;

  always_ff @(posedge clk) begin
    if (word_taken) begin
      event_length_q <= event_length_now;
    end
    last_taken_d1_q <= rst_n && word_taken && out_last;
    word_index_d1_q <= word_index_q;
  end

  always_comb begin
    if (rst_n) begin
      c_odd_length_taken : cover (word_taken && out_last && event_length_now[0]);
      c_even_length_taken : cover (word_taken && out_last && !event_length_now[0]);
      c_longest_taken : cover (word_taken && out_last && event_length_now == LEN_W'(MAX_EVENT));
      c_back_to_back : cover (header_on_pins && last_taken_d1_q);
      c_last_held : cover (out_valid && out_last && !out_ready);
    end
    c_reset_part_read : cover (!rst_n && word_index_d1_q != '0);
  end

endmodule
