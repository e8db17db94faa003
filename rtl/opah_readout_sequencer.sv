// opah_readout_sequencer: streams each descriptor's event as a header, two stamp words and the
// samples two a word. Issue stage (descriptor pop, RAM read or combining-register bypass), data stage
// (alignment, sign extension, padding) and a two-entry output queue whose head drives the pins.
module opah_readout_sequencer #(
    parameter  int  DATA_W      = opah_readout_pkg::DATA_W_DEFAULT,
    parameter  int  BUF_SAMPLES = opah_readout_pkg::BUF_SAMPLES_DEFAULT,
    parameter  int  TIME_W      = opah_readout_pkg::TIME_W_DEFAULT,
    parameter  type desc_t      = opah_readout_pkg::desc_t,
    localparam int  START_W     = $clog2(BUF_SAMPLES),
    localparam int  WORD_ADDR_W = START_W - 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // registered flush: no new event starts in the clock it acts
    input  logic                    input_seq_flush_s1,
    // descriptor FIFO head, first-word fall-through
    input  logic                    fifo_empty,
    input  desc_t                   fifo_head_desc,
    output logic                    seq_fifo_pop,
    // next ring address the writer writes; while it is odd, the combining register holds the
    // even sample before it, not yet in the RAM
    input  logic  [    START_W-1:0] writer_seq_wr_ptr,
    input  logic  [     DATA_W-1:0] writer_seq_comb_data,
    // RAM read port, data the clock after the read
    output logic                    seq_ram_rd_en,
    output logic  [WORD_ADDR_W-1:0] seq_ram_rd_addr,
    input  logic  [   2*DATA_W-1:0] ram_seq_rd_data,
    // start of the oldest event on the stream, protected until its last word is taken
    output logic                    seq_writer_protect_valid,
    output logic  [    START_W-1:0] seq_writer_protect_start,
    // output stream
    output logic  [           31:0] out_data,
    output logic                    out_valid,
    output logic                    out_last,
    input  logic                    out_ready
);

  localparam int LEN_W = opah_readout_pkg::LEN_W;
  localparam int WORD_W = opah_readout_pkg::STREAM_W;
  localparam int HALF_W = WORD_W / 2;

  if ((BUF_SAMPLES < 4) || ((BUF_SAMPLES & (BUF_SAMPLES - 1)) != 0)) begin : g_buf_check
    $error("opah_readout_sequencer: BUF_SAMPLES must be a power of two, at least 4");
  end
  if ((DATA_W < 2) || (DATA_W > HALF_W)) begin : g_data_check
    $error("opah_readout_sequencer: DATA_W must be 2 to 16");
  end
  if ((TIME_W <= WORD_W) || (TIME_W > 2 * WORD_W)) begin : g_time_check
    $error("opah_readout_sequencer: TIME_W must be 33 to 64");
  end

  // The word the issue stage sends next.
  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_STAMP_HIGH,
    SEQ_STAMP_LOW,
    SEQ_SAMPLES
  } seq_state_e;

  seq_state_e                   seq_state_q;
  seq_state_e                   seq_state_next;

  // Event being issued, from its header pop until its last word is issued.
  logic       [     TIME_W-1:0] event_stamp_q;
  logic       [WORD_ADDR_W-1:0] event_read_word_q;
  logic       [      LEN_W-1:0] event_words_left_q;
  logic                         event_odd_start_q;
  logic                         event_odd_length_q;
  // Ring address after the event's last sample E.
  logic       [    START_W-1:0] event_end_next_q;

  // Oldest event on the stream and, while its last word waits in the queue, the next one.
  logic                         protect_valid_q;
  logic       [    START_W-1:0] protect_start_q;
  logic                         pending_valid_q;
  logic       [    START_W-1:0] pending_start_q;
  logic                         protect_valid_next;
  logic       [    START_W-1:0] protect_start_next;
  logic                         pending_valid_next;
  logic       [    START_W-1:0] pending_start_next;

  // Data stage: the word issued in the previous clock.
  logic                         issue_valid_s1;
  logic                         issue_sample_s1;
  logic                         issue_last_s1;
  logic       [     WORD_W-1:0] issue_word_s1;
  logic                         read_present_s1;
  logic                         read_bypass_s1;
  logic                         read_odd_align_s1;
  logic                         read_pad_high_s1;
  logic       [     DATA_W-1:0] bypass_sample_s1;
  // Upper sample of the previous RAM word: the first half of an odd-aligned stream word.
  logic       [     DATA_W-1:0] held_high_q;

  // Output queue: head on the pins, one entry behind it.
  logic                         queue_tail_valid_q;
  logic       [     WORD_W-1:0] queue_tail_data_q;
  logic                         queue_tail_last_q;

  logic                         queue_take;
  logic                         event_release;
  logic       [            1:0] words_committed;
  logic                         issue_allowed;
  logic                         issue;
  logic                         issue_header;
  logic                         issue_prepared;
  logic                         issue_sample;
  logic                         sample_last;
  logic                         sample_pad_high;
  logic                         sample_read;
  logic                         read_ahead;
  logic                         read_word;
  logic                         read_bypass;
  logic       [     WORD_W-1:0] prepared_word;
  logic       [      LEN_W-1:0] head_words;
  logic       [    START_W-1:0] head_length_ring;

  logic       [     DATA_W-1:0] source_low;
  logic       [     DATA_W-1:0] source_high;
  logic       [     DATA_W-1:0] stream_first;
  logic       [     DATA_W-1:0] stream_second;
  logic       [     HALF_W-1:0] stream_first_ext;
  logic       [     HALF_W-1:0] stream_second_ext;
  logic       [     WORD_W-1:0] sample_word;
  logic                         enqueue_valid;
  logic       [     WORD_W-1:0] enqueue_data;
  logic                         enqueue_last;
  logic                         head_free;
  logic                         head_load;
  logic                         enqueue_to_tail;

  // ---------------------------------------------------------------------------------------------
  // Issue rule: a word issued now enters the queue two edges later. Words in the queue plus the
  // one in the data stage, less the one taken now, may be at most one, so the queue never overfills
  // and, with out_ready high, one word issues every clock.
  assign queue_take = out_valid & out_ready;
  assign event_release = queue_take & out_last;
  assign words_committed = 2'(out_valid) + 2'(queue_tail_valid_q) + 2'(issue_valid_s1);
  assign issue_allowed = (words_committed <= 2'd1) | ((words_committed == 2'd2) & queue_take);

  // A header waits for a descriptor; a flush in this clock discards the FIFO, so none starts.
  always_comb begin
    issue_header = 1'b0;
    issue_prepared = 1'b0;
    issue_sample = 1'b0;
    read_ahead = 1'b0;
    seq_state_next = seq_state_q;
    unique case (seq_state_q)
      SEQ_IDLE: begin
        issue_header   = issue_allowed & ~fifo_empty & ~input_seq_flush_s1;
        issue_prepared = issue_header;
        if (issue_header) begin
          seq_state_next = SEQ_STAMP_HIGH;
        end
      end
      SEQ_STAMP_HIGH: begin
        issue_prepared = issue_allowed;
        if (issue_allowed) begin
          seq_state_next = SEQ_STAMP_LOW;
        end
      end
      SEQ_STAMP_LOW: begin
        issue_prepared = issue_allowed;
        // An odd start takes its first sample from the upper half of the first word: read it now.
        read_ahead = issue_allowed & event_odd_start_q;
        if (issue_allowed) begin
          seq_state_next = SEQ_SAMPLES;
        end
      end
      SEQ_SAMPLES: begin
        issue_sample = issue_allowed;
        if (issue_allowed && sample_last) begin
          seq_state_next = SEQ_IDLE;
        end
      end
    endcase
  end

  assign issue = issue_prepared | issue_sample;
  assign seq_fifo_pop = issue_header;

  // The last word of an odd length has no second sample; with an odd start its first sample is
  // already held, so that word needs no read.
  assign sample_last = (event_words_left_q <= LEN_W'(1));
  assign sample_pad_high = sample_last & event_odd_length_q;
  assign sample_read = ~(event_odd_start_q & sample_pad_high);

  // The last sample E may still wait in the writer's combining register (E even, W = E + 1), and
  // the RAM may be writing its word in this clock: take E from the register and leave the RAM
  // unread. The test is on the word holding E only: with the ring full and an odd start, the
  // read-ahead word has the writer's word address but is in the RAM.
  assign read_word = read_ahead | (issue_sample & sample_read);
  assign read_bypass = issue_sample & sample_last & event_end_next_q[0] &
      (writer_seq_wr_ptr == event_end_next_q);
  assign seq_ram_rd_en = read_word & ~read_bypass;
  assign seq_ram_rd_addr = event_read_word_q;

  // Header and stamp words are built in the issue stage; sample words in the data stage.
  always_comb begin
    prepared_word = '0;
    unique case (seq_state_q)
      SEQ_IDLE: begin
        prepared_word[opah_readout_pkg::HDR_MARKER_LSB+:opah_readout_pkg::HDR_MARKER_W] =
            opah_readout_pkg::HDR_MARKER;
        prepared_word[opah_readout_pkg::HDR_TRUNCATED_BIT] = fifo_head_desc.truncated;
        prepared_word[opah_readout_pkg::HDR_SHORT_BIT] = fifo_head_desc.short_history;
        prepared_word[opah_readout_pkg::HDR_TRIG_COUNT_LSB+:opah_readout_pkg::TRIG_COUNT_W] =
            fifo_head_desc.trig_count;
        prepared_word[opah_readout_pkg::HDR_LENGTH_LSB+:LEN_W] = fifo_head_desc.length;
      end
      SEQ_STAMP_HIGH: begin
        prepared_word = WORD_W'(event_stamp_q >> WORD_W);
      end
      SEQ_STAMP_LOW: begin
        prepared_word = event_stamp_q[WORD_W-1:0];
      end
      SEQ_SAMPLES: begin
        // sample words are formed in the data stage
        prepared_word = '0;
      end
    endcase
  end

  // The length modulo the ring, to step from S to E + 1.
  if (START_W <= LEN_W) begin : g_length_cut
    assign head_length_ring = fifo_head_desc.length[START_W-1:0];
  end else begin : g_length_extend
    assign head_length_ring = {{(START_W - LEN_W) {1'b0}}, fifo_head_desc.length};
  end

  // Stream words of samples: ceil(L / 2).
  assign head_words = LEN_W'(({1'b0, fifo_head_desc.length} + (LEN_W + 1)'(1)) >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q <= SEQ_IDLE;
    end else begin
      seq_state_q <= seq_state_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_stamp_q      <= '0;
      event_odd_start_q  <= 1'b0;
      event_odd_length_q <= 1'b0;
      event_end_next_q   <= '0;
    end else if (issue_header) begin
      event_stamp_q      <= fifo_head_desc.stamp;
      event_odd_start_q  <= fifo_head_desc.start[0];
      event_odd_length_q <= fifo_head_desc.length[0];
      event_end_next_q   <= fifo_head_desc.start + head_length_ring;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_read_word_q <= '0;
    end else if (issue_header) begin
      event_read_word_q <= fifo_head_desc.start[START_W-1:1];
    end else if (read_word) begin
      // The ring wraps with the word address's width.
      event_read_word_q <= event_read_word_q + WORD_ADDR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_words_left_q <= '0;
    end else if (issue_header) begin
      event_words_left_q <= head_words;
    end else if (issue_sample) begin
      event_words_left_q <= event_words_left_q - LEN_W'(1);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Protection: an event is protected from its header pop until its last word is taken; the
  // release shows in the next clock. A header popped while the previous event's last word is still
  // in the queue waits as pending behind it.
  always_comb begin
    protect_valid_next = protect_valid_q;
    protect_start_next = protect_start_q;
    pending_valid_next = pending_valid_q;
    pending_start_next = pending_start_q;
    if (event_release) begin
      protect_valid_next = pending_valid_q;
      protect_start_next = pending_start_q;
      pending_valid_next = 1'b0;
    end
    if (issue_header) begin
      if (protect_valid_next) begin
        pending_valid_next = 1'b1;
        pending_start_next = fifo_head_desc.start;
      end else begin
        protect_valid_next = 1'b1;
        protect_start_next = fifo_head_desc.start;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      protect_valid_q <= 1'b0;
      protect_start_q <= '0;
      pending_valid_q <= 1'b0;
      pending_start_q <= '0;
    end else if (event_release || issue_header) begin
      protect_valid_q <= protect_valid_next;
      protect_start_q <= protect_start_next;
      pending_valid_q <= pending_valid_next;
      pending_start_q <= pending_start_next;
    end
  end

  assign seq_writer_protect_valid = protect_valid_q;
  assign seq_writer_protect_start = protect_start_q;

  // ---------------------------------------------------------------------------------------------
  // Data stage registers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_s1  <= 1'b0;
      read_present_s1 <= 1'b0;
    end else begin
      issue_valid_s1  <= issue;
      read_present_s1 <= read_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_sample_s1   <= 1'b0;
      issue_last_s1     <= 1'b0;
      read_bypass_s1    <= 1'b0;
      read_odd_align_s1 <= 1'b0;
      read_pad_high_s1  <= 1'b0;
    end else if (issue) begin
      issue_sample_s1   <= issue_sample;
      issue_last_s1     <= issue_sample & sample_last;
      read_bypass_s1    <= read_bypass;
      read_odd_align_s1 <= event_odd_start_q;
      read_pad_high_s1  <= sample_pad_high;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_word_s1 <= '0;
    end else if (issue_prepared) begin
      issue_word_s1 <= prepared_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_sample_s1 <= '0;
    end else if (read_bypass) begin
      bypass_sample_s1 <= writer_seq_comb_data;
    end
  end

  // Of a bypassed word only the lower half, sample E, belongs to the event.
  assign source_low  = read_bypass_s1 ? bypass_sample_s1 : ram_seq_rd_data[DATA_W-1:0];
  assign source_high = ram_seq_rd_data[2*DATA_W-1:DATA_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_high_q <= '0;
    end else if (read_present_s1 && !read_bypass_s1) begin
      held_high_q <= source_high;
    end
  end

  // Even start: both samples from this word. Odd start: the held upper half of the previous word,
  // then the lower half of this one.
  assign stream_first  = read_odd_align_s1 ? held_high_q : source_low;
  assign stream_second = read_odd_align_s1 ? source_low : source_high;
  if (DATA_W < HALF_W) begin : g_sign_extend
    assign stream_first_ext  = {{(HALF_W - DATA_W) {stream_first[DATA_W-1]}}, stream_first};
    assign stream_second_ext = {{(HALF_W - DATA_W) {stream_second[DATA_W-1]}}, stream_second};
  end else begin : g_full_width
    assign stream_first_ext  = stream_first;
    assign stream_second_ext = stream_second;
  end
  assign sample_word = {read_pad_high_s1 ? HALF_W'(0) : stream_second_ext, stream_first_ext};

  assign enqueue_valid = issue_valid_s1;
  assign enqueue_data = issue_sample_s1 ? sample_word : issue_word_s1;
  assign enqueue_last = issue_last_s1;

  // ---------------------------------------------------------------------------------------------
  // Output queue. The head moves up when it is empty or taken; a word that cannot go to the head
  // waits in the tail. Every pin is a register, so out_ready reaches none of them in the same clock.
  assign head_free = ~out_valid | queue_take;
  assign head_load = head_free & (queue_tail_valid_q | enqueue_valid);
  assign enqueue_to_tail = enqueue_valid & ~(head_free & ~queue_tail_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (head_free) begin
      out_valid <= queue_tail_valid_q | enqueue_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_data <= '0;
      out_last <= 1'b0;
    end else if (head_load) begin
      out_data <= queue_tail_valid_q ? queue_tail_data_q : enqueue_data;
      out_last <= queue_tail_valid_q ? queue_tail_last_q : enqueue_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_tail_valid_q <= 1'b0;
    end else begin
      queue_tail_valid_q <= enqueue_to_tail | (queue_tail_valid_q & ~head_free);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_tail_data_q <= '0;
      queue_tail_last_q <= 1'b0;
    end else if (enqueue_to_tail) begin
      queue_tail_data_q <= enqueue_data;
      queue_tail_last_q <= enqueue_last;
    end
  end

endmodule
