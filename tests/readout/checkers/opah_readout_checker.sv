// opah_readout_checker: concurrent SVA on the opah_readout top, bound into it: every output quiet in
// reset, the stream's words held until taken and quiet while out_valid is low, the stream pins
// changing only at a clock edge, every event exactly the words its header announces with out_last
// on the last, and the stream format. Also the test
// plan's cover points of the write side, the status bank and the flush, read from internal nets.
module opah_readout_checker #(
    parameter  int DATA_W    = opah_readout_pkg::DATA_W_DEFAULT,
    parameter  int MAX_EVENT = opah_readout_pkg::MAX_EVENT_DEFAULT,
    parameter  int COUNT_W   = opah_readout_pkg::COUNT_W_DEFAULT,
    parameter  int TIME_W    = opah_readout_pkg::TIME_W_DEFAULT,
    parameter  int PRE_MAX   = opah_readout_pkg::PRE_MAX_DEFAULT,
    parameter  int POST_MAX  = opah_readout_pkg::POST_MAX_DEFAULT,
    localparam int PRE_W     = opah_readout_pkg::value_w(PRE_MAX),
    localparam int POST_W    = opah_readout_pkg::value_w(POST_MAX),
    localparam int TRIG_W    = opah_readout_pkg::TRIG_COUNT_W
) (
    input logic               clk,
    input logic               rst_n,
    input logic               reset_all_rst_n,
    // pins
    input logic [       31:0] out_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic               out_last,
    input logic               overflow,
    input logic               config_error,
    input logic               trig_orphan,
    input logic [COUNT_W-1:0] events_stored,
    input logic [COUNT_W-1:0] events_dropped,
    // internal nets, for the cover points
    input logic               slot_valid_s1,
    input logic               slot_trig_s1,
    input logic               flush_s1,
    input logic               status_clear_s1,
    input logic               orphan_s1,
    input logic               write_s1,
    input logic               fills_ring_s1,
    input logic [  PRE_W-1:0] pre_len,
    input logic [  PRE_W-1:0] setting_pre,
    input logic [ POST_W-1:0] setting_post,
    input logic               fifo_full,
    input logic               fifo_empty,
    input logic               window_open,
    input logic               window_opening,
    input logic               window_cut,
    input logic               window_end_reached,
    input logic               drop_s1,
    input logic               push_s1,
    input logic [ TRIG_W-1:0] push_trig_count,
    input logic               protect_valid,
    input logic               config_error_s1,
    input logic               pre_over_s1,
    input logic               post_over_s1
);

  localparam int HEADER_WORDS = 3;
  localparam int LEN_W = opah_readout_pkg::LEN_W;
  localparam int HALF_W = opah_readout_pkg::HALF_W;
  localparam logic [TRIG_W-1:0] TRIG_COUNT_MAX = opah_readout_pkg::TRIG_COUNT_MAX;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // Flops start from random values, so the checks start after two clock edges with rst_n low; a
  // run that never gives them fails at the end.
  bit [1:0] reset_edges_seen;
  bit       checks_on;
  initial reset_edges_seen = '0;
  always @(posedge clk) if (!rst_n) reset_edges_seen <= {reset_edges_seen[0], 1'b1};
  assign checks_on = reset_edges_seen[1];

  // The specification's reset release from the pin: the flops leave reset at the second edge with
  // rst_n high, and every output is still 0 in the cycle after that edge.
  logic [1:0] model_sync_q;
  logic       model_run_d_q;
  logic       outputs_quiet;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_sync_q  <= '0;
      model_run_d_q <= 1'b0;
    end else begin
      model_sync_q  <= {model_sync_q[0], 1'b1};
      model_run_d_q <= model_sync_q[1];
    end
  end
  assign outputs_quiet = !rst_n || !model_sync_q[1] || !model_run_d_q;

  // The stream: the index of the word on the pins within its event and the event's word count,
  // from its header (word 0) while the header is on the pins, then held.
  logic             word_taken;
  logic [LEN_W+1:0] word_index_q;
  logic [LEN_W+1:0] event_words_q;
  logic [LEN_W+1:0] event_words_now;
  logic [LEN_W-1:0] header_length;
  logic [LEN_W-1:0] event_length_q;
  logic [LEN_W-1:0] event_length_now;
  logic             header_on_pins;
  logic             last_expected;
  logic             sample_word;
  logic             halves_extended;
  logic             pad_ok;

  assign word_taken = out_valid && out_ready;
  assign header_on_pins = out_valid && (word_index_q == '0);
  assign header_length = out_data[LEN_W-1:0];
  assign event_length_now = header_on_pins ? header_length : event_length_q;
  assign event_words_now = header_on_pins ?
      (LEN_W + 2)'(HEADER_WORDS) + (LEN_W + 2)'(({1'b0, header_length} + 1'b1) >> 1) :
      event_words_q;
  assign last_expected = (word_index_q + 1'b1) == event_words_now;
  assign sample_word = out_valid && (word_index_q >= (LEN_W + 2)'(HEADER_WORDS));
  // Each half of a sample word is a DATA_W sample sign-extended to 16 bits.
  assign halves_extended =
      (out_data[HALF_W-1:DATA_W-1] == '0 || out_data[HALF_W-1:DATA_W-1] == '1) &&
      (out_data[2*HALF_W-1:HALF_W+DATA_W-1] == '0 || out_data[2*HALF_W-1:HALF_W+DATA_W-1] == '1);
  // The last word of an odd length carries one sample: its upper half is zero.
  assign pad_ok = !(last_expected && event_length_now[0]) || out_data[2*HALF_W-1:HALF_W] == '0;

  always_ff @(posedge clk or negedge reset_all_rst_n) begin
    if (!reset_all_rst_n) begin
      word_index_q   <= '0;
      event_words_q  <= '0;
      event_length_q <= '0;
    end else if (word_taken) begin
      event_words_q  <= event_words_now;
      event_length_q <= event_length_now;
      word_index_q   <= last_expected ? '0 : word_index_q + 1'b1;
    end
  end

  // Every output pin is 0 in reset and in the first cycle out of it.
  a_outputs_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!checks_on)
      outputs_quiet |-> {out_data, out_valid, out_last, overflow, config_error, trig_orphan,
                         events_stored, events_dropped} == '0)
  else $error("an output pin is not 0 during reset or in the first cycle out of it");

  // A word on the pins stays, with out_valid high, until it is taken. Only a reset takes it away:
  // disabled by the checker's own release model as well as by rst_n, since a pulse of rst_n that
  // falls and rises between two edges clears the stream with rst_n high at both of them, while the
  // model, cleared by rst_n's falling edge, is low at the next edge. The model, not the block's
  // synchronized reset, so that a fault in the block's own reset still shows here.
  a_out_hold_until_taken :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n || !model_sync_q[1])
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_last
  ))
  else $error("a word on the stream changed or left before it was taken");

  // While out_valid is low, out_data and out_last keep the last word taken.
  a_out_hold_while_idle :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n || !model_sync_q[1])
      !out_valid && model_run_d_q |-> $stable(
      out_data
  ) && $stable(
      out_last
  ))
  else $error("out_data or out_last changed while out_valid was low");

  // Every event is exactly 3 + ceil(L/2) words, L from its header: out_last on the last only.
  a_event_word_count :
  assert property (@(posedge clk) disable iff (!checks_on || !reset_all_rst_n)
      out_valid |-> out_last == last_expected)
  else
    $error(
        "out_last %b on word %0d of an event of %0d words", out_last, word_index_q, event_words_now
    );

  // The first word of each event is a header: marker, zero bits, a length of 1 to MAX_EVENT.
  a_header_marker :
  assert property (@(posedge clk) disable iff (!checks_on || !reset_all_rst_n)
      header_on_pins |-> out_data[31:28] == opah_readout_pkg::HDR_MARKER && out_data[17:11] == '0
      && header_length >= LEN_W'(1) && header_length <= LEN_W'(MAX_EVENT))
  else $error("header word %h: marker, zero field or length wrong", out_data);

  // Word 1 is the stamp's high part, zero-extended.
  a_stamp_high_extended :
  assert property (@(posedge clk) disable iff (!checks_on || !reset_all_rst_n)
      out_valid && word_index_q == (LEN_W + 2)'(1) |-> (out_data >> (TIME_W - 32)) == '0)
  else $error("stamp high word %h has bits above TIME_W", out_data);

  // Sample words: sign-extended halves, the odd tail's upper half zero.
  a_sample_format :
  assert property (@(posedge clk) disable iff (!checks_on || !reset_all_rst_n)
      sample_word |-> halves_extended && pad_ok)
  else $error("sample word %h: a half not sign-extended or the padding not zero", out_data);

  // out_valid never depends on out_ready in the same clock: the stream pins change only at the
  // rising edge of clk or with the reset. out_ready and every other input change after the edge, so
  // a combinational path from them would move a pin between edges.
  realtime edge_time;
  initial edge_time = -1.0;
  always @(posedge clk) edge_time = $realtime;
  always @(out_valid or out_data or out_last) begin
    if (checks_on && rst_n && reset_all_rst_n) begin
      a_out_valid_registered :
      assert ($realtime == edge_time)
      else $error("a stream pin changed between clock edges");
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Cover points of the test plan.

  // What last restarted the history: reset, flush or a lost sample (a ring-full gap).
  typedef enum logic [1:0] {
    RESTART_RESET,
    RESTART_FLUSH,
    RESTART_GAP
  } restart_e;
  restart_e restart_q;
  always_ff @(posedge clk or negedge reset_all_rst_n) begin
    if (!reset_all_rst_n) begin
      restart_q <= RESTART_RESET;
    end else if (flush_s1) begin
      restart_q <= RESTART_FLUSH;
    end else if (slot_valid_s1 && !write_s1) begin
      restart_q <= RESTART_GAP;
    end
  end

  typedef enum int {
    COVER_ACCEPT,
    COVER_DROP_FIFO_FULL,
    COVER_DROP_SPACE,
    COVER_DROP_LOST,
    COVER_RETRIGGER,
    COVER_MAX_EVENT_CUT,
    COVER_RING_FULL_CLOSE,
    COVER_SHORT_AFTER_RESET,
    COVER_SHORT_AFTER_FLUSH,
    COVER_SHORT_AFTER_GAP,
    COVER_TRIG_COUNT_SATURATED,
    COVER_POST_ZERO,
    COVER_FLUSH_STREAMING,
    COVER_FLUSH_OPEN,
    COVER_FLUSH_QUEUED,
    COVER_CLEAR_RACE_OVERFLOW,
    COVER_CLEAR_RACE_CONFIG_ERROR,
    COVER_CLEAR_RACE_TRIG_ORPHAN,
    COVER_CLEAR_RACE_EVENTS_STORED,
    COVER_CLEAR_RACE_EVENTS_DROPPED,
    COVER_EVENTS_STORED_SATURATED,
    COVER_EVENTS_DROPPED_SATURATED,
    COVER_PRE_CLAMPED,
    COVER_POST_CLAMPED,
    COVER_COUNT
  } cover_point_e;

  logic short_open;
  assign short_open = window_opening && (pre_len < setting_pre);

  logic [COVER_COUNT-1:0] cover_now;
  assign cover_now[COVER_ACCEPT] = window_opening;
  assign cover_now[COVER_DROP_FIFO_FULL] = drop_s1 && write_s1 && fifo_full;
  assign cover_now[COVER_DROP_SPACE] = drop_s1 && write_s1 && !fifo_full;
  assign cover_now[COVER_DROP_LOST] = drop_s1 && !write_s1;
  assign cover_now[COVER_RETRIGGER] = window_open && slot_trig_s1 && write_s1;
  assign cover_now[COVER_MAX_EVENT_CUT] = window_cut;
  assign cover_now[COVER_RING_FULL_CLOSE] = push_s1 && fills_ring_s1 && !window_end_reached;
  assign cover_now[COVER_SHORT_AFTER_RESET] = short_open && restart_q == RESTART_RESET;
  assign cover_now[COVER_SHORT_AFTER_FLUSH] = short_open && restart_q == RESTART_FLUSH;
  assign cover_now[COVER_SHORT_AFTER_GAP] = short_open && restart_q == RESTART_GAP;
  assign cover_now[COVER_TRIG_COUNT_SATURATED] = push_s1 && push_trig_count == TRIG_COUNT_MAX;
  assign cover_now[COVER_POST_ZERO] = window_opening && setting_post == '0;
  assign cover_now[COVER_FLUSH_STREAMING] = flush_s1 && protect_valid;
  assign cover_now[COVER_FLUSH_OPEN] = flush_s1 && window_open;
  assign cover_now[COVER_FLUSH_QUEUED] = flush_s1 && !fifo_empty;
  assign cover_now[COVER_CLEAR_RACE_OVERFLOW] = status_clear_s1 && drop_s1;
  assign cover_now[COVER_CLEAR_RACE_CONFIG_ERROR] = status_clear_s1 && config_error_s1;
  assign cover_now[COVER_CLEAR_RACE_TRIG_ORPHAN] = status_clear_s1 && orphan_s1;
  assign cover_now[COVER_CLEAR_RACE_EVENTS_STORED] = status_clear_s1 && push_s1;
  assign cover_now[COVER_CLEAR_RACE_EVENTS_DROPPED] = status_clear_s1 && drop_s1;
  assign cover_now[COVER_EVENTS_STORED_SATURATED] = push_s1 && events_stored == COUNT_MAX;
  assign cover_now[COVER_EVENTS_DROPPED_SATURATED] = drop_s1 && events_dropped == COUNT_MAX;
  assign cover_now[COVER_PRE_CLAMPED] = config_error_s1 && pre_over_s1;
  assign cover_now[COVER_POST_CLAMPED] = config_error_s1 && post_over_s1;

  logic cover_on;
  assign cover_on = checks_on && reset_all_rst_n;

  // The simulator runs no action block of a cover property, so the hits are also counted here.
  int unsigned cover_hits[COVER_COUNT];
  initial cover_hits = '{default: 0};
  always @(posedge clk) begin
    if (cover_on) begin
      for (int point = 0; point < COVER_COUNT; point++) begin
        if (cover_now[point]) cover_hits[point] <= cover_hits[point] + 1;
      end
    end
  end

  c_accept :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_ACCEPT]);
  c_drop_fifo_full :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_DROP_FIFO_FULL]);
  c_drop_space :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_DROP_SPACE]);
  c_drop_lost :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_DROP_LOST]);
  c_retrigger :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_RETRIGGER]);
  c_max_event_cut :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_MAX_EVENT_CUT]);
  c_ring_full_close :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_RING_FULL_CLOSE]);
  c_short_after_reset :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_SHORT_AFTER_RESET]);
  c_short_after_flush :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_SHORT_AFTER_FLUSH]);
  c_short_after_gap :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_SHORT_AFTER_GAP]);
  c_trig_count_saturated :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_TRIG_COUNT_SATURATED]);
  c_post_zero :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_POST_ZERO]);
  c_flush_streaming :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_FLUSH_STREAMING]);
  c_flush_open :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_FLUSH_OPEN]);
  c_flush_queued :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_FLUSH_QUEUED]);
  c_clear_race_overflow :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_CLEAR_RACE_OVERFLOW]);
  c_clear_race_config_error :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_CLEAR_RACE_CONFIG_ERROR]);
  c_clear_race_trig_orphan :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_CLEAR_RACE_TRIG_ORPHAN]);
  c_clear_race_events_stored :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_CLEAR_RACE_EVENTS_STORED]);
  c_clear_race_events_dropped :
  cover property (@(posedge clk) disable iff (!cover_on)
      cover_now[COVER_CLEAR_RACE_EVENTS_DROPPED]);
  c_events_stored_saturated :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_EVENTS_STORED_SATURATED]);
  c_events_dropped_saturated :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_EVENTS_DROPPED_SATURATED]);
  c_pre_clamped :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_PRE_CLAMPED]);
  c_post_clamped :
  cover property (@(posedge clk) disable iff (!cover_on) cover_now[COVER_POST_CLAMPED]);

  final begin
    cover_point_e point;
    if (!checks_on) $error("%m: never two clock edges with rst_n low, nothing was checked");
    point = point.first();
    for (int index = 0; index < COVER_COUNT; index++) begin
      $display("COVER opah_readout_checker %s %0d", point.name(), cover_hits[index]);
      point = point.next();
    end
  end

endmodule
