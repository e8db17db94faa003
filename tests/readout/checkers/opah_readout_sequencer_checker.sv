// opah_readout_sequencer_checker: concurrent SVA on the sequencer, bound to every instance: the issue
// rule and the output queue's occupancy (never more than two), what issues when (a header only when
// idle, with a descriptor and no flush; an event's words in consecutive allowed cycles), at most two
// events on the stream and the protected start the writer sees. Also the test plan's cover points of
// the read side.
module opah_readout_sequencer_checker #(
    parameter  int  BUF_SAMPLES = opah_readout_pkg::BUF_SAMPLES_DEFAULT,
    parameter  type desc_t      = opah_readout_pkg::desc_t,
    localparam int  START_W     = $clog2(BUF_SAMPLES)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                input_seq_flush_s1,
    input logic                fifo_empty,
    input desc_t               fifo_head_desc,
    input logic                seq_fifo_pop,
    input logic                seq_writer_protect_valid,
    input logic  [START_W-1:0] seq_writer_protect_start,
    input logic                out_valid,
    input logic                out_last,
    input logic                out_ready,
    // internal nets
    input logic                issue,
    input logic                queue_tail_valid_q,
    input logic                read_bypass
);

  localparam int HEADER_WORDS = 3;
  localparam int LEN_W = opah_readout_pkg::LEN_W;
  localparam int WORDS_W = LEN_W + 1;

  // Flops start from random values: the cover counts start after two edges in reset.
  bit [1:0] reset_edges_seen;
  bit       checks_on;
  initial reset_edges_seen = '0;
  always @(posedge clk) if (!rst_n) reset_edges_seen <= {reset_edges_seen[0], 1'b1};
  assign checks_on = reset_edges_seen[1];

  // The queue as the specification counts it: occ(c+1) = occ(c) - take(c) + iss(c-1).
  logic               take;
  logic               issued_prev_q;
  logic [        2:0] occupancy_q;
  logic [        2:0] occupancy_next;
  logic [        2:0] committed;
  logic               issue_allowed;
  // Words of the event being issued still to issue after this clock's, from its header.
  logic [WORDS_W-1:0] words_left_q;
  logic               busy;
  logic               last_issue;
  logic               last_issued_prev_q;
  logic [WORDS_W-1:0] head_words;
  // Events on the stream (header issued, last word not taken), oldest first, with their starts.
  logic [        1:0] stream_count_q;
  logic [START_W-1:0] stream_start_q     [2];
  logic               release_now;

  assign take = out_valid && out_ready;
  assign occupancy_next = occupancy_q - 3'(take) + 3'(issued_prev_q);
  assign committed = occupancy_q + 3'(issued_prev_q) - 3'(take);
  assign issue_allowed = committed <= 3'd1;
  assign busy = words_left_q != '0;
  assign last_issue = issue && words_left_q == WORDS_W'(1);
  assign head_words = WORDS_W'(HEADER_WORDS) +
      WORDS_W'(({1'b0, fifo_head_desc.length} + 1'b1) >> 1);
  assign release_now = take && out_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_prev_q      <= 1'b0;
      occupancy_q        <= '0;
      words_left_q       <= '0;
      last_issued_prev_q <= 1'b0;
      stream_count_q     <= '0;
      stream_start_q[0]  <= '0;
      stream_start_q[1]  <= '0;
    end else begin
      automatic logic [1:0] count = stream_count_q;
      automatic logic [START_W-1:0] starts[2] = stream_start_q;
      issued_prev_q      <= issue;
      occupancy_q        <= occupancy_next;
      last_issued_prev_q <= last_issue;
      if (seq_fifo_pop) begin
        words_left_q <= head_words - 1'b1;
      end else if (issue && busy) begin
        words_left_q <= words_left_q - 1'b1;
      end
      if (release_now && count != '0) begin
        starts[0] = starts[1];
        count     = count - 1'b1;
      end
      if (seq_fifo_pop && count != 2'd2) begin
        starts[count[0]] = fifo_head_desc.start;
        count            = count + 1'b1;
      end
      stream_count_q <= count;
      stream_start_q <= starts;
    end
  end

  // The queue never holds more than two words, and out_valid says it is not empty.
  a_queue_at_most_two :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_q <= 3'd2)
  else $error("sequencer checker: output queue at %0d words", occupancy_q);

  a_queue_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid == (occupancy_q != '0) && queue_tail_valid_q == (occupancy_q == 3'd2))
  else
    $error(
        "sequencer checker: out_valid %b, second entry %b, occupancy %0d",
        out_valid,
        queue_tail_valid_q,
        occupancy_q
    );

  // Issue rule: a word issues only when occ + iss(c-1) - take <= 1; when allowed, a busy sequencer
  // issues its event's next word, an idle one the FIFO head's header unless a flush acts.
  a_issue_rule :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> issue_allowed)
  else $error("sequencer checker: issue with %0d words committed", committed);

  a_issue_busy :
  assert property (@(posedge clk) disable iff (!rst_n) issue_allowed && busy |-> issue)
  else $error("sequencer checker: an allowed cycle of a busy sequencer without an issue");

  a_issue_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy |-> seq_fifo_pop == (issue_allowed && !fifo_empty && !input_seq_flush_s1))
  else $error("sequencer checker: idle, header issue %b against the issue rule", seq_fifo_pop);

  a_issue_only_busy_or_header :
  assert property (@(posedge clk) disable iff (!rst_n) issue && !busy |-> seq_fifo_pop)
  else $error("sequencer checker: an idle sequencer issued a word that is not a header");

  a_pop_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_fifo_pop |-> !busy && issue)
  else $error("sequencer checker: a header issued while an event was being issued");

  // At most two events are on the stream; the older one's start is the writer's protected start.
  a_stream_at_most_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(seq_fifo_pop && stream_count_q == 2'd2 && !release_now))
  else $error("sequencer checker: a third event on the stream");

  a_protect_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_writer_protect_valid == (stream_count_q != '0) &&
      (stream_count_q == '0 || seq_writer_protect_start == stream_start_q[0]))
  else
    $error(
        "sequencer checker: protected %b at %0d, %0d events on the stream",
        seq_writer_protect_valid,
        seq_writer_protect_start,
        stream_count_q
    );

  // ---------------------------------------------------------------------------------------------
  // Cover points of the test plan.
  typedef enum int {
    COVER_START_EVEN_LENGTH_EVEN,
    COVER_START_EVEN_LENGTH_ODD,
    COVER_START_ODD_LENGTH_EVEN,
    COVER_START_ODD_LENGTH_ODD,
    COVER_BYPASS_READ,
    COVER_HEADER_AFTER_LAST_ISSUE,
    COVER_QUEUE_FULL,
    COVER_RELEASE_WITH_SECOND,
    COVER_COUNT
  } cover_point_e;

  logic [COVER_COUNT-1:0] cover_now;
  assign cover_now[COVER_START_EVEN_LENGTH_EVEN] = seq_fifo_pop && !fifo_head_desc.start[0]
      && !fifo_head_desc.length[0];
  assign cover_now[COVER_START_EVEN_LENGTH_ODD] = seq_fifo_pop && !fifo_head_desc.start[0]
      && fifo_head_desc.length[0];
  assign cover_now[COVER_START_ODD_LENGTH_EVEN] = seq_fifo_pop && fifo_head_desc.start[0]
      && !fifo_head_desc.length[0];
  assign cover_now[COVER_START_ODD_LENGTH_ODD] = seq_fifo_pop && fifo_head_desc.start[0]
      && fifo_head_desc.length[0];
  assign cover_now[COVER_BYPASS_READ] = read_bypass;
  assign cover_now[COVER_HEADER_AFTER_LAST_ISSUE] = seq_fifo_pop && last_issued_prev_q;
  assign cover_now[COVER_QUEUE_FULL] = occupancy_q == 3'd2;
  assign cover_now[COVER_RELEASE_WITH_SECOND] = release_now && stream_count_q == 2'd2;

  int unsigned cover_hits[COVER_COUNT];
  initial cover_hits = '{default: 0};
  always @(posedge clk) begin
    if (checks_on && rst_n) begin
      for (int point = 0; point < COVER_COUNT; point++) begin
        if (cover_now[point]) cover_hits[point] <= cover_hits[point] + 1;
      end
    end
  end

  c_start_even_length_even :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_START_EVEN_LENGTH_EVEN]);
  c_start_even_length_odd :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_START_EVEN_LENGTH_ODD]);
  c_start_odd_length_even :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_START_ODD_LENGTH_EVEN]);
  c_start_odd_length_odd :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_START_ODD_LENGTH_ODD]);
  c_bypass_read :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_BYPASS_READ]);
  c_header_after_last_issue :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_HEADER_AFTER_LAST_ISSUE]);
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_QUEUE_FULL]);
  c_release_with_second :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_RELEASE_WITH_SECOND]);

  final begin
    cover_point_e point;
    point = point.first();
    for (int index = 0; index < COVER_COUNT; index++) begin
      $display("COVER opah_readout_sequencer_checker %s %0d", point.name(), cover_hits[index]);
      point = point.next();
    end
  end

endmodule
