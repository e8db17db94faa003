// tb_opah_readout_window: unit bench of the window tracker against a reference written from the
// specification (Indices, history and windows). The writer's outputs, the descriptor FIFO's fill
// and the readout's pops and releases come from a bench model of the write side written from the
// same sections; push, descriptor and drop are compared in every cycle. The slot is driven as the
// input stage leaves it (empty in a flush clock, no trigger without a sample) and the free-space
// outputs from the write side's state alone, in every clock, as the writer gives them.
module tb_opah_readout_window #(
    parameter int BUF_SAMPLES = opah_readout_pkg::BUF_SAMPLES_DEFAULT,
    parameter int PRE_MAX     = opah_readout_pkg::PRE_MAX_DEFAULT,
    parameter int POST_MAX    = opah_readout_pkg::POST_MAX_DEFAULT,
    parameter int MAX_EVENT   = opah_readout_pkg::MAX_EVENT_DEFAULT,
    parameter int DESC_DEPTH  = opah_readout_pkg::DESC_DEPTH_DEFAULT,
    parameter int DATA_W      = opah_readout_pkg::DATA_W_DEFAULT,
    parameter int TIME_W      = opah_readout_pkg::TIME_W_DEFAULT,
    parameter int SEED        = 1
);

  import tb_xorshift_pkg::*;
  import tb_verdict_pkg::*;

  localparam int ADDR_W = $clog2(BUF_SAMPLES);
  localparam int PRE_W = opah_readout_pkg::value_w(PRE_MAX);
  localparam int POST_W = opah_readout_pkg::value_w(POST_MAX);
  localparam int LEN_W = opah_readout_pkg::LEN_W;
  localparam int TRIG_W = opah_readout_pkg::TRIG_COUNT_W;
  localparam int TRIG_MAX = (1 << TRIG_W) - 1;
  // The ring and event sizes as 64-bit values, for arithmetic on sample indices.
  localparam longint RING_SAMPLES = longint'(BUF_SAMPLES);
  localparam longint MAX_EVENT_SAMPLES = longint'(MAX_EVENT);
  localparam int HALF_PERIOD = 5;
  localparam int DRIVE_DELAY = 1;
  localparam int CHECK_DELAY = 2 * HALF_PERIOD - 2;
  localparam int RANDOM_SEGMENTS = 120;
  localparam longint WATCHDOG_CYCLES = 400000;
  // At most two events are on the stream at a time (Sequencer and output queue).
  localparam int STREAM_EVENTS_MAX = 2;
  // A retrigger run long enough to saturate the count fits only where MAX_EVENT allows it.
  localparam bit SATURATION_REACHABLE = MAX_EVENT > TRIG_MAX + 1;

  typedef struct packed {
    logic                     valid;
    logic                     trig;
    logic signed [DATA_W-1:0] data;
    logic [TIME_W-1:0]        stamp;
  } slot_t;

  typedef struct packed {
    logic [ADDR_W-1:0] start;
    logic [LEN_W-1:0]  length;
    logic [TIME_W-1:0] stamp;
    logic [TRIG_W-1:0] trig_count;
    logic              truncated;
    logic              short_history;
  } desc_t;

  // What the window tracker sees of one sample in s1, as the write side decides it.
  typedef struct {
    bit valid;
    bit trig;
    bit flush;
    bit written;
    longint index;
    longint pre;
    longint post;
    longint pre_len;
    bit space_ok;
    bit fifo_full;
    bit fills_ring;
    logic [TIME_W-1:0] stamp;
  } judge_t;

  typedef struct {
    bit push;
    desc_t desc;
    longint first;
    bit drop;
    bit accept;
    bit retrigger;
    bit cut;
    bit ring_close;
    bit natural_fill;
    bit saturated;
    bit drop_fifo;
    bit drop_space;
    bit drop_lost;
    bit discarded;
    bit post_zero;
  } outcome_t;

  // How the history last restarted, for the short-event corner counts.
  typedef enum int {
    RESTART_RESET,
    RESTART_FLUSH,
    RESTART_GAP
  } restart_e;

  logic               clk;
  logic               rst_n;
  slot_t              input_all_slot_s1;
  logic               input_all_flush_s1;
  logic  [ PRE_W-1:0] settings_all_pre;
  logic  [POST_W-1:0] settings_all_post;
  logic               writer_window_write_s1;
  logic               writer_window_space_ok_s1;
  logic               writer_window_fills_ring_s1;
  logic  [ADDR_W-1:0] writer_window_pre_start;
  logic  [ PRE_W-1:0] writer_window_pre_len;
  logic               fifo_full;
  logic               window_fifo_push_s1;
  desc_t              window_fifo_desc_s1;
  logic               window_status_drop_s1;

  opah_readout_window #(
      .BUF_SAMPLES(BUF_SAMPLES),
      .PRE_MAX    (PRE_MAX),
      .POST_MAX   (POST_MAX),
      .MAX_EVENT  (MAX_EVENT),
      .TIME_W     (TIME_W),
      .slot_t     (slot_t),
      .desc_t     (desc_t)
  ) u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .input_all_slot_s1          (input_all_slot_s1),
      .input_all_flush_s1         (input_all_flush_s1),
      .settings_all_pre           (settings_all_pre),
      .settings_all_post          (settings_all_post),
      .writer_window_write_s1     (writer_window_write_s1),
      .writer_window_space_ok_s1  (writer_window_space_ok_s1),
      .writer_window_fills_ring_s1(writer_window_fills_ring_s1),
      .writer_window_pre_start    (writer_window_pre_start),
      .writer_window_pre_len      (writer_window_pre_len),
      .fifo_full                  (fifo_full),
      .window_fifo_push_s1        (window_fifo_push_s1),
      .window_fifo_desc_s1        (window_fifo_desc_s1),
      .window_status_drop_s1      (window_status_drop_s1)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // The window rules of the specification: accept or drop, open, retrigger with the MAX_EVENT
  // cut, close at E or when a write fills the ring, discard at a flush.
  class window_reference;
    bit open;
    longint first;
    longint last;
    int count;
    bit short_history;
    bit truncated;
    logic [TIME_W-1:0] stamp;

    function void reset();
      open = 1'b0;
    endfunction

    function outcome_t step(judge_t in);
      outcome_t outcome = '{default: 0};
      if (in.flush) begin
        outcome.discarded = open;
        open = 1'b0;
        return outcome;
      end
      if (!in.valid) return outcome;
      if (!in.written) begin
        outcome.drop = in.trig;
        outcome.drop_lost = in.trig;
        return outcome;
      end
      if (in.trig) begin
        if (open) begin
          outcome.retrigger = 1'b1;
          if (count < TRIG_MAX) count++;
          else outcome.saturated = 1'b1;
          if (in.index + in.post - first + 1 > MAX_EVENT_SAMPLES) begin
            last = first + MAX_EVENT_SAMPLES - 1;
            truncated = 1'b1;
            outcome.cut = 1'b1;
          end else begin
            last = in.index + in.post;
          end
        end else if (!in.fifo_full && in.space_ok) begin
          outcome.accept = 1'b1;
          outcome.post_zero = in.post == 0;
          open = 1'b1;
          first = in.index - in.pre_len;
          last = in.index + in.post;
          count = 1;
          short_history = in.pre_len < in.pre;
          truncated = 1'b0;
          stamp = in.stamp;
        end else begin
          outcome.drop = 1'b1;
          outcome.drop_fifo = in.fifo_full;
          outcome.drop_space = !in.fifo_full;
        end
      end
      if (open) begin
        if (in.index == last) begin
          outcome.push = 1'b1;
          outcome.natural_fill = in.fills_ring;
        end else if (in.fills_ring) begin
          last = in.index;
          truncated = 1'b1;
          outcome.push = 1'b1;
          outcome.ring_close = 1'b1;
        end
        if (outcome.push) begin
          outcome.first = first;
          outcome.desc.start = ADDR_W'(first);
          outcome.desc.length = LEN_W'(last - first + 1);
          outcome.desc.stamp = stamp;
          outcome.desc.trig_count = TRIG_W'(count);
          outcome.desc.truncated = truncated;
          outcome.desc.short_history = short_history;
          open = 1'b0;
        end
      end
      return outcome;
    endfunction
  endclass

  // An unread event of the write side's bookkeeping: closed, in the FIFO or on the stream.
  typedef struct {
    longint first;
    bit popped;
  } unread_t;

  xorshift32 rng = new(32'h5eed_0b0f ^ SEED);
  bench_verdict verdict = new("tb_opah_readout_window");
  window_reference model = new();

  // Write side: write pointer, history, unread events, FIFO fill, working settings.
  longint write_ptr;
  longint history;
  restart_e restart_reason;
  unread_t unread[$];
  int fifo_count;
  int work_pre;
  int work_post;
  int next_pre;
  int next_post;
  logic [TIME_W-1:0] time_now;
  // The reader's speed, per mille a cycle: pop of the FIFO head, release of the oldest event.
  int pop_permille;
  int release_permille;

  bit trace = $test$plusargs("bench_trace");
  longint cycle_count = 0;
  longint push_count = 0;
  longint accept_count = 0;
  longint retrigger_count = 0;
  longint cut_count = 0;
  longint ring_close_count = 0;
  longint natural_fill_count = 0;
  longint saturated_count = 0;
  longint drop_fifo_count = 0;
  longint drop_space_count = 0;
  longint drop_lost_count = 0;
  longint discard_count = 0;
  longint post_zero_count = 0;
  longint orphan_count = 0;
  longint short_reset_count = 0;
  longint short_flush_count = 0;
  longint short_gap_count = 0;
  longint reset_count = 0;
  longint reset_open_count = 0;

  function automatic void fail(string what);
    verdict.fail(cycle_count, what);
  endfunction

  function automatic int min_int(int first_value, int second_value);
    return (first_value < second_value) ? first_value : second_value;
  endfunction

  // Free space: BUF_SAMPLES less the samples from the oldest unread event's start to W; the
  // oldest is the first closed one still unread, else the open event.
  function automatic longint free_space();
    longint oldest;
    if (unread.size() > 0) oldest = unread[0].first;
    else if (model.open) oldest = model.first;
    else return RING_SAMPLES;
    return RING_SAMPLES - (write_ptr - oldest);
  endfunction

  function automatic int stream_events();
    int events = 0;
    foreach (unread[index]) if (unread[index].popped) events++;
    return events;
  endfunction

  task automatic env_reset();
    write_ptr = 0;
    history = 0;
    restart_reason = RESTART_RESET;
    unread.delete();
    fifo_count = 0;
    model.reset();
  endtask

  task automatic drive_idle();
    input_all_slot_s1 = '0;
    input_all_slot_s1.data = DATA_W'(rng.next());
    input_all_slot_s1.stamp = TIME_W'({rng.next(), rng.next()});
    input_all_flush_s1 = 1'b0;
    writer_window_write_s1 = 1'b0;
    writer_window_space_ok_s1 = 1'b0;
    writer_window_fills_ring_s1 = 1'b0;
    writer_window_pre_start = '0;
    writer_window_pre_len = '0;
    fifo_full = 1'b0;
  endtask

  task automatic check_outputs(outcome_t expected, string what);
    if (window_fifo_push_s1 !== expected.push)
      fail($sformatf(
           "%s: window_fifo_push_s1 %b, expected %b (W %0d, open %0b, S %0d, E %0d)",
           what,
           window_fifo_push_s1,
           expected.push,
           write_ptr,
           model.open,
           model.first,
           model.last
           ));
    if (window_status_drop_s1 !== expected.drop)
      fail($sformatf(
           "%s: window_status_drop_s1 %b, expected %b (W %0d, free %0d)",
           what,
           window_status_drop_s1,
           expected.drop,
           write_ptr,
           free_space()
           ));
    if (expected.push && window_fifo_desc_s1 !== expected.desc)
      fail($sformatf(
           "%s: descriptor start %0d length %0d stamp %h count %0d trunc %b short %b, expected %0d %0d %h %0d %b %b",
           what,
           window_fifo_desc_s1.start,
           window_fifo_desc_s1.length,
           window_fifo_desc_s1.stamp,
           window_fifo_desc_s1.trig_count,
           window_fifo_desc_s1.truncated,
           window_fifo_desc_s1.short_history,
           expected.desc.start,
           expected.desc.length,
           expected.desc.stamp,
           expected.desc.trig_count,
           expected.desc.truncated,
           expected.desc.short_history
           ));
  endtask

  function automatic void count_outcome(outcome_t outcome);
    if (outcome.push) push_count++;
    if (outcome.accept) accept_count++;
    if (outcome.retrigger) retrigger_count++;
    if (outcome.cut) cut_count++;
    if (outcome.ring_close) ring_close_count++;
    if (outcome.push && outcome.natural_fill) natural_fill_count++;
    if (outcome.saturated) saturated_count++;
    if (outcome.drop_fifo) drop_fifo_count++;
    if (outcome.drop_space) drop_space_count++;
    if (outcome.drop_lost) drop_lost_count++;
    if (outcome.discarded) discard_count++;
    if (outcome.post_zero && outcome.push) post_zero_count++;
    if (outcome.accept && model.short_history) begin
      case (restart_reason)
        RESTART_RESET: short_reset_count++;
        RESTART_FLUSH: short_flush_count++;
        default: short_gap_count++;
      endcase
    end
  endfunction

  // One clock with rst_n high: the write side decides the sample in s1 from its state at the
  // start of the clock, the unit and the reference judge it, the outputs are compared just count_before
  // the edge, and the state moves on as at the edge. A flush cycle carries the next settings.
  task automatic run_cycle(bit valid, bit trig, bit flush_now);
    judge_t judge;
    outcome_t expected;
    longint free_now;
    bit pop_now;
    bit release_now;
    @(posedge clk);
    #(DRIVE_DELAY);
    if (flush_now) begin
      work_pre  = next_pre;
      work_post = next_post;
    end
    free_now = free_space();
    if (free_now < 0 || free_now > RING_SAMPLES) fail($sformatf("bench: free space %0d", free_now));
    judge.valid = valid;
    judge.trig = trig;
    judge.flush = flush_now;
    judge.written = valid && !flush_now && free_now > 0;
    judge.index = write_ptr;
    judge.pre = longint'(work_pre);
    judge.post = longint'(work_post);
    judge.pre_len = (history < judge.pre) ? history : judge.pre;
    judge.space_ok = free_now >= judge.post + 1;
    judge.fifo_full = fifo_count >= DESC_DEPTH;
    // The writer's free-space outputs come from its register state alone, in every clock.
    judge.fills_ring = free_now == 1;
    judge.stamp = time_now;
    if (valid && !judge.written && !flush_now && model.open)
      fail("bench: a sample lost while an event is open");

    // The input stage empties the slot of a flushed sample and drops an orphan trigger, so the
    // slot carries a trigger only with a sample that is not flushed.
    input_all_slot_s1.valid = valid && !flush_now;
    input_all_slot_s1.trig = trig && valid && !flush_now;
    input_all_slot_s1.data = DATA_W'(rng.next());
    input_all_slot_s1.stamp = time_now;
    input_all_flush_s1 = flush_now;
    settings_all_pre = PRE_W'(work_pre);
    settings_all_post = POST_W'(work_post);
    writer_window_write_s1 = judge.written;
    writer_window_space_ok_s1 = judge.space_ok;
    writer_window_fills_ring_s1 = judge.fills_ring;
    writer_window_pre_start = ADDR_W'(write_ptr - judge.pre_len);
    writer_window_pre_len = PRE_W'(judge.pre_len);
    fifo_full = judge.fifo_full;

    // The reader acts at the edge on the state at the start of the clock; no header issues in a
    // flush clock.
    pop_now = fifo_count > 0 && !flush_now && stream_events() < STREAM_EVENTS_MAX &&
        int'(rng.below(1000)) < pop_permille;
    release_now = unread.size() > 0 && unread[0].popped && int'(rng.below(1000)) < release_permille;
    if (trig && !valid) orphan_count++;
    expected = model.step(judge);
    count_outcome(expected);
    #(CHECK_DELAY - DRIVE_DELAY);
    if (trace)
      $display(
          "trace %0d: v %b t %b f %b wr %b n %0d pre %0d/%0d post %0d free %0d full %b fill %b | push %b/%b drop %b/%b open %b S %0d E %0d cnt %0d",
          cycle_count,
          valid,
          trig,
          flush_now,
          judge.written,
          judge.index,
          judge.pre_len,
          judge.pre,
          judge.post,
          free_now,
          judge.fifo_full,
          judge.fills_ring,
          window_fifo_push_s1,
          expected.push,
          window_status_drop_s1,
          expected.drop,
          model.open,
          model.first,
          model.last,
          model.count
      );
    check_outputs(expected, "cycle");
    // Edge.
    if (pop_now) begin
      foreach (unread[index]) begin
        if (!unread[index].popped) begin
          unread[index].popped = 1'b1;
          break;
        end
      end
      fifo_count--;
    end
    if (release_now) void'(unread.pop_front());
    if (flush_now) begin
      while (unread.size() > 0 && !unread[unread.size()-1].popped) void'(unread.pop_back());
      fifo_count = 0;
      history = 0;
      restart_reason = RESTART_FLUSH;
    end else if (judge.written) begin
      write_ptr++;
      history++;
    end else if (valid) begin
      history = 0;
      restart_reason = RESTART_GAP;
    end
    if (expected.push) begin
      unread.push_back('{first: expected.first, popped: 1'b0});
      fifo_count++;
      if (fifo_count > DESC_DEPTH) fail("bench: a push into a full FIFO");
    end
    time_now = (rng.below(5000) == 0) ? '0 : time_now + 1'b1;
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "FAIL tb_opah_readout_window: cycle watchdog");
  endtask

  // Reset asserted in the middle of a clock: the unit clears at once; the slot is quiet, as the
  // input stage's is in reset. Released in the middle of a later clock, the settings captured.
  task automatic run_reset(int cycles);
    outcome_t quiet = '{default: 0};
    if (model.open) reset_open_count++;
    reset_count++;
    @(posedge clk);
    #(DRIVE_DELAY);
    drive_idle();
    rst_n = 1'b0;
    env_reset();
    #(CHECK_DELAY - DRIVE_DELAY);
    check_outputs(quiet, "in reset");
    cycle_count++;
    for (int index = 0; index < cycles; index++) begin
      @(posedge clk);
      #(DRIVE_DELAY);
      drive_idle();
      if (index == cycles - 1) begin
        #(DRIVE_DELAY);
        rst_n = 1'b1;
      end
      #(CHECK_DELAY - 2 * DRIVE_DELAY);
      check_outputs(quiet, "reset release");
      cycle_count++;
    end
    work_pre  = next_pre;
    work_post = next_post;
  endtask

  function automatic void set_settings(int pre, int post);
    next_pre  = pre;
    next_post = post;
  endfunction

  function automatic void set_reader(int pop, int release_rate);
    pop_permille = pop;
    release_permille = release_rate;
  endfunction

  task automatic samples(int count, bit valid = 1);
    repeat (count) run_cycle(valid, 1'b0, 1'b0);
  endtask

  task automatic trigger();
    run_cycle(1'b1, 1'b1, 1'b0);
  endtask

  task automatic flush_cycle();
    run_cycle(1'b1, rng.flip(), 1'b1);
  endtask

  // The reader at full speed until nothing is unread and no event is open.
  task automatic drain();
    set_reader(1000, 1000);
    while (unread.size() > 0 || model.open) run_cycle(1'b1, 1'b0, 1'b0);
  endtask

  task automatic expect_count(longint count_before, longint count_after, string what);
    if (count_after <= count_before) fail($sformatf("directed: %s did not happen", what));
  endtask

  function automatic string summary();
    return {
      $sformatf(
          "BUF %0d PRE_MAX %0d POST_MAX %0d MAX_EVENT %0d ",
          BUF_SAMPLES,
          PRE_MAX,
          POST_MAX,
          MAX_EVENT
      ),
      $sformatf(
          "DESC_DEPTH %0d seed %0d: %0d cycles, %0d events pushed, %0d accepted, ",
          DESC_DEPTH,
          SEED,
          cycle_count,
          push_count,
          accept_count
      ),
      $sformatf(
          "%0d retriggers, %0d MAX_EVENT cuts, %0d ring-full closes, %0d natural fills, ",
          retrigger_count,
          cut_count,
          ring_close_count,
          natural_fill_count
      ),
      $sformatf(
          "%0d saturated counts, dropped %0d FIFO full %0d space %0d lost, ",
          saturated_count,
          drop_fifo_count,
          drop_space_count,
          drop_lost_count
      ),
      $sformatf(
          "short %0d after reset %0d after flush %0d after a gap, %0d POST 0, ",
          short_reset_count,
          short_flush_count,
          short_gap_count,
          post_zero_count
      ),
      $sformatf(
          "%0d discarded by flush, %0d orphans, %0d resets (%0d with an event open)",
          discard_count,
          orphan_count,
          reset_count,
          reset_open_count
      )
    };
  endfunction

  task automatic directed_cases();
    longint count_before;
    int pre = min_int(5, PRE_MAX);
    int post = min_int(20, POST_MAX);
    // Short after reset: a trigger on the third sample; S is the first sample written.
    set_settings(pre, post);
    run_reset(2);
    set_reader(1000, 1000);
    count_before = short_reset_count;
    samples(2);
    trigger();
    expect_count(count_before, short_reset_count, "short after reset");
    drain();
    // Accept with a full history, a retrigger, a retrigger on sample E itself, valid gaps and an
    // orphan trigger inside the window.
    samples(pre + 3);
    count_before = retrigger_count;
    trigger();
    samples(2);
    trigger();
    run_cycle(1'b0, 1'b1, 1'b0);
    samples(post - 1);
    trigger();
    repeat (post + 4) run_cycle(rng.flip(), 1'b0, 1'b0);
    drain();
    expect_count(count_before + 1, retrigger_count, "retriggers");
    // MAX_EVENT cut: triggers every few samples until the window would pass S + MAX_EVENT - 1.
    set_settings(PRE_MAX, POST_MAX);
    flush_cycle();
    samples(PRE_MAX + 1);
    count_before = cut_count;
    trigger();
    repeat (MAX_EVENT / 4 + 2) begin
      samples(3);
      trigger();
    end
    drain();
    expect_count(count_before, cut_count, "MAX_EVENT cut");
    // Trigger count saturation (only where MAX_EVENT exceeds 256 samples).
    if (SATURATION_REACHABLE) begin
      set_settings(0, min_int(4, POST_MAX));
      flush_cycle();
      count_before = saturated_count;
      repeat (TRIG_MAX + 20) trigger();
      drain();
      expect_count(count_before, saturated_count, "trigger count saturation");
    end
    // POST = 0: events open and close in one clock; with the reader stopped the FIFO fills and
    // the next trigger is dropped; a pop in that clock does not help.
    set_settings(min_int(2, PRE_MAX), 0);
    flush_cycle();
    samples(3);
    set_reader(0, 0);
    count_before = drop_fifo_count;
    repeat (DESC_DEPTH) trigger();
    trigger();
    expect_count(count_before, drop_fifo_count, "drop for a full FIFO");
    set_reader(1000, 0);
    trigger();
    drain();
    if (post_zero_count < longint'(DESC_DEPTH)) fail("directed: POST = 0 events missing");
    // Drop for space: one event held unread, W runs on until the free space is POST; then the
    // ring fills, samples are lost and a trigger on a lost sample is dropped.
    set_settings(0, post);
    flush_cycle();
    set_reader(0, 0);
    trigger();
    while (free_space() > longint'(post)) samples(1);
    count_before = drop_space_count;
    trigger();
    expect_count(count_before, drop_space_count, "drop for space");
    while (free_space() > 0) samples(1);
    count_before = drop_lost_count;
    samples(3);
    trigger();
    expect_count(count_before, drop_lost_count, "drop on a lost sample");
    drain();
    // Short after the ring-full gap.
    set_settings(pre, post);
    flush_cycle();
    set_reader(0, 0);
    samples(pre + 1);
    trigger();
    while (free_space() > 0) samples(1);
    samples(2);
    set_reader(1000, 1000);
    run_cycle(1'b1, 1'b0, 1'b0);
    while (free_space() == 0) run_cycle(1'b1, 1'b0, 1'b0);
    count_before = short_gap_count;
    samples(1);
    trigger();
    expect_count(count_before, short_gap_count, "short after a gap");
    drain();
    // Free space exactly POST + 1: accepted; its last sample fills the ring and closes it
    // normally, not truncated.
    set_settings(0, post);
    flush_cycle();
    set_reader(0, 0);
    trigger();
    while (free_space() > longint'(post) + 1) samples(1);
    count_before = natural_fill_count;
    trigger();
    samples(post + 2);
    expect_count(count_before, natural_fill_count, "natural last sample filling the ring");
    drain();
    // Ring-full close: an event opened with POST + 4 free, retriggered, closes truncated at the
    // write that fills the ring.
    if (post > 0) begin
      set_settings(0, post);
      flush_cycle();
      set_reader(0, 0);
      trigger();
      while (free_space() > longint'(post) + 4) samples(1);
      count_before = ring_close_count;
      trigger();
      samples(3);
      trigger();
      samples(post + 6);
      expect_count(count_before, ring_close_count, "ring-full close");
      drain();
    end
    // Short after a flush; a flush with an open event discards it; a trigger in a flush clock is
    // discarded with its sample.
    set_settings(pre, post);
    flush_cycle();
    count_before = short_flush_count;
    samples(1);
    trigger();
    expect_count(count_before, short_flush_count, "short after a flush");
    samples(2);
    count_before = discard_count;
    flush_cycle();
    expect_count(count_before, discard_count, "flush of an open event");
    run_cycle(1'b1, 1'b1, 1'b1);
    samples(post + 3);
    // Reset with an open event.
    samples(pre);
    trigger();
    samples(1);
    count_before = reset_open_count;
    run_reset(3);
    expect_count(count_before, reset_open_count, "reset with an open event");
    drain();
  endtask

  function automatic int draw_setting(int maximum);
    int pick = int'(rng.below(8));
    if (pick == 0) return 0;
    if (pick == 1) return maximum;
    if (pick < 5) return int'(rng.below(min_int(maximum, 12) + 1));
    return int'(rng.below(maximum + 1));
  endfunction

  // Random segments: in_valid rate, trigger rate, reader speed and settings drawn per segment;
  // flushes, orphan triggers and resets in operation.
  task automatic random_cases();
    for (int segment = 0; segment < RANDOM_SEGMENTS; segment++) begin
      int valid_permille = (rng.below(3) == 0) ? 1000 : 300 + int'(rng.below(700));
      int trig_permille;
      int length = 200 + int'(rng.below(1000));
      case (rng.below(
          4
      ))
        0: trig_permille = 5;
        1: trig_permille = 30;
        2: trig_permille = 150;
        default: trig_permille = 600;
      endcase
      case (rng.below(
          4
      ))
        0: begin
          // Stopped long enough for the ring to fill.
          set_reader(0, 0);
          length = BUF_SAMPLES + int'(rng.below(BUF_SAMPLES));
        end
        1: set_reader(20, 20);
        2: set_reader(200, 100);
        default: set_reader(1000, 1000);
      endcase
      set_settings(draw_setting(PRE_MAX), draw_setting(POST_MAX));
      if (rng.flip()) flush_cycle();
      for (int index = 0; index < length; index++) begin
        bit valid = int'(rng.below(1000)) < valid_permille;
        bit trig = int'(rng.below(1000)) < trig_permille;
        if (rng.below(3000) == 0) run_reset(1 + int'(rng.below(3)));
        else run_cycle(valid, trig, rng.below(800) == 0);
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    drive_idle();
    settings_all_pre = '0;
    settings_all_post = '0;
    time_now = TIME_W'({rng.next(), rng.next()});
    set_reader(1000, 1000);
    set_settings(0, 0);
    env_reset();
    directed_cases();
    random_cases();
    if (accept_count < 100 || retrigger_count < 100 || drop_fifo_count < 5 ||
        drop_space_count < 5 || drop_lost_count < 5 || cut_count < 2 || ring_close_count < 1 ||
        short_reset_count < 1 || short_flush_count < 5 || short_gap_count < 1 ||
        post_zero_count < 5 || discard_count < 5 || orphan_count < 5 || reset_count < 5 ||
        natural_fill_count < 1 || (SATURATION_REACHABLE && saturated_count < 1))
      fail($sformatf("stimulus too thin: %s", summary()));
    verdict.require_full_run();
    $display("PASS tb_opah_readout_window: %s", summary());
    $finish;
  end

endmodule
