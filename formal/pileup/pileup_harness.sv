// pileup_harness: formal harness on opah_pileup. It keeps its own line of the pins clocks
// (trigger, flush, restart, the set in force, pre, dead, T) and from it checks, with
// CHECK_DECISION, one decision per trigger of the history POST + 4 clocks after it (none for one
// a flush or reset drops), piled up and vetoed by the rules, its stamp, and quiet outputs in reset;
// with CHECK_COUNTERS, the counters' partition and counting; with LEMMAS, lemmas for k-induction.
module pileup_harness #(
    parameter  int WINDOW_MAX     = 15,
    parameter  int HOLDOFF_MAX    = 15,
    parameter  int COUNT_W        = 6,
    parameter  int TIME_W         = 48,
    parameter  bit CHECK_DECISION = 1,
    parameter  bit CHECK_COUNTERS = 1,
    // 0: no lemmas (for abc pdr, which finds its own invariants)
    parameter  bit LEMMAS         = 1,
    localparam int WINDOW_PIN_W   = $clog2(WINDOW_MAX + 1) + 1,
    localparam int HOLDOFF_PIN_W  = $clog2(HOLDOFF_MAX + 1) + 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_trig,
    input logic                     veto,
    input logic                     flush,
    input logic                     status_clear,
    input logic                     counters_clear,
    input logic                     time_clear,
    input logic [ WINDOW_PIN_W-1:0] pre_window,
    input logic [ WINDOW_PIN_W-1:0] post_window,
    input logic [HOLDOFF_PIN_W-1:0] veto_holdoff
);

  localparam int LATENCY = 4;
  localparam int WINDOW_W = $clog2(WINDOW_MAX + 1);
  localparam int HOLDOFF_W = $clog2(HOLDOFF_MAX + 1);
  localparam int LINE_DEPTH = WINDOW_MAX + 1;
  // Entry i of the harness's line: the pins clock 1 + i before this one. A decision leaves
  // POST + 4 clocks after its trigger, at entry POST + 3.
  localparam int HIST_DEPTH = WINDOW_MAX + LATENCY;
  // Clocks since the last veto clock, stopped one beyond every hold-off.
  localparam int SINCE_MAX = HOLDOFF_MAX + 1;
  localparam int SINCE_W = $clog2(SINCE_MAX + 1);
  // A pins clock's count and clear reach the counters' pins three clocks later (entry 2).
  localparam int COUNT_ENTRY = 2;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  typedef enum int {
    REAL,
    LIVE,
    TRIG,
    ACCEPTED,
    PILEUP,
    VETOED,
    COUNTERS
  } counter_e;

  logic                             decision_valid;
  logic                             decision_pileup;
  logic                             decision_vetoed;
  logic [  TIME_W-1:0]              decision_stamp;
  logic [COUNTERS-1:0][COUNT_W-1:0] count;
  logic                             config_error;

  opah_pileup #(
      .WINDOW_MAX (WINDOW_MAX),
      .HOLDOFF_MAX(HOLDOFF_MAX),
      .COUNT_W    (COUNT_W),
      .TIME_W     (TIME_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_trig        (in_trig),
      .veto           (veto),
      .flush          (flush),
      .status_clear   (status_clear),
      .counters_clear (counters_clear),
      .time_clear     (time_clear),
      .pre_window     (pre_window),
      .post_window    (post_window),
      .veto_holdoff   (veto_holdoff),
      .decision_valid (decision_valid),
      .decision_pileup(decision_pileup),
      .decision_vetoed(decision_vetoed),
      .decision_stamp (decision_stamp),
      .real_time      (count[REAL]),
      .live_time      (count[LIVE]),
      .trig_count     (count[TRIG]),
      .accepted_count (count[ACCEPTED]),
      .pileup_count   (count[PILEUP]),
      .vetoed_count   (count[VETOED]),
      .config_error   (config_error)
  );

  // One pins clock as the specification sees it (all 0 for a clock the block did not register).
  typedef struct packed {
    logic                 running;
    logic                 restart;
    logic                 flush;
    logic                 trig;
    logic                 pre;
    logic                 dead;
    logic                 veto;
    logic                 tclear;
    logic                 cclear;
    logic [WINDOW_W-1:0]  pre_set;
    logic [WINDOW_W-1:0]  post_set;
    logic [HOLDOFF_W-1:0] holdoff_set;
    logic [TIME_W-1:0]    stamp;
  } pins_t;

  // History registers. Their initial values hold in the first proof step only, which is forced
  // into reset; the design's flops start unconstrained, so the base case shows reset clears them.
  logic                                   started_q = 1'b0;
  logic                                   rst_n_d1_q = 1'b0;
  logic                                   rst_n_d2_q = 1'b0;
  pins_t [   HIST_DEPTH-1:0]              hist_q = '0;
  // the last veto clock: how long ago (SINCE_MAX: none, or longer ago than any hold-off) and the
  // hold-off it started
  logic  [      SINCE_W-1:0]              since_veto_q = SINCE_W'(SINCE_MAX);
  logic  [    HOLDOFF_W-1:0]              veto_holdoff_q = '0;
  logic                                   decision_pileup_d1_q = 1'b0;
  logic                                   decision_vetoed_d1_q = 1'b0;
  logic  [       TIME_W-1:0]              decision_stamp_d1_q = '0;
  logic  [     COUNTERS-1:0][COUNT_W-1:0] count_d1_q = '0;
  // for the lemmas: the time base of the clock before, T of the last restart up to the clock
  // before and up to two before, the setting pins of the clock before, the hold-off count
  logic  [       TIME_W-1:0]              time_d1_q = '0;
  logic  [       TIME_W-1:0]              restart_stamp_d1_q = '0;
  logic  [       TIME_W-1:0]              restart_stamp_d2_q = '0;
  logic  [ WINDOW_PIN_W-1:0]              pre_pins_d1_q = '0;
  logic  [ WINDOW_PIN_W-1:0]              post_pins_d1_q = '0;
  logic  [HOLDOFF_PIN_W-1:0]              holdoff_pins_d1_q = '0;
  logic  [    HOLDOFF_W-1:0]              holdoff_left_d1_q = '0;
  logic  [    HOLDOFF_W-1:0]              holdoff_left_d2_q = '0;

  logic                                   running;
  logic                                   running_d1;
  logic                                   restart;
  logic  [       TIME_W-1:0]              time_now;
  pins_t                                  pins_now;
  logic  [    HOLDOFF_W-1:0]              holdoff_left;

  // The block registers the pins of a clock when rst_n was high in it and the two before (the
  // synchronizer's release seen from the pin): the specification's cycle r+1 is the first.
  assign running = rst_n && rst_n_d1_q && rst_n_d2_q;
  assign running_d1 = hist_q[0].running;
  // A restart: the first registered clock after reset, or a flush clock.
  assign restart = running && (!running_d1 || flush);

  // The specification's time base: 0 in reset and in the first clock out of it, then 0 after a
  // time_clear, else one more, modulo 2^TIME_W.
  assign time_now = (!running || !running_d1 || hist_q[0].tclear) ? '0 :
      hist_q[0].stamp + TIME_W'(1);

  always_comb begin
    pins_now         = '0;
    pins_now.running = running;
    pins_now.restart = restart;
    pins_now.flush   = running && flush;
    pins_now.trig    = running && in_trig && !flush;
    pins_now.veto    = running && veto;
    pins_now.tclear  = running && time_clear;
    pins_now.cclear  = running && counters_clear;
    pins_now.stamp   = running ? time_now : '0;
    // the set in force: captured, clamped, from the pins of the last restart clock
    if (restart) begin
      pins_now.pre_set = (int'(pre_window) > WINDOW_MAX) ? WINDOW_W'(WINDOW_MAX) :
          WINDOW_W'(pre_window);
      pins_now.post_set = (int'(post_window) > WINDOW_MAX) ? WINDOW_W'(WINDOW_MAX) :
          WINDOW_W'(post_window);
      pins_now.holdoff_set = (int'(veto_holdoff) > HOLDOFF_MAX) ? HOLDOFF_W'(HOLDOFF_MAX) :
          HOLDOFF_W'(veto_holdoff);
    end else if (running) begin
      pins_now.pre_set     = hist_q[0].pre_set;
      pins_now.post_set    = hist_q[0].post_set;
      pins_now.holdoff_set = hist_q[0].holdoff_set;
    end
    // pre: a trigger of the history 1 .. PRE clocks before; a restart empties the history (the
    // restart clock's own trigger, after reset, is in it)
    if (pins_now.trig && !restart) begin
      logic blocked;
      blocked = 1'b0;
      for (int back = 1; back <= WINDOW_MAX; back++) begin
        if (!blocked && back <= int'(pins_now.pre_set) && hist_q[back-1].trig) begin
          pins_now.pre = 1'b1;
        end
        if (hist_q[back-1].restart) begin
          blocked = 1'b1;
        end
      end
    end
    // dead: veto now, or the last veto clock s lies at most H(s) clocks back
    pins_now.dead = running && (veto || int'(since_veto_q) <= int'(veto_holdoff_q));
  end

  // What is left of the hold-off after this clock's pins have been seen, for the lemmas.
  always_comb begin
    if (int'(since_veto_q) <= int'(veto_holdoff_q)) begin
      holdoff_left = veto_holdoff_q - HOLDOFF_W'(since_veto_q) + HOLDOFF_W'(1);
    end else begin
      holdoff_left = '0;
    end
  end

  always_ff @(posedge clk) begin
    started_q            <= 1'b1;
    rst_n_d1_q           <= rst_n;
    rst_n_d2_q           <= rst_n_d1_q;
    decision_pileup_d1_q <= decision_pileup;
    decision_vetoed_d1_q <= decision_vetoed;
    decision_stamp_d1_q  <= decision_stamp;
    count_d1_q           <= count;
    time_d1_q            <= time_now;
    holdoff_left_d1_q    <= holdoff_left;
    holdoff_left_d2_q    <= holdoff_left_d1_q;
    restart_stamp_d2_q   <= restart_stamp_d1_q;
    if (!running) begin
      hist_q             <= '0;
      since_veto_q       <= SINCE_W'(SINCE_MAX);
      veto_holdoff_q     <= '0;
      restart_stamp_d1_q <= '0;
      restart_stamp_d2_q <= '0;
      pre_pins_d1_q      <= '0;
      post_pins_d1_q     <= '0;
      holdoff_pins_d1_q  <= '0;
    end else begin
      hist_q            <= {hist_q[HIST_DEPTH-2:0], pins_now};
      pre_pins_d1_q     <= pre_window;
      post_pins_d1_q    <= post_window;
      holdoff_pins_d1_q <= veto_holdoff;
      if (restart) begin
        restart_stamp_d1_q <= time_now;
      end
      if (veto) begin
        since_veto_q   <= SINCE_W'(1);
        veto_holdoff_q <= pins_now.holdoff_set;
      end else if (int'(since_veto_q) < SINCE_MAX) begin
        since_veto_q <= since_veto_q + SINCE_W'(1);
      end
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // The decision due now: the trigger of entry i = POST + 3 (its POST), with no flush in its post
  // window (entries 3 .. i - 1); its post flag: a trigger of the history in that window.
  logic  due_valid;
  logic  due_post;
  pins_t due_pins;
  always_comb begin
    due_valid = 1'b0;
    due_post  = 1'b0;
    due_pins  = '0;
    for (int entry = LATENCY - 1; entry < HIST_DEPTH; entry++) begin
      logic flushed;
      logic later_trig;
      flushed    = 1'b0;
      later_trig = 1'b0;
      for (int later = LATENCY - 1; later < entry; later++) begin
        flushed    = flushed | hist_q[later].flush;
        later_trig = later_trig | hist_q[later].trig;
      end
      if (hist_q[entry].trig && int'(hist_q[entry].post_set) + LATENCY - 1 == entry && !flushed)
      begin
        due_valid = 1'b1;
        due_post  = later_trig;
        due_pins  = hist_q[entry];
      end
    end
  end

  if (CHECK_DECISION) begin : g_decision
    always_comb begin
      // one decision per trigger of the history, POST + 4 clocks after it, none otherwise
      a_decision_latency : assert (decision_valid == (running && due_valid));
      if (decision_valid) begin
        // vetoed exactly when its clock was dead; piled up exactly when not and a trigger of the
        // history lies in its windows
        a_decision_vetoed : assert (decision_vetoed == due_pins.dead);
        a_decision_pileup :
        assert (decision_pileup == (!due_pins.dead && (due_pins.pre || due_post)));
        // the stamp is T of its pins clock
        a_decision_stamp : assert (decision_stamp == due_pins.stamp);
      end
      // the flags and the stamp change only with decision_valid
      if (running && running_d1 && !decision_valid) begin
        a_decision_hold :
        assert (decision_pileup == decision_pileup_d1_q &&
            decision_vetoed == decision_vetoed_d1_q && decision_stamp == decision_stamp_d1_q);
      end
      // every output 0 in reset and in the first clock out of it
      if (!running || !running_d1) begin
        a_outputs_reset :
        assert (!decision_valid && !decision_pileup && !decision_vetoed &&
            decision_stamp == '0 && count == '0 && !config_error);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Counters: what lands in this cycle is the pins clock three back (entry 2) counted and cleared,
  // and the decision on the pins now.
  logic [COUNTERS-1:0] counted;
  logic                cleared;
  assign cleared = running && hist_q[COUNT_ENTRY].cclear;
  always_comb begin
    counted[REAL]     = running && hist_q[COUNT_ENTRY].running;
    counted[LIVE]     = running && hist_q[COUNT_ENTRY].running && !hist_q[COUNT_ENTRY].dead;
    counted[TRIG]     = decision_valid;
    counted[ACCEPTED] = decision_valid && !decision_pileup && !decision_vetoed;
    counted[PILEUP]   = decision_valid && decision_pileup;
    counted[VETOED]   = decision_valid && decision_vetoed;
  end

  logic any_saturated;
  always_comb begin
    any_saturated = 1'b0;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      if (count[counter] == COUNT_MAX) begin
        any_saturated = 1'b1;
      end
    end
  end

  // The partition, in integers wide enough for the sum.
  logic [COUNT_W+1:0] category_sum;
  assign category_sum = (COUNT_W + 2)'(count[ACCEPTED]) + (COUNT_W + 2)'(count[PILEUP]) +
      (COUNT_W + 2)'(count[VETOED]);

  if (CHECK_COUNTERS) begin : g_counters
    always_comb begin
      if (!any_saturated) begin
        a_partition : assert (category_sum == (COUNT_W + 2)'(count[TRIG]));
      end
    end
    for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
      always_comb begin
        if (!running) begin
          // every counter 0 in reset
          a_count_reset : assert (count[counter] == '0);
        end else if (cleared) begin
          // a clear leaves 0, or 1 when a count lands on the same edge
          a_count_cleared : assert (count[counter] == (counted[counter] ? COUNT_W'(1) : '0));
        end else if (count_d1_q[counter] == COUNT_MAX) begin
          // all ones stays all ones until a clear: never wraps
          a_count_saturated : assert (count[counter] == COUNT_MAX);
        end else begin
          // one more exactly when its event lands
          a_count_step :
          assert (count[counter] == count_d1_q[counter] + (counted[counter] ? COUNT_W'(1) : '0));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Lemmas for k-induction (proven with the properties, never assumed): the harness's line is
  // consistent with itself, and the block's registers hold what the line says they hold.
  if (LEMMAS) begin : g_lemmas
    // The harness's own line.
    for (genvar entry = 0; entry + 1 < HIST_DEPTH; entry++) begin : g_line
      always_comb begin
        if (!hist_q[entry].running) begin
          l_line_idle : assert (hist_q[entry] == '0 && !hist_q[entry+1].running);
        end else begin
          l_line_restart :
          assert (hist_q[entry].restart == (hist_q[entry].flush || !hist_q[entry+1].running));
          l_line_trig : assert (!(hist_q[entry].trig && hist_q[entry].flush));
          l_line_pre : assert (!hist_q[entry].pre || hist_q[entry].trig);
        end
        if (hist_q[entry].running && !hist_q[entry].restart) begin
          l_line_set :
          assert (hist_q[entry].pre_set == hist_q[entry+1].pre_set &&
              hist_q[entry].post_set == hist_q[entry+1].post_set &&
              hist_q[entry].holdoff_set == hist_q[entry+1].holdoff_set);
          l_line_stamp :
          assert (hist_q[entry].stamp == (hist_q[entry+1].tclear ? '0 :
              hist_q[entry+1].stamp + TIME_W'(1)));
        end
        if (hist_q[entry].running && !hist_q[entry+1].running) begin
          l_line_stamp_first : assert (hist_q[entry].stamp == '0);
        end
      end
    end
    for (genvar entry = 0; entry < HIST_DEPTH; entry++) begin : g_line_range
      always_comb begin
        l_line_range :
        assert (int'(hist_q[entry].pre_set) <= WINDOW_MAX &&
            int'(hist_q[entry].post_set) <= WINDOW_MAX &&
            int'(hist_q[entry].holdoff_set) <= HOLDOFF_MAX);
      end
    end
    always_comb begin
      l_since_range :
      assert (int'(since_veto_q) >= 1 && int'(since_veto_q) <= SINCE_MAX &&
          int'(veto_holdoff_q) <= HOLDOFF_MAX);
      if (running && running_d1) begin
        l_time_d1 : assert (time_d1_q == hist_q[0].stamp);
      end
    end

    // The block's registers.
    pins_t                entry_s1;
    pins_t                entry_s2;
    pins_t                entry_s3;
    logic  [WINDOW_W-1:0] age_expected;
    logic  [WINDOW_W-1:0] blank_expected;
    logic  [  TIME_W-1:0] stamp_expected;
    logic  [         3:0] record_s3_expected;
    logic  [  TIME_W-1:0] restart_time;
    assign entry_s1 = hist_q[0];
    assign entry_s2 = hist_q[1];
    assign entry_s3 = hist_q[COUNT_ENTRY];

    // The age of the latest trigger of the history up to pins clock c - 3, capped; the blank
    // count of the last restart up to c - 3 and its T; the record in s3, of clock c - 3 - POST.
    always_comb begin
      logic found;
      logic blocked;
      age_expected   = WINDOW_W'(WINDOW_MAX);
      blank_expected = '0;
      restart_time   = '0;
      found          = 1'b0;
      blocked        = 1'b0;
      for (int entry = COUNT_ENTRY; entry < COUNT_ENTRY + WINDOW_MAX; entry++) begin
        if (!found && !blocked && hist_q[entry].trig) begin
          age_expected = WINDOW_W'(entry - COUNT_ENTRY);
          found        = 1'b1;
        end
        if (!blocked && hist_q[entry].restart) begin
          blocked = 1'b1;
          if (int'(hist_q[entry].post_set) > entry - COUNT_ENTRY) begin
            blank_expected = hist_q[entry].post_set - WINDOW_W'(entry - COUNT_ENTRY);
            restart_time   = hist_q[entry].stamp;
          end
        end
      end
      record_s3_expected = '0;
      stamp_expected     = '0;
      for (int post = 0; post <= WINDOW_MAX; post++) begin
        if (int'(entry_s3.post_set) == post) begin
          record_s3_expected = {
            hist_q[COUNT_ENTRY+post].trig,
            hist_q[COUNT_ENTRY+post].pre,
            hist_q[COUNT_ENTRY+post].dead,
            hist_q[COUNT_ENTRY+post].tclear
          };
          stamp_expected = hist_q[COUNT_ENTRY+post].stamp;
        end
      end
      if (blank_expected != '0) begin
        stamp_expected = restart_time;
      end
      if (!entry_s3.running) begin
        stamp_expected = '0;
      end
    end

    logic [3:0] record_s3;
    assign record_s3 = u_dut.line_decide_record_s3;

    always_comb begin
      l_time_base : assert (u_dut.time_input_stamp_s0 == time_now);
      if (running) begin
        l_first : assert (u_dut.u_input_stage.input_first_q == !running_d1);
        l_slot_s1 :
        assert (u_dut.input_all_slot_s1.live == entry_s1.running &&
            u_dut.input_all_slot_s1.restart == entry_s1.restart &&
            u_dut.input_all_slot_s1.trig == entry_s1.trig &&
            u_dut.input_all_slot_s1.veto == entry_s1.veto &&
            u_dut.input_all_slot_s1.tclear == entry_s1.tclear &&
            u_dut.input_all_slot_s1.counters_clear == entry_s1.cclear);
        l_slot_s2 :
        assert (u_dut.input_all_slot_s2.live == entry_s2.running &&
            u_dut.input_all_slot_s2.restart == entry_s2.restart &&
            u_dut.input_all_slot_s2.trig == entry_s2.trig &&
            u_dut.input_all_slot_s2.veto == entry_s2.veto &&
            u_dut.input_all_slot_s2.tclear == entry_s2.tclear &&
            u_dut.input_all_slot_s2.counters_clear == entry_s2.cclear);
        l_stamp_s1 : assert (u_dut.input_all_slot_s1.stamp == restart_stamp_d1_q);
        l_stamp_s2 : assert (u_dut.input_all_slot_s2.stamp == restart_stamp_d2_q);
        l_pins_s1 :
        assert (u_dut.u_settings.settings_pre_pins_s1 == pre_pins_d1_q &&
            u_dut.u_settings.settings_post_pins_s1 == post_pins_d1_q &&
            u_dut.u_settings.settings_holdoff_pins_s1 == holdoff_pins_d1_q);
        l_settings :
        assert (u_dut.settings_inspect_pre == entry_s2.pre_set &&
            u_dut.settings_all_post == entry_s2.post_set &&
            u_dut.settings_inspect_holdoff == entry_s2.holdoff_set);
        l_age : assert (u_dut.u_inspect.inspect_age_q == age_expected);
        l_holdoff : assert (u_dut.u_inspect.inspect_holdoff_q == holdoff_left_d2_q);
        l_write_addr : assert (int'(u_dut.u_line.line_write_addr_q) < LINE_DEPTH);
        l_record_s3 : assert (record_s3 == record_s3_expected);
        l_post_s3 : assert (u_dut.u_decide.decide_post_s3 == (age_expected < entry_s3.post_set));
        l_started : assert (u_dut.u_decide.decide_started_q == entry_s3.running);
        l_blank : assert (u_dut.u_decide.decide_blank_q == blank_expected);
        l_stamp_count : assert (u_dut.u_decide.decide_stamp_q == stamp_expected);
      end
    end

    // Word w of the line holds the record written m writes ago, m = 1 .. LINE_DEPTH from the
    // write pointer: the record of entry m + 1 (0 for a clock before the last reset).
    for (genvar word = 0; word < LINE_DEPTH; word++) begin : g_word
      logic [3:0] word_value;
      logic [3:0] word_expected;
      assign word_value = u_dut.u_line.u_ram.g_flops.u_flop_array.g_word[word].g_stored.ram_word_q;
      always_comb begin
        int back;
        back = ((int'(u_dut.u_line.line_write_addr_q) + LINE_DEPTH - word - 1) % LINE_DEPTH) + 1;
        word_expected = '0;
        for (int entry = 2; entry <= LINE_DEPTH + 1; entry++) begin
          if (entry == back + 1) begin
            word_expected = {
              hist_q[entry].trig, hist_q[entry].pre, hist_q[entry].dead, hist_q[entry].tclear
            };
          end
        end
        if (running) begin
          l_word : assert (word_value == word_expected);
        end
      end
    end
  end

  // The cases the proof speaks of occur.
  always_comb begin
    if (running) begin
      c_accepted : cover (decision_valid && !decision_pileup && !decision_vetoed);
      c_pileup_pre_only : cover (decision_valid && due_pins.pre && !due_post && !due_pins.dead);
      c_pileup_post_only : cover (decision_valid && !due_pins.pre && due_post && !due_pins.dead);
      c_pileup_both : cover (decision_valid && due_pins.pre && due_post && !due_pins.dead);
      c_vetoed_neighbour : cover (decision_valid && decision_vetoed && (due_pins.pre || due_post));
      c_decision_at_flush : cover (decision_valid && flush);
      c_stamp_across_clear : cover (decision_valid && decision_stamp > time_now);
      c_saturated_count : cover (count_d1_q[TRIG] == COUNT_MAX && counted[TRIG] && !cleared);
      c_clear_with_count : cover (cleared && counted[TRIG] && count_d1_q[TRIG] != '0);
      c_live_stops : cover (counted[REAL] && !counted[LIVE]);
    end
  end

endmodule
