// tb_opah_pileup_inspect: unit bench of the inspection against the specification's rules (Rules,
// Inspect) kept as the list of the history's trigger clocks and the last veto clock, not an age
// register: pre(s), the post flag (a trigger in the POST clocks up to s) and dead(s) by the
// hold-off rule. Slots as the block gives them: none for two clocks after reset, then one every
// clock, the first a restart; the settings change only at restarts.
module tb_opah_pileup_inspect #(
    parameter int WINDOW_MAX  = opah_pileup_pkg::WINDOW_MAX_DEFAULT,
    parameter int HOLDOFF_MAX = opah_pileup_pkg::HOLDOFF_MAX_DEFAULT,
    parameter int SEED        = 1
) (
    // High once this parameter set's run has passed; the set bench ends the simulation.
    output bit done
);

  import tb_xorshift_pkg::*;
  import tb_verdict_pkg::*;

  localparam int WINDOW_W = opah_pileup_pkg::value_w(WINDOW_MAX);
  localparam int HOLDOFF_W = opah_pileup_pkg::value_w(HOLDOFF_MAX);
  // A gap longer than the age register could count without its cap.
  localparam int LONG_GAP = (1 << WINDOW_W) + 2;
  localparam int HALF_PERIOD = 5;
  localparam int DRIVE_DELAY = 1;
  localparam int SETTLE_DELAY = 1;
  localparam int CHECK_DELAY = 2 * HALF_PERIOD - 2;
  localparam int RANDOM_CYCLES = 60000 + 30 * (WINDOW_MAX + HOLDOFF_MAX);
  localparam longint WATCHDOG_CYCLES = 4 * RANDOM_CYCLES;

  logic                                     clk;
  logic                                     rst_n;
  logic                                     live;
  logic                                     restart;
  logic                                     trig;
  logic                                     veto;
  logic                                     tclear;
  logic                     [ WINDOW_W-1:0] pre_set;
  logic                     [ WINDOW_W-1:0] post_set;
  logic                     [HOLDOFF_W-1:0] holdoff_set;
  logic                                     write;
  opah_pileup_pkg::record_t                 record;
  logic                                     post_flag;
  logic                                     alive;

  opah_pileup_inspect #(
      .WINDOW_MAX (WINDOW_MAX),
      .HOLDOFF_MAX(HOLDOFF_MAX)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .input_inspect_live_s2    (live),
      .input_inspect_restart_s2 (restart),
      .input_inspect_trig_s2    (trig),
      .input_inspect_veto_s2    (veto),
      .input_inspect_tclear_s2  (tclear),
      .settings_inspect_pre     (pre_set),
      .settings_all_post        (post_set),
      .settings_inspect_holdoff (holdoff_set),
      .inspect_line_write_s2    (write),
      .inspect_line_record_s2   (record),
      .inspect_decide_post_s2   (post_flag),
      .inspect_counters_alive_s2(alive)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  xorshift32 rng = new(32'h1a5e_c70d ^ SEED);
  bench_verdict verdict = new(
      $sformatf("tb_opah_pileup_inspect (WINDOW_MAX %0d, HOLDOFF_MAX %0d)", WINDOW_MAX, HOLDOFF_MAX)
  );

  // The reference: clock numbers of the slots since reset, the history's trigger clocks (only
  // those WINDOW_MAX or fewer back can matter), the last veto clock and the hold-off it started,
  // and the set in force.
  longint slot_clock;
  longint history[$];
  // the latest trigger of the history however far back, or -1
  longint last_trigger_clock;
  bit veto_seen;
  longint last_veto_clock;
  int last_veto_holdoff;
  int pre_now;
  int post_now;
  int holdoff_now;
  // Slots still to come without a slot after a reset (the block's first two clocks).
  int empty_slots;

  longint cycle_count = 0;
  longint slot_count = 0;
  longint trig_count = 0;
  longint reset_count = 0;
  longint restart_count = 0;
  // Corner cases reached, as the test plan names them.
  longint pre_minus_one = 0;
  longint pre_on = 0;
  longint pre_plus_one = 0;
  longint pre_zero_next = 0;
  longint pre_max_on = 0;
  longint post_minus_one = 0;
  longint post_on = 0;
  longint post_plus_one = 0;
  longint post_zero = 0;
  longint post_max_on = 0;
  longint long_gaps = 0;
  longint restart_cut = 0;
  longint holdoff_last = 0;
  longint holdoff_after = 0;
  longint holdoff_zero_veto = 0;
  longint holdoff_max_load = 0;
  longint veto_in_holdoff = 0;
  longint restart_in_holdoff = 0;

  // A directed setting, within the parameter set's range.
  function automatic int window(int value);
    return (value > WINDOW_MAX) ? WINDOW_MAX : value;
  endfunction

  function automatic int holdoff(int value);
    return (value > HOLDOFF_MAX) ? HOLDOFF_MAX : value;
  endfunction

  function automatic void fail(string what);
    verdict.fail(cycle_count, what);
  endfunction

  // A window or hold-off at the ends of its range, next to them, or anywhere.
  function automatic int random_setting(int max_value);
    case (rng.below(
        7
    ))
      0: return 0;
      1: return 1;
      2: return max_value;
      3: return (max_value > 1) ? max_value - 1 : max_value;
      4: return (max_value > 2) ? 2 : max_value;
      default: return int'(rng.below(max_value + 1));
    endcase
  endfunction

  // The latest trigger of the history before clock n, or -1.
  function automatic longint latest_trigger();
    return (history.size() == 0) ? -1 : history[history.size()-1];
  endfunction

  // One slot (or, with empty_slots, a clock without one): inputs just after the edge, the outputs
  // compared at once and again just before the next edge, then the reference takes the edge.
  task automatic run_slot(bit restart_now, bit trig_now, bit veto_now, int pre_value,
                          int post_value, int holdoff_value);
    bit expect_pre;
    bit expect_post;
    bit expect_dead;
    bit tclear_now;
    longint latest;
    opah_pileup_pkg::record_t expect_record;
    bit live_now = (empty_slots == 0);
    if (!live_now) begin
      restart_now = 1'b0;
      trig_now = 1'b0;
      veto_now = 1'b0;
      pre_value = 0;
      post_value = 0;
      holdoff_value = 0;
      empty_slots--;
    end
    tclear_now = live_now && rng.below(8) == 0;
    @(posedge clk);
    #(DRIVE_DELAY);
    live = live_now;
    restart = restart_now;
    trig = trig_now;
    veto = veto_now;
    tclear = tclear_now;
    pre_set = WINDOW_W'(pre_value);
    post_set = WINDOW_W'(post_value);
    holdoff_set = HOLDOFF_W'(holdoff_value);
    // The reference for this clock.
    expect_pre = 1'b0;
    expect_post = 1'b0;
    expect_dead = 1'b0;
    latest = -1;
    if (live_now) begin
      if (restart_now) begin
        if (history.size() != 0 && slot_clock - latest_trigger() <= WINDOW_MAX) restart_cut++;
        history.delete();
        last_trigger_clock = -1;
        pre_now = pre_value;
        post_now = post_value;
        holdoff_now = holdoff_value;
        restart_count++;
        if (veto_seen && slot_clock - last_veto_clock <= last_veto_holdoff) restart_in_holdoff++;
      end
      if (pre_value != pre_now || post_value != post_now || holdoff_value != holdoff_now)
        fail("bench: the settings changed outside a restart");
      latest = latest_trigger();
      if (trig_now) begin
        foreach (history[index]) begin
          if (slot_clock - history[index] <= pre_now) expect_pre = 1'b1;
        end
      end
      expect_dead = veto_now || (veto_seen && slot_clock - last_veto_clock <= last_veto_holdoff);
      // The post flag covers the POST clocks up to this one, this clock's trigger included.
      if (trig_now && post_now > 0) expect_post = 1'b1;
      foreach (history[index]) begin
        if (slot_clock - history[index] < post_now) expect_post = 1'b1;
      end
    end
    expect_record.trig   = trig_now;
    expect_record.pre    = expect_pre;
    expect_record.dead   = expect_dead;
    expect_record.tclear = tclear_now;
    #(SETTLE_DELAY);
    check_outputs("after the inputs", live_now, expect_record, expect_post);
    #(CHECK_DELAY - DRIVE_DELAY - SETTLE_DELAY);
    check_outputs("before the edge", live_now, expect_record, expect_post);
    // Corner cases of this slot.
    if (live_now) begin
      if (trig_now && latest >= 0) begin
        longint spacing = slot_clock - latest;
        if (pre_now >= 2 && spacing == pre_now - 1) pre_minus_one++;
        if (pre_now >= 1 && spacing == pre_now) pre_on++;
        if (spacing == pre_now + 1) pre_plus_one++;
        if (pre_now == 0 && spacing == 1) pre_zero_next++;
        if (pre_now == WINDOW_MAX && spacing == WINDOW_MAX) pre_max_on++;
      end
      if (trig_now && last_trigger_clock >= 0 && slot_clock - last_trigger_clock >= LONG_GAP)
        long_gaps++;
      if (latest >= 0 && !trig_now) begin
        longint age = slot_clock - latest;
        if (post_now >= 2 && age == post_now - 1) post_minus_one++;
        if (post_now >= 1 && age == post_now) post_on++;
        if (post_now >= 1 && age == post_now + 1) post_plus_one++;
        if (post_now == WINDOW_MAX && age == WINDOW_MAX - 1) post_max_on++;
      end
      if (post_now == 0 && trig_now) post_zero++;
      if (veto_seen && !veto_now && trig_now) begin
        if (slot_clock - last_veto_clock == last_veto_holdoff) holdoff_last++;
        if (slot_clock - last_veto_clock == last_veto_holdoff + 1) holdoff_after++;
      end
      if (veto_now && holdoff_now == 0) holdoff_zero_veto++;
      if (veto_now && holdoff_now == HOLDOFF_MAX) holdoff_max_load++;
      if (veto_now && veto_seen && slot_clock - last_veto_clock > 1 &&
          slot_clock - last_veto_clock <= last_veto_holdoff)
        veto_in_holdoff++;
      // The edge: the history and the veto move on.
      if (trig_now) begin
        history.push_back(slot_clock);
        last_trigger_clock = slot_clock;
        trig_count++;
      end
      while (history.size() != 0 && slot_clock - history[0] > WINDOW_MAX)
      void'(history.pop_front());
      if (veto_now) begin
        veto_seen = 1'b1;
        last_veto_clock = slot_clock;
        last_veto_holdoff = holdoff_now;
      end
      slot_clock++;
      slot_count++;
    end
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "FAIL tb_opah_pileup_inspect: cycle watchdog");
  endtask

  task automatic check_outputs(string when, bit live_now, opah_pileup_pkg::record_t expect_record,
                               bit expect_post);
    if (write !== live_now) fail($sformatf("%s: write %b, slot %b", when, write, live_now));
    if (record !== expect_record)
      fail($sformatf(
           "%s: record {trig pre dead tclear} %b, expected %b (PRE %0d, HOLDOFF %0d)",
           when,
           record,
           expect_record,
           pre_now,
           holdoff_now
           ));
    if (post_flag !== expect_post)
      fail($sformatf(
           "%s: post flag %b, expected %b (POST %0d)", when, post_flag, expect_post, post_now));
    if (alive !== (live_now && !expect_record.dead))
      fail($sformatf("%s: alive %b, slot %b dead %b", when, alive, live_now, expect_record.dead));
  endtask

  // Reset in the middle of a clock: the record's dead flag and every output 0 at once, whatever the
  // inputs do; released in the middle of a later clock, then the block's two empty slots.
  task automatic run_reset(int cycles);
    reset_count++;
    @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b0;
    history.delete();
    last_trigger_clock = -1;
    veto_seen = 1'b0;
    for (int index = 0; index < cycles; index++) begin
      live = 1'b0;
      restart = 1'b0;
      trig = 1'b0;
      veto = 1'b0;
      tclear = 1'b0;
      #(SETTLE_DELAY);
      if (write !== 1'b0 || record !== '0 || post_flag !== 1'b0 || alive !== 1'b0)
        fail("in reset: an output is not 0");
      cycle_count++;
      @(posedge clk);
      #(DRIVE_DELAY);
    end
    rst_n = 1'b1;
    empty_slots = 2;
  endtask

  // A restart with a new set; after a flush its own trigger is 0, after reset it may be 1.
  task automatic restart_with(int pre_value, int post_value, int holdoff_value, bit trig_now,
                              bit veto_now);
    if (empty_slots != 0) begin
      while (empty_slots != 0) run_slot(1'b0, 1'b0, 1'b0, 0, 0, 0);
    end
    run_slot(1'b1, trig_now, veto_now, pre_value, post_value, holdoff_value);
  endtask

  task automatic slot(bit trig_now, bit veto_now);
    run_slot(1'b0, trig_now, veto_now, pre_now, post_now, holdoff_now);
  endtask

  task automatic idle(int clocks);
    repeat (clocks) slot(1'b0, 1'b0);
  endtask

  task automatic directed_cases();
    // After reset: the restart slot carries the reset clock's trigger.
    restart_with(window(2), window(3), holdoff(2), 1'b1, 1'b0);
    slot(1'b1, 1'b0);
    idle(WINDOW_MAX + 2);
    // Pairs at every spacing around PRE and POST, at several settings.
    for (int round = 0; round < 6; round++) begin
      int pre_value = (round == 0) ? 0 : (round == 1) ? 1 : (round == 2) ? WINDOW_MAX :
          random_setting(
          WINDOW_MAX
      );
      int post_value = (round == 3) ? 0 : (round == 4) ? WINDOW_MAX : random_setting(WINDOW_MAX);
      restart_with(pre_value, post_value, random_setting(HOLDOFF_MAX), 1'b0, 1'b0);
      for (int base = 0; base < 2; base++) begin
        int value = (base == 0) ? pre_value : post_value;
        for (int spacing = value - 1; spacing <= value + 1; spacing++) begin
          if (spacing >= 1) begin
            slot(1'b1, 1'b0);
            idle(spacing - 1);
            slot(1'b1, 1'b0);
            idle(WINDOW_MAX + 1);
          end
        end
      end
    end
    // A gap longer than the age register counts, at PRE and POST WINDOW_MAX.
    restart_with(WINDOW_MAX, WINDOW_MAX, 0, 1'b0, 1'b0);
    for (int round = 0; round < 3; round++) begin
      slot(1'b1, 1'b0);
      idle(WINDOW_MAX - 1);
      slot(1'b1, 1'b0);
      idle(WINDOW_MAX);
    end
    slot(1'b1, 1'b0);
    idle(LONG_GAP);
    slot(1'b1, 1'b0);
    idle(LONG_GAP + 3);
    // A restart cuts the history: a trigger just before it is no neighbour after it.
    restart_with(WINDOW_MAX, WINDOW_MAX, 1, 1'b0, 1'b0);
    slot(1'b1, 1'b0);
    restart_with(WINDOW_MAX, WINDOW_MAX, 1, 1'b0, 1'b0);
    slot(1'b1, 1'b0);
    idle(2);
    // Veto: one clock at HOLDOFF 0; HOLDOFF_MAX with triggers on the last dead clock and the one
    // after; a veto again inside the hold-off; a restart inside a hold-off keeps its length.
    restart_with(1, 1, 0, 1'b0, 1'b0);
    slot(1'b0, 1'b1);
    slot(1'b1, 1'b0);
    idle(3);
    restart_with(1, 1, HOLDOFF_MAX, 1'b0, 1'b0);
    slot(1'b0, 1'b1);
    idle(HOLDOFF_MAX - 1);
    slot(1'b1, 1'b0);
    slot(1'b1, 1'b0);
    idle(3);
    slot(1'b0, 1'b1);
    idle(HOLDOFF_MAX / 2);
    slot(1'b0, 1'b1);
    idle(HOLDOFF_MAX - 1);
    slot(1'b1, 1'b0);
    slot(1'b1, 1'b0);
    slot(1'b0, 1'b1);
    restart_with(1, 1, 0, 1'b0, 1'b0);
    idle(HOLDOFF_MAX - 2);
    slot(1'b1, 1'b0);
    slot(1'b1, 1'b0);
    slot(1'b0, 1'b1);
    slot(1'b1, 1'b0);
    idle(3);
    // Reset during a hold-off and with triggers in the history.
    restart_with(WINDOW_MAX, WINDOW_MAX, HOLDOFF_MAX, 1'b0, 1'b0);
    slot(1'b1, 1'b1);
    slot(1'b1, 1'b0);
    run_reset(2);
    restart_with(WINDOW_MAX, WINDOW_MAX, HOLDOFF_MAX, 1'b1, 1'b0);
    idle(3);
  endtask

  // Random phases of trigger and veto density; restarts with new settings (a flush drops its own
  // trigger) and resets.
  task automatic random_cases();
    int trig_permille = 100;
    int veto_permille = 10;
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      if (index % 300 == 0) begin
        int windows = pre_now + post_now + 1;
        case (rng.below(
            5
        ))
          0: trig_permille = 1000 / windows;
          1: trig_permille = 300;
          2: trig_permille = 20;
          3: trig_permille = 1000;
          default: trig_permille = int'(rng.below(1001));
        endcase
        veto_permille = (rng.below(3) == 0) ? 0 : int'(rng.below(60));
      end
      if (rng.below(8000) == 0) begin
        run_reset(1 + int'(rng.below(3)));
        restart_with(random_setting(WINDOW_MAX), random_setting(WINDOW_MAX), random_setting(
                     HOLDOFF_MAX), rng.flip(), rng.below(10) == 0);
      end else if (rng.below(250) == 0) begin
        restart_with(random_setting(WINDOW_MAX), random_setting(WINDOW_MAX), random_setting(
                     HOLDOFF_MAX), 1'b0, int'(rng.below(1000)) < veto_permille);
      end else begin
        slot(int'(rng.below(1000)) < trig_permille, int'(rng.below(1000)) < veto_permille);
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    done = 1'b0;
    live = 1'b0;
    restart = 1'b0;
    trig = 1'b0;
    veto = 1'b0;
    tclear = 1'b0;
    pre_set = '0;
    post_set = '0;
    holdoff_set = '0;
    slot_clock = 0;
    last_trigger_clock = -1;
    veto_seen = 1'b0;
    last_veto_clock = 0;
    last_veto_holdoff = 0;
    pre_now = 0;
    post_now = 0;
    holdoff_now = 0;
    empty_slots = 0;
    // Out of the random initial state: two edges in reset, released mid-clock.
    repeat (2) @(posedge clk);
    run_reset(1);
    directed_cases();
    random_cases();
    // Spacing PRE - 1 and POST - 1 need a window of 2 or more, a veto inside a hold-off after the
    // veto clock's successor a hold-off of 2 or more.
    if ((WINDOW_MAX >= 2 && (pre_minus_one < 10 || post_minus_one < 10 || post_max_on < 2)) ||
        pre_on < 10 || pre_plus_one < 10 || pre_zero_next < 10 || pre_max_on < 2 ||
        post_on < 10 || post_plus_one < 10 || post_zero < 10 || long_gaps < 2 ||
        restart_cut < 5 || holdoff_last < 5 || holdoff_after < 5 || holdoff_zero_veto < 5 ||
        holdoff_max_load < 2 || (HOLDOFF_MAX >= 2 && veto_in_holdoff < 5) ||
        restart_in_holdoff < 2 || reset_count < 3)
      fail($sformatf(
           {
             "stimulus too thin: pre %0d %0d %0d %0d %0d post %0d %0d %0d %0d %0d gaps %0d ",
             "cut %0d hold-off %0d %0d %0d %0d %0d %0d resets %0d"
           },
           pre_minus_one,
           pre_on,
           pre_plus_one,
           pre_zero_next,
           pre_max_on,
           post_minus_one,
           post_on,
           post_plus_one,
           post_zero,
           post_max_on,
           long_gaps,
           restart_cut,
           holdoff_last,
           holdoff_after,
           holdoff_zero_veto,
           holdoff_max_load,
           veto_in_holdoff,
           restart_in_holdoff,
           reset_count
           ));
    verdict.require_full_run();
    $display("%s", {$sformatf
                    ("PASS tb_opah_pileup_inspect: WINDOW_MAX %0d HOLDOFF_MAX %0d seed %0d: ",
                     WINDOW_MAX, HOLDOFF_MAX, SEED),
                    $sformatf("%0d cycles, %0d slots, %0d triggers, %0d restarts, %0d resets; ",
                              cycle_count, slot_count, trig_count, restart_count, reset_count),
                    $sformatf("pre at spacing PRE - 1, PRE, PRE + 1: %0d, %0d, %0d; ",
                              pre_minus_one, pre_on, pre_plus_one),
                    $sformatf("post at age POST - 1, POST, POST + 1: %0d, %0d, %0d; ",
                              post_minus_one, post_on, post_plus_one),
                    $sformatf("PRE 0 next clock %0d, POST 0 %0d, PRE at WINDOW_MAX %0d, ",
                              pre_zero_next, post_zero, pre_max_on),
                    $sformatf("POST at WINDOW_MAX %0d, gaps past the age counter %0d, ",
                              post_max_on, long_gaps),
                    $sformatf("history cut by a restart %0d; hold-off last clock %0d, after %0d, ",
                              restart_cut, holdoff_last, holdoff_after),
                    $sformatf("HOLDOFF 0 veto %0d, HOLDOFF_MAX %0d, veto in hold-off %0d, ",
                              holdoff_zero_veto, holdoff_max_load, veto_in_holdoff),
                    $sformatf("restart in hold-off %0d", restart_in_holdoff)});
    done = 1'b1;
  end

endmodule
