// tb_opah_readout_sequencer: unit bench of the sequencer and its output queue against a reference
// written from the specification (Sequencer and output queue, Reading the ring, Stream format),
// with the ring in an opah_ram_1r1w and a bench model of the writer (write pointer, write
// combining, free space from the oldest unread event) and of the descriptor FIFO. Compared in
// every cycle: out_valid, out_data, out_last (twice, so they cannot follow out_ready), the FIFO
// pop, every RAM read enable and address, and the protected start with its release timing.
module tb_opah_readout_sequencer #(
    parameter int DATA_W      = opah_readout_pkg::DATA_W_DEFAULT,
    parameter int BUF_SAMPLES = opah_readout_pkg::BUF_SAMPLES_DEFAULT,
    parameter int PRE_MAX     = opah_readout_pkg::PRE_MAX_DEFAULT,
    parameter int MAX_EVENT   = opah_readout_pkg::MAX_EVENT_DEFAULT,
    parameter int DESC_DEPTH  = opah_readout_pkg::DESC_DEPTH_DEFAULT,
    parameter int TIME_W      = opah_readout_pkg::TIME_W_DEFAULT,
    parameter int SEED        = 1
);

  import tb_xorshift_pkg::*;
  import tb_verdict_pkg::*;

  localparam int ADDR_W = $clog2(BUF_SAMPLES);
  localparam int WORD_ADDR_W = ADDR_W - 1;
  localparam int RAM_DEPTH = BUF_SAMPLES / 2;
  localparam int RAM_WIDTH = 2 * DATA_W;
  localparam int LEN_W = opah_readout_pkg::LEN_W;
  localparam int TRIG_W = opah_readout_pkg::TRIG_COUNT_W;
  localparam int HEADER_WORDS = 3;
  // The ring size as a 64-bit value, for arithmetic on sample indices.
  localparam longint RING_SAMPLES = longint'(BUF_SAMPLES);
  localparam int HALF_PERIOD = 10;
  localparam int DRIVE_DELAY = 1;
  localparam int SETTLE_DELAY = 1;
  localparam int CHECK_DELAY = 2 * HALF_PERIOD - 2;
  localparam int RANDOM_SEGMENTS = 90;
  localparam longint WATCHDOG_CYCLES = 600000;

  typedef struct packed {
    logic [ADDR_W-1:0] start;
    logic [LEN_W-1:0]  length;
    logic [TIME_W-1:0] stamp;
    logic [TRIG_W-1:0] trig_count;
    logic              truncated;
    logic              short_history;
  } desc_t;

  // An event as the bench knows it: its first sample's index since reset and its descriptor.
  typedef struct {
    longint first;
    int length;
    desc_t desc;
  } event_t;

  typedef struct {
    logic [31:0] data;
    bit last;
  } word_t;

  typedef enum int {
    READY_HIGH,
    READY_RANDOM,
    READY_MOSTLY_HIGH,
    READY_MOSTLY_LOW,
    READY_TOGGLE,
    READY_LONG_LOW
  } ready_mode_e;

  logic                    clk;
  logic                    rst_n;
  logic                    input_seq_flush_s1;
  logic                    fifo_empty;
  desc_t                   fifo_head_desc;
  logic                    seq_fifo_pop;
  logic  [     ADDR_W-1:0] writer_seq_wr_ptr;
  logic  [     DATA_W-1:0] writer_seq_comb_data;
  logic                    seq_ram_rd_en;
  logic  [WORD_ADDR_W-1:0] seq_ram_rd_addr;
  logic  [  RAM_WIDTH-1:0] ram_seq_rd_data;
  logic                    seq_writer_protect_valid;
  logic  [     ADDR_W-1:0] seq_writer_protect_start;
  logic  [           31:0] out_data;
  logic                    out_valid;
  logic                    out_last;
  logic                    out_ready;
  logic                    writer_ram_wr_en;
  logic  [WORD_ADDR_W-1:0] writer_ram_wr_addr;
  logic  [  RAM_WIDTH-1:0] writer_ram_wr_data;

  opah_readout_sequencer #(
      .DATA_W     (DATA_W),
      .BUF_SAMPLES(BUF_SAMPLES),
      .TIME_W     (TIME_W),
      .desc_t     (desc_t)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .input_seq_flush_s1      (input_seq_flush_s1),
      .fifo_empty              (fifo_empty),
      .fifo_head_desc          (fifo_head_desc),
      .seq_fifo_pop            (seq_fifo_pop),
      .writer_seq_wr_ptr       (writer_seq_wr_ptr),
      .writer_seq_comb_data    (writer_seq_comb_data),
      .seq_ram_rd_en           (seq_ram_rd_en),
      .seq_ram_rd_addr         (seq_ram_rd_addr),
      .ram_seq_rd_data         (ram_seq_rd_data),
      .seq_writer_protect_valid(seq_writer_protect_valid),
      .seq_writer_protect_start(seq_writer_protect_start),
      .out_data                (out_data),
      .out_valid               (out_valid),
      .out_last                (out_last),
      .out_ready               (out_ready)
  );

  opah_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_ring_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (writer_ram_wr_en),
      .wr_addr(writer_ram_wr_addr),
      .wr_data(writer_ram_wr_data),
      .rd_en  (seq_ram_rd_en),
      .rd_addr(seq_ram_rd_addr),
      .rd_data(ram_seq_rd_data)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  xorshift32 rng = new(32'h0ddb_a11e ^ SEED);
  bench_verdict verdict = new("tb_opah_readout_sequencer");
  bit trace = $test$plusargs("bench_trace");

  // ---------------------------------------------------------------------------------------------
  // Write side: write pointer W (an index since reset), the combining register, the samples by
  // ring address with the index written there, the open event and the descriptor FIFO.
  longint write_ptr;
  logic signed [DATA_W-1:0] comb_q;
  logic signed [DATA_W-1:0] ring_value[BUF_SAMPLES];
  longint ring_index[BUF_SAMPLES];
  longint history_first;
  longint last_first;
  bit pending_open;
  event_t pending;
  longint pending_last;
  event_t fifo[$];
  bit directed_push;
  event_t directed_event;

  // Reference of the read side: output queue, word in flight, the event being issued, the events
  // on the stream (header issued, last word not taken), the read-ahead of an odd start.
  word_t queue[$];
  logic [31:0] held_data;
  bit held_last;
  bit inflight;
  word_t inflight_word;
  bit busy;
  event_t current;
  int next_word;
  event_t stream[$];
  bit ahead_pending;
  int ahead_addr;
  bit last_issue_prev;

  // Stimulus settings of the random segments.
  ready_mode_e ready_mode;
  bit toggle_ready;
  int valid_permille;
  int trig_permille;
  int flush_period;
  int length_class_max;

  longint cycle_count = 0;
  longint words_taken = 0;
  longint events_read = 0;
  longint events_issued = 0;
  longint parity_count[4] = '{default: 0};
  longint bypass_count = 0;
  longint bypass_collision_count = 0;
  longint back_to_back_count = 0;
  longint queue_full_cycles = 0;
  longint release_second_count = 0;
  longint flush_busy_count = 0;
  longint flush_head_count = 0;
  longint ring_full_ahead_count = 0;
  longint ring_full_cycles = 0;
  longint lost_samples = 0;
  longint ram_reads = 0;
  longint stall_cycles = 0;
  longint reset_count = 0;
  longint reset_busy_count = 0;
  longint long_low_count = 0;

  function automatic void fail(string what);
    verdict.fail(cycle_count, what);
  endfunction

  function automatic int ring_addr(longint index);
    return int'(index % RING_SAMPLES);
  endfunction

  function automatic int word_addr(longint index);
    return ring_addr(index) / 2;
  endfunction

  function automatic int event_words(int length);
    return HEADER_WORDS + (length + 1) / 2;
  endfunction

  // Oldest unread event: the oldest on the stream, else the FIFO's head, else the open event.
  function automatic bit oldest_first(output longint first);
    if (stream.size() > 0) first = stream[0].first;
    else if (fifo.size() > 0) first = fifo[0].first;
    else if (pending_open) first = pending.first;
    else return 1'b0;
    return 1'b1;
  endfunction

  function automatic longint free_space();
    longint first;
    if (!oldest_first(first)) return RING_SAMPLES;
    return RING_SAMPLES - (write_ptr - first);
  endfunction

  function automatic logic [15:0] sample_half(longint index);
    logic signed [15:0] extended;
    if (ring_index[ring_addr(index)] != index)
      fail($sformatf(
           "bench: sample %0d not in the ring (address holds %0d)",
           index,
           ring_index[ring_addr(
               index
           )]
           ));
    extended = 16'(ring_value[ring_addr(index)]);
    return extended;
  endfunction

  // Stream format: header, stamp high, stamp low, then samples two a word.
  function automatic word_t event_word(event_t ev, int index);
    word_t  word;
    longint low_index;
    word.last = index == event_words(ev.length) - 1;
    case (index)
      0:
      word.data = {
        opah_readout_pkg::HDR_MARKER,
        ev.desc.truncated,
        ev.desc.short_history,
        ev.desc.trig_count,
        7'b0,
        ev.desc.length
      };
      1: word.data = 32'(ev.desc.stamp >> 32);
      2: word.data = ev.desc.stamp[31:0];
      default: begin
        low_index = ev.first + 2 * (longint'(index) - longint'(HEADER_WORDS));
        word.data[15:0] = sample_half(low_index);
        word.data[31:16] = (low_index + 1 <= ev.first + longint'(ev.length) - 1) ?
            sample_half(low_index + 1) : 16'h0;
      end
    endcase
    return word;
  endfunction

  task automatic clear_state();
    write_ptr = 0;
    comb_q = DATA_W'(rng.next());
    foreach (ring_index[address]) ring_index[address] = -1;
    history_first = 0;
    last_first = 0;
    pending_open = 1'b0;
    fifo.delete();
    directed_push = 1'b0;
    queue.delete();
    held_data = '0;
    held_last = 1'b0;
    inflight = 1'b0;
    busy = 1'b0;
    next_word = 0;
    stream.delete();
    ahead_pending   = 1'b0;
    last_issue_prev = 1'b0;
  endtask

  function automatic desc_t make_desc(longint first, int length);
    desc_t desc;
    desc.start = ADDR_W'(first);
    desc.length = LEN_W'(length);
    desc.stamp = TIME_W'({rng.next(), rng.next()});
    desc.trig_count = TRIG_W'(rng.next());
    desc.truncated = rng.flip();
    desc.short_history = rng.flip();
    return desc;
  endfunction

  // An event length drawn from classes: tiny, small, medium, up to MAX_EVENT.
  function automatic int draw_length();
    int pick = int'(rng.below(length_class_max));
    if (pick < 4) return 1 + int'(rng.below(4));
    if (pick < 7) return 5 + int'(rng.below(12));
    if (pick < 9) return 1 + int'(rng.below(MAX_EVENT / 4));
    return 1 + int'(rng.below(MAX_EVENT));
  endfunction

  function automatic bit draw_ready();
    case (ready_mode)
      READY_HIGH: return 1'b1;
      READY_RANDOM: return rng.flip();
      READY_MOSTLY_HIGH: return rng.below(10) != 0;
      READY_MOSTLY_LOW: return rng.below(10) == 0;
      READY_TOGGLE: begin
        toggle_ready = !toggle_ready;
        return toggle_ready;
      end
      default: return 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One clock. The bench's registers drive the unit just after the edge; the reference decides the
  // issue from the state at the start of the clock; outputs are compared just after the inputs
  // change and just before the next edge; then the state takes the edge.
  task automatic run_cycle(bit valid, bit ready, bit flush_now, bit allow_trigger = 1'b1);
    longint free_now;
    longint sample_index;
    bit write;
    bit take;
    bit allowed;
    bit issue;
    bit issue_header;
    event_t issue_event;
    int issue_index;
    bit expect_read;
    int expect_addr;
    bit expect_no_read;
    bit ahead_allowed;
    bit bypass;
    bit open_now;
    bit close_now;
    event_t closing;
    logic signed [DATA_W-1:0] value;
    word_t expected_head;
    bit expected_valid;

    @(posedge clk);
    #(DRIVE_DELAY);
    free_now = free_space();
    if (free_now < 0 || free_now > RING_SAMPLES) fail($sformatf("bench: free space %0d", free_now));
    if (free_now == 0) ring_full_cycles++;
    write = valid && !flush_now && free_now > 0;
    if (valid && !flush_now && !write) lost_samples++;
    sample_index = write_ptr;
    value = DATA_W'(rng.next());

    // Writer: the even sample waits in the combining register, the odd one writes the word.
    writer_seq_wr_ptr = ADDR_W'(write_ptr);
    writer_seq_comb_data = comb_q;
    writer_ram_wr_en = write && write_ptr[0];
    writer_ram_wr_addr = WORD_ADDR_W'(word_addr(write_ptr));
    writer_ram_wr_data = {value, comb_q};
    input_seq_flush_s1 = flush_now;
    out_ready = ready;
    fifo_empty = fifo.size() == 0;
    // The head is defined only while the FIFO is not empty: random otherwise.
    fifo_head_desc = (fifo.size() > 0) ? fifo[0].desc :
        make_desc(longint'(rng.next()), int'(rng.next()));

    // Reference of the read side.
    expected_valid = queue.size() > 0;
    expected_head = expected_valid ? queue[0] : '{data: held_data, last: held_last};
    take = expected_valid && ready;
    allowed = int'(queue.size()) + int'(inflight) - int'(take) <= 1;
    issue = 1'b0;
    issue_header = 1'b0;
    if (allowed && busy) begin
      issue = 1'b1;
      issue_event = current;
      issue_index = next_word;
    end else if (allowed && fifo.size() > 0 && !flush_now) begin
      issue = 1'b1;
      issue_header = 1'b1;
      issue_event = fifo[0];
      issue_index = 0;
    end
    if (!allowed) stall_cycles++;
    if (busy && flush_now) flush_busy_count++;
    if (!busy && allowed && fifo.size() > 0 && flush_now) flush_head_count++;
    if (queue.size() == 2) queue_full_cycles++;
    if (issue_header && last_issue_prev) back_to_back_count++;

    // Reads the specification asks for: a sample word's issue reads its RAM word (S even) or the
    // next one (S odd), none past E; the word holding an even E is bypassed while W = E + 1. With S
    // odd the word holding S is read once while the header and the stamp words issue.
    expect_read = 1'b0;
    expect_no_read = 1'b0;
    expect_addr = 0;
    bypass = 1'b0;
    if (issue && issue_index >= HEADER_WORDS) begin
      longint last_index = issue_event.first + longint'(issue_event.length) - 1;
      longint low_index = issue_event.first + 2 * (longint'(issue_index) - longint'(HEADER_WORDS));
      longint wanted = (issue_event.first % 2 == 0) ? low_index : low_index + 1;
      if (ahead_pending) fail("read-ahead of an odd start missing before its first sample word");
      if (wanted > last_index) begin
        expect_no_read = 1'b1;
      end else if (last_index % 2 == 0 && word_addr(
              wanted
          ) == word_addr(
              last_index
          ) && write_ptr == last_index + 1) begin
        expect_no_read = 1'b1;
        bypass = 1'b1;
      end else begin
        expect_read = 1'b1;
        expect_addr = word_addr(wanted);
      end
    end
    if (issue_header && issue_event.first % 2 == 1) begin
      ahead_pending = 1'b1;
      ahead_addr = word_addr(issue_event.first);
    end
    ahead_allowed = ahead_pending && (issue_header || (busy && next_word < HEADER_WORDS));

    #(SETTLE_DELAY);
    check_registered(expected_valid, expected_head, "after the inputs");
    #(CHECK_DELAY - DRIVE_DELAY - SETTLE_DELAY);
    if (trace)
      $display(
          "trace %0d: W %0d free %0d fifo %0d rdy %b fl %b | occ %0d inflight %b busy %b k %0d allowed %b issue %b hdr %b | pop %b rd %b@%0d exp %b/%b@%0d ahead %b/%0d | v %b d %h l %b",
          cycle_count,
          write_ptr,
          free_now,
          fifo.size(),
          ready,
          flush_now,
          queue.size(),
          inflight,
          busy,
          next_word,
          allowed,
          issue,
          issue_header,
          seq_fifo_pop,
          seq_ram_rd_en,
          seq_ram_rd_addr,
          expect_read,
          expect_no_read,
          expect_addr,
          ahead_pending,
          ahead_addr,
          out_valid,
          out_data,
          out_last
      );
    check_registered(expected_valid, expected_head, "before the edge");
    if (seq_fifo_pop !== issue_header)
      fail($sformatf(
           "seq_fifo_pop %b, expected %b (occ %0d, in flight %b, take %b, busy %b)",
           seq_fifo_pop,
           issue_header,
           queue.size(),
           inflight,
           take,
           busy
           ));
    if (seq_ram_rd_en === 1'b1) begin
      ram_reads++;
      if (expect_read && int'(seq_ram_rd_addr) == expect_addr) begin
      end else if (ahead_allowed && int'(seq_ram_rd_addr) == ahead_addr) begin
        ahead_pending = 1'b0;
        if (free_now == 0 && int'(seq_ram_rd_addr) == word_addr(write_ptr)) ring_full_ahead_count++;
      end else begin
        fail($sformatf(
             "RAM read of word %0d not asked for (expected %s %0d, read-ahead %b %0d)",
             seq_ram_rd_addr,
             expect_read ? "read of" : "no read",
             expect_addr,
             ahead_allowed,
             ahead_addr
             ));
      end
      if (writer_ram_wr_en && seq_ram_rd_addr == writer_ram_wr_addr)
        fail($sformatf("RAM read of word %0d while the writer writes it", seq_ram_rd_addr));
    end else if (seq_ram_rd_en !== 1'b0) begin
      fail($sformatf("seq_ram_rd_en %b", seq_ram_rd_en));
    end else if (expect_read) begin
      fail($sformatf(
           "RAM read of word %0d missing (word %0d of the event at %0d, length %0d)",
           expect_addr,
           issue_index,
           issue_event.first,
           issue_event.length
           ));
    end
    if (bypass) begin
      bypass_count++;
      if (writer_ram_wr_en && int'(writer_ram_wr_addr) == word_addr(write_ptr - 1))
        bypass_collision_count++;
    end
    check_protect(issue_header, issue_event);

    // ---- Edge: the output queue, the word in flight, the issue, the releases.
    if (take) begin
      held_data = queue[0].data;
      held_last = queue[0].last;
      words_taken++;
      if (queue[0].last) begin
        if (stream.size() == 2) release_second_count++;
        if (stream.size() == 0) fail("bench: a last word taken with no event on the stream");
        else void'(stream.pop_front());
        events_read++;
      end
      void'(queue.pop_front());
    end
    if (inflight) queue.push_back(inflight_word);
    inflight = issue;
    if (issue) inflight_word = event_word(issue_event, issue_index);
    last_issue_prev = issue && issue_index == event_words(issue_event.length) - 1;
    if (issue_header) begin
      events_issued++;
      parity_count[2*int'(issue_event.first%2)+issue_event.length%2]++;
      stream.push_back(issue_event);
      if (stream.size() > 2) fail("bench: three events on the stream");
      void'(fifo.pop_front());
      current = issue_event;
      next_word = 1;
      busy = 1'b1;
    end else if (issue) begin
      next_word++;
      if (next_word == event_words(current.length)) busy = 1'b0;
    end

    // ---- Edge: the write side. A flush discards the open event and the FIFO and restarts the
    // history; a write fills the ring slot, closes the open event at its last sample or when it
    // fills the ring, and may open a new one.
    open_now  = 1'b0;
    close_now = 1'b0;
    if (write) begin
      if (ring_index[ring_addr(sample_index)] >= 0) begin
        longint first;
        if (oldest_first(first) && sample_index - RING_SAMPLES >= first)
          fail($sformatf(
               "bench: sample %0d overwrites unread sample %0d",
               sample_index,
               sample_index - RING_SAMPLES
               ));
      end
      ring_value[ring_addr(sample_index)] = value;
      ring_index[ring_addr(sample_index)] = sample_index;
      if (!sample_index[0]) comb_q = value;
      write_ptr++;
      if (pending_open && (sample_index == pending_last || free_now == 1)) begin
        closing = pending;
        closing.length = int'(sample_index - pending.first + 1);
        closing.desc.length = LEN_W'(closing.length);
        if (sample_index != pending_last) closing.desc.truncated = 1'b1;
        close_now = 1'b1;
        pending_open = 1'b0;
      end else if (!pending_open && allow_trigger && int'(rng.below(
              1000
          )) < trig_permille && !directed_push && fifo.size() < DESC_DEPTH) begin
        // Open with a pre part after the history's first sample and the previous start, and
        // only with room for the rest (the window tracker's accept rule).
        longint lowest = (history_first > last_first) ? history_first : last_first;
        longint length = longint'(draw_length());
        longint pre = longint'(rng.below(PRE_MAX + 1));
        if (pre > length - 1) pre = length - 1;
        if (sample_index - pre < lowest) pre = sample_index - lowest;
        if (length - pre <= free_now) begin
          pending.first = sample_index - pre;
          pending.length = int'(length);
          pending.desc = make_desc(pending.first, int'(length));
          pending_last = pending.first + length - 1;
          last_first = pending.first;
          open_now = 1'b1;
          if (pending_last == sample_index) begin
            closing   = pending;
            close_now = 1'b1;
          end else begin
            pending_open = 1'b1;
          end
        end
      end
    end else if (valid && !flush_now) begin
      history_first = write_ptr;
    end
    if (flush_now) begin
      fifo.delete();
      pending_open = 1'b0;
      history_first = write_ptr;
      close_now = 1'b0;
    end
    if (close_now) fifo.push_back(closing);
    if (directed_push) begin
      fifo.push_back(directed_event);
      last_first = directed_event.first;
      directed_push = 1'b0;
    end
    if (fifo.size() > DESC_DEPTH) fail("bench: descriptor FIFO over its depth");
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "FAIL tb_opah_readout_sequencer: cycle watchdog");
  endtask

  task automatic check_registered(bit expected_valid, word_t expected_head, string when);
    if (out_valid !== expected_valid)
      fail($sformatf("%s: out_valid %b, expected %b", when, out_valid, expected_valid));
    if (out_data !== expected_head.data)
      fail($sformatf(
           "%s: out_data %h, expected %h (out_valid %b)",
           when,
           out_data,
           expected_head.data,
           expected_valid
           ));
    if (out_last !== expected_head.last)
      fail($sformatf("%s: out_last %b, expected %b", when, out_last, expected_head.last));
  endtask

  // The oldest event whose header has issued and whose last word is not yet taken; in the clock
  // its header issues an event may already be shown (the FIFO head names the same start).
  task automatic check_protect(bit issue_header, event_t issue_event);
    if (stream.size() > 0) begin
      if (seq_writer_protect_valid !== 1'b1 ||
          seq_writer_protect_start !== ADDR_W'(stream[0].first))
        fail($sformatf(
             "protect %b at %0d, expected the event at %0d",
             seq_writer_protect_valid,
             seq_writer_protect_start,
             ring_addr(
                 stream[0].first
             )
             ));
    end else if (issue_header && seq_writer_protect_valid === 1'b1) begin
      if (seq_writer_protect_start !== ADDR_W'(issue_event.first))
        fail($sformatf(
             "protect at %0d in the header's clock, expected %0d or none",
             seq_writer_protect_start,
             ring_addr(
                 issue_event.first
             )
             ));
    end else if (seq_writer_protect_valid !== 1'b0) begin
      fail($sformatf("protect %b with no event on the stream", seq_writer_protect_valid));
    end
  endtask

  // Reset asserted in the middle of a clock: every output of the unit 0 at once; the rest of the
  // block (writer, FIFO) resets with it. Released in the middle of a later clock.
  task automatic run_reset(int cycles);
    reset_count++;
    if (busy || queue.size() > 0) reset_busy_count++;
    @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b0;
    clear_state();
    writer_ram_wr_en = 1'b0;
    writer_seq_wr_ptr = '0;
    fifo_empty = 1'b1;
    input_seq_flush_s1 = 1'b0;
    out_ready = rng.flip();
    #(SETTLE_DELAY);
    check_quiet("in reset");
    cycle_count++;
    for (int index = 0; index < cycles; index++) begin
      @(posedge clk);
      #(DRIVE_DELAY);
      out_ready = rng.flip();
      #(SETTLE_DELAY);
      check_quiet("in reset");
      if (index == cycles - 1) rst_n = 1'b1;
      cycle_count++;
    end
  endtask

  task automatic check_quiet(string when);
    if (out_valid !== 1'b0 || out_data !== '0 || out_last !== 1'b0 ||
        seq_writer_protect_valid !== 1'b0 || seq_fifo_pop !== 1'b0 || seq_ram_rd_en !== 1'b0)
      fail($sformatf(
           "%s: out_valid %b out_data %h out_last %b protect %b pop %b rd_en %b",
           when,
           out_valid,
           out_data,
           out_last,
           seq_writer_protect_valid,
           seq_fifo_pop,
           seq_ram_rd_en
           ));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Directed cases.

  task automatic idle(int cycles, bit valid = 1'b0, bit ready = 1'b1);
    repeat (cycles) run_cycle(valid, ready, 1'b0, 1'b0);
  endtask

  // Runs with out_ready high and no new events until nothing is unread.
  task automatic drain();
    while (busy || queue.size() > 0 || inflight || fifo.size() > 0 || pending_open ||
           stream.size() > 0)
      run_cycle(1'b0, 1'b1, 1'b0, 1'b0);
  endtask

  // Writes samples until W has the wanted parity.
  task automatic align_write(bit odd);
    while (write_ptr[0] != odd) run_cycle(1'b1, 1'b1, 1'b0, 1'b0);
  endtask

  // Writes the event's samples up to E, the last one in the clock whose edge pushes the
  // descriptor, as the window tracker does at the close.
  task automatic write_event(int pre, int length, bit ready = 1'b1);
    longint first = write_ptr - longint'(pre);
    event_t ev;
    if (pre > 0 && first < history_first) fail("bench: directed event before the history");
    repeat (length - pre - 1) run_cycle(1'b1, ready, 1'b0, 1'b0);
    ev.first = first;
    ev.length = length;
    ev.desc = make_desc(first, length);
    directed_event = ev;
    directed_push = 1'b1;
    run_cycle(1'b1, ready, 1'b0, 1'b0);
  endtask

  task automatic expect_count(longint count_before, longint count_after, string what);
    if (count_after <= count_before) fail($sformatf("directed: %s did not happen", what));
  endtask

  // The specification's issue-and-queue table: one event, L = 3, S even, the descriptor the FIFO
  // head from cycle 0, out_ready 0 0 0 0 1 0 1 1 1 1 1.
  task automatic table_case();
    localparam bit READY[11] = '{0, 0, 0, 0, 1, 0, 1, 1, 1, 1, 1};
    localparam bit VALID[11] = '{0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 0};
    localparam int WORD[11] = '{-1, -1, 0, 0, 0, 1, 1, 2, 3, 4, 4};
    localparam bit PROTECT[11] = '{0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0};
    event_t ev;
    drain();
    idle(2);
    align_write(1'b0);
    write_event(0, 3);
    ev = fifo[0];
    for (int cycle = 0; cycle < 11; cycle++) begin
      run_cycle(1'b0, READY[cycle], 1'b0, 1'b0);
      if (out_valid !== VALID[cycle])
        fail($sformatf("table cycle %0d: out_valid %b, expected %b", cycle, out_valid, VALID[cycle]
             ));
      if (WORD[cycle] >= 0 && (out_data !== event_word(
              ev, WORD[cycle]
          ).data || out_last !== event_word(
              ev, WORD[cycle]
          ).last))
        fail($sformatf(
             "table cycle %0d: out_data %h, expected word %0d", cycle, out_data, WORD[cycle]));
      if (seq_fifo_pop !== (cycle == 0))
        fail($sformatf("table cycle %0d: seq_fifo_pop %b", cycle, seq_fifo_pop));
      if (cycle > 0 && seq_writer_protect_valid !== PROTECT[cycle])
        fail($sformatf(
             "table cycle %0d: protect %b, expected %b",
             cycle,
             seq_writer_protect_valid,
             PROTECT[cycle]
             ));
    end
  endtask

  task automatic bypass_cases();
    longint count_before = bypass_count;
    longint collisions_before = bypass_collision_count;
    // L = 1 at an even E: D0 is wanted with W = E + 1; sample E + 1 is written in that very clock
    // (the RAM writes the word holding E then).
    drain();
    align_write(1'b0);
    write_event(0, 1);
    idle(3);
    run_cycle(1'b1, 1'b1, 1'b0, 1'b0);
    drain();
    // S odd, L = 2: E = S + 1 even; the first sample word wants the word holding E.
    align_write(1'b1);
    write_event(0, 2);
    idle(3);
    run_cycle(1'b1, 1'b1, 1'b0, 1'b0);
    drain();
    // S even, L = 5: the last word holds E alone, no sample after it.
    align_write(1'b0);
    write_event(0, 5);
    idle(12);
    drain();
    // E even with E + 1 already written when the word is wanted: read from the RAM.
    align_write(1'b0);
    write_event(0, 3);
    idle(1, 1'b1);
    idle(2);
    drain();
    // S odd, L odd: the last sample word uses the kept upper half and reads nothing.
    align_write(1'b1);
    write_event(0, 3);
    idle(10);
    drain();
    expect_count(count_before + 2, bypass_count, "bypass reads");
    expect_count(collisions_before + 1, bypass_collision_count, "bypass while the word is written");
  endtask

  // Ring full with an odd start: two events with the same odd start, the first on the stream
  // with out_ready low while W runs on to S + BUF_SAMPLES; the second's read-ahead word has the
  // writer's word address and must be read from the RAM.
  task automatic ring_full_case();
    longint count_before = ring_full_ahead_count;
    drain();
    run_cycle(1'b0, 1'b1, 1'b1, 1'b0);
    align_write(1'b1);
    run_cycle(1'b0, 1'b1, 1'b1, 1'b0);
    write_event(0, 1, 1'b0);
    write_event(1, 4, 1'b0);
    while (free_space() > 0) run_cycle(1'b1, 1'b0, 1'b0, 1'b0);
    repeat (5) run_cycle(1'b1, 1'b0, 1'b0, 1'b0);
    repeat (40) run_cycle(1'b1, 1'b1, 1'b0, 1'b0);
    drain();
    expect_count(count_before, ring_full_ahead_count, "ring-full read-ahead at the writer's word");
  endtask

  task automatic back_to_back_case();
    longint count_before = back_to_back_count;
    drain();
    align_write(1'b0);
    write_event(0, 2);
    write_event(0, 1);
    write_event(0, 4);
    write_event(0, 3);
    idle(30);
    expect_count(count_before + 1, back_to_back_count, "back-to-back headers");
  endtask

  task automatic flush_cases();
    longint busy_before = flush_busy_count;
    longint head_before = flush_head_count;
    // Flush while an event streams, with another in the FIFO and one open: the streaming one
    // finishes whole, the others are discarded.
    drain();
    write_event(2, 20);
    write_event(0, 6);
    idle(4);
    run_cycle(1'b1, 1'b1, 1'b1, 1'b0);
    idle(30, 1'b1);
    drain();
    // Flush in the first clock the head could issue: no header, the FIFO is cleared.
    write_event(0, 4);
    run_cycle(1'b0, 1'b1, 1'b1, 1'b0);
    idle(10);
    // Flush with the queue full and out_ready low.
    write_event(0, 9, 1'b0);
    repeat (6) run_cycle(1'b0, 1'b0, 1'b0, 1'b0);
    run_cycle(1'b0, 1'b0, 1'b1, 1'b0);
    drain();
    expect_count(busy_before, flush_busy_count, "flush while streaming");
    expect_count(head_before, flush_head_count, "flush of a waiting head");
  endtask

  task automatic reset_case();
    longint count_before = reset_busy_count;
    drain();
    write_event(1, 11);
    repeat (5) run_cycle(1'b1, rng.flip(), 1'b0, 1'b0);
    run_reset(2);
    expect_count(count_before, reset_busy_count, "reset while streaming");
    idle(3);
  endtask

  task automatic directed_cases();
    length_class_max = 10;
    trig_permille = 0;
    run_reset(3);
    idle(4, 1'b1);
    table_case();
    bypass_cases();
    back_to_back_case();
    flush_cases();
    ring_full_case();
    reset_case();
  endtask

  // Random segments: out_ready pattern, valid and trigger rates and event lengths per segment,
  // with flushes and resets in operation.
  task automatic random_cases();
    for (int segment = 0; segment < RANDOM_SEGMENTS; segment++) begin
      int length = 300 + int'(rng.below(1500));
      ready_mode = ready_mode_e'(rng.below(6));
      if (ready_mode == READY_LONG_LOW) begin
        length = 2 * BUF_SAMPLES + int'(rng.below(BUF_SAMPLES));
        long_low_count++;
      end
      valid_permille = (rng.below(3) == 0) ? 1000 : 200 + int'(rng.below(800));
      case (rng.below(
          3
      ))
        0: trig_permille = 10;
        1: trig_permille = 80;
        default: trig_permille = 400;
      endcase
      length_class_max = rng.flip() ? 10 : 7;
      flush_period = (rng.below(3) == 0) ? 150 : 2000;
      for (int index = 0; index < length; index++) begin
        bit ready = draw_ready();
        if (rng.below(6000) == 0) run_reset(1 + int'(rng.below(3)));
        else run_cycle(int'(rng.below(1000)) < valid_permille, ready, rng.below(flush_period) == 0);
      end
      // A long-low segment ends with out_ready high, so the full recovery is seen.
      if (ready_mode == READY_LONG_LOW) begin
        ready_mode = READY_HIGH;
        repeat (BUF_SAMPLES) run_cycle(rng.flip(), 1'b1, 1'b0);
      end
    end
  endtask

  function automatic string summary();
    return {
      $sformatf(
          "DATA_W %0d BUF %0d MAX_EVENT %0d DESC_DEPTH %0d seed %0d: %0d cycles, ",
          DATA_W,
          BUF_SAMPLES,
          MAX_EVENT,
          DESC_DEPTH,
          SEED,
          cycle_count
      ),
      $sformatf(
          "%0d events issued, %0d read whole, %0d words taken, %0d RAM reads, ",
          events_issued,
          events_read,
          words_taken,
          ram_reads
      ),
      $sformatf(
          "start/length even-even %0d even-odd %0d odd-even %0d odd-odd %0d, ",
          parity_count[0],
          parity_count[1],
          parity_count[2],
          parity_count[3]
      ),
      $sformatf(
          "%0d bypasses (%0d while the word is written), %0d back-to-back headers, ",
          bypass_count,
          bypass_collision_count,
          back_to_back_count
      ),
      $sformatf(
          "%0d cycles queue full, %0d stalled, %0d releases with a second event, ",
          queue_full_cycles,
          stall_cycles,
          release_second_count
      ),
      $sformatf(
          "%0d flushes streaming, %0d of a waiting head, %0d ring-full read-aheads, ",
          flush_busy_count,
          flush_head_count,
          ring_full_ahead_count
      ),
      $sformatf(
          "%0d cycles ring full, %0d samples lost, %0d long-low segments, ",
          ring_full_cycles,
          lost_samples,
          long_low_count
      ),
      $sformatf("%0d resets (%0d while streaming)", reset_count, reset_busy_count)
    };
  endfunction

  initial begin
    rst_n = 1'b0;
    input_seq_flush_s1 = 1'b0;
    fifo_empty = 1'b1;
    fifo_head_desc = '0;
    writer_seq_wr_ptr = '0;
    writer_seq_comb_data = '0;
    writer_ram_wr_en = 1'b0;
    writer_ram_wr_addr = '0;
    writer_ram_wr_data = '0;
    out_ready = 1'b0;
    ready_mode = READY_HIGH;
    toggle_ready = 1'b0;
    clear_state();
    directed_cases();
    random_cases();
    if (events_read < 500 || parity_count[0] < 20 || parity_count[1] < 20 ||
        parity_count[2] < 20 || parity_count[3] < 20 || bypass_count < 5 ||
        back_to_back_count < 20 || queue_full_cycles < 100 || release_second_count < 20 ||
        flush_busy_count < 5 || flush_head_count < 2 || ring_full_ahead_count < 1 ||
        ring_full_cycles < 100 || reset_busy_count < 2)
      fail($sformatf("stimulus too thin: %s", summary()));
    verdict.require_full_run();
    $display("PASS tb_opah_readout_sequencer: %s", summary());
    $finish;
  end

endmodule
