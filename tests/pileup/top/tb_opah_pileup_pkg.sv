// tb_opah_pileup_pkg: classes of the opah_pileup top-level bench: vector and trigger-list readers,
// pin driver, pin monitor, scoreboard (every expected output every cycle) and the meter, which
// rebuilds the specification's rules from the input pins alone and checks every decision, its
// latency, its stamp, the counters and config_error against them.
package tb_opah_pileup_pkg;
  import tb_text_pkg::*;

  // One clock cycle of a case: the 10 driven inputs then the 11 expected outputs, in file order.
  typedef struct {
    longint unsigned rst_n;
    longint unsigned in_trig;
    longint unsigned veto;
    longint unsigned flush;
    longint unsigned status_clear;
    longint unsigned counters_clear;
    longint unsigned time_clear;
    longint unsigned pre_window;
    longint unsigned post_window;
    longint unsigned veto_holdoff;
    longint unsigned decision_valid;
    longint unsigned decision_pileup;
    longint unsigned decision_vetoed;
    longint unsigned decision_stamp;
    longint unsigned real_time;
    longint unsigned live_time;
    longint unsigned trig_count;
    longint unsigned accepted_count;
    longint unsigned pileup_count;
    longint unsigned vetoed_count;
    longint unsigned config_error;
  } pin_vector_t;

  localparam string FIELD_NAMES = {
    "rst_n in_trig veto flush status_clear counters_clear time_clear pre_window post_window ",
    "veto_holdoff decision_valid decision_pileup decision_vetoed decision_stamp real_time ",
    "live_time trig_count accepted_count pileup_count vetoed_count config_error"
  };

  // The block's parameters as the bench was built with them, and the pin widths they give.
  typedef struct {
    int window_max;
    int holdoff_max;
    int count_w;
    int time_w;
    int window_pin_w;
    int holdoff_pin_w;
    int decision_lat;
  } params_t;

  function automatic string params_line(params_t params);
    return $sformatf(
        "# Params(WINDOW_MAX=%0d, HOLDOFF_MAX=%0d, COUNT_W=%0d, TIME_W=%0d)",
        params.window_max,
        params.holdoff_max,
        params.count_w,
        params.time_w
    );
  endfunction

  function automatic longint unsigned width_mask(int width);
    return width >= 64 ? ~64'd0 : (64'd1 << width) - 1;
  endfunction

  // Reads a <case>.vec file (tb_vector_pkg::vector_reader: every field hexadecimal and within
  // its port width).
  class vector_file extends tb_vector_pkg::vector_reader #(pin_vector_t);
    virtual function automatic pin_vector_t unpack(longint unsigned field_values[]);
      pin_vector_t row;
      row.rst_n = field_values[0];
      row.in_trig = field_values[1];
      row.veto = field_values[2];
      row.flush = field_values[3];
      row.status_clear = field_values[4];
      row.counters_clear = field_values[5];
      row.time_clear = field_values[6];
      row.pre_window = field_values[7];
      row.post_window = field_values[8];
      row.veto_holdoff = field_values[9];
      row.decision_valid = field_values[10];
      row.decision_pileup = field_values[11];
      row.decision_vetoed = field_values[12];
      row.decision_stamp = field_values[13];
      row.real_time = field_values[14];
      row.live_time = field_values[15];
      row.trig_count = field_values[16];
      row.accepted_count = field_values[17];
      row.pileup_count = field_values[18];
      row.vetoed_count = field_values[19];
      row.config_error = field_values[20];
      return row;
    endfunction

    function automatic void load(string path, params_t params);
      expect_format("# Params(", params_line(params), "# rst_n ", "# ", FIELD_NAMES,
                    '{
                        1,
                        1,
                        1,
                        1,
                        1,
                        1,
                        1,
                        params.window_pin_w,
                        params.window_pin_w,
                        params.holdoff_pin_w,
                        1,
                        1,
                        1,
                        params.time_w,
                        params.count_w,
                        params.count_w,
                        params.count_w,
                        params.count_w,
                        params.count_w,
                        params.count_w,
                        1
                    });
      read(path);
    endfunction
  endclass

  // One trigger of the model's <case>.trig, in pins order: its pins cycle, the POST it was
  // inspected with, and its fate: D decided, F dropped by a flush, R dropped by a reset.
  typedef struct {
    int unsigned cycle;
    int unsigned post;
    byte         fate;
  } trig_line_t;

  class trig_file;
    trig_line_t triggers[$];

    function automatic void load(string path, params_t params);
      int         file;
      int         line_number;
      int         fields;
      string      line;
      string      fate;
      bit         params_seen;
      trig_line_t row;
      file = $fopen(path, "r");
      if (file == 0) $fatal(1, "cannot open trigger list %s", path);
      line_number = 0;
      params_seen = 1'b0;
      while ($fgets(
          line, file
      ) != 0) begin
        line_number++;
        if (line.len() == 0 || line[0] == "\n") continue;
        if (line[0] == "#") begin
          if (line.len() >= 9 && line.substr(0, 8) == "# Params(") begin
            if (trim_line(line) != params_line(params)) begin
              $fatal(1, "%s:%0d: trigger list for another parameter set", path, line_number);
            end
            params_seen = 1'b1;
          end
          continue;
        end
        if (!params_seen)
          $fatal(1, "%s:%0d: trigger line before the parameter line", path, line_number);
        fields = $sscanf(line, "%d %d %s", row.cycle, row.post, fate);
        if (fields != 3 || count_tokens(
                line
            ) != 3 || fate.len() != 1 || !(fate == "D" || fate == "F" || fate == "R")) begin
          $fatal(1, "%s:%0d: not '<cycle> <POST> <D|F|R>': '%s'", path, line_number, trim_line(line
                 ));
        end
        if (int'(row.post) > params.window_max) begin
          $fatal(1, "%s:%0d: POST %0d above WINDOW_MAX", path, line_number, row.post);
        end
        if (triggers.size() != 0 && row.cycle <= triggers[$].cycle) begin
          $fatal(1, "%s:%0d: trigger cycles not increasing", path, line_number);
        end
        row.fate = fate[0];
        triggers.push_back(row);
      end
      $fclose(file);
      if (!params_seen) $fatal(1, "%s: no parameter line", path);
    endfunction
  endclass

  // Drives the 10 inputs of a cycle just after the rising edge that starts it. rst_n is
  // asynchronous: a falling rst_n is driven in the middle of its cycle, a rising one with the rest.
  class pin_driver #(
      int WINDOW_PIN_W  = 11,
      int HOLDOFF_PIN_W = 11,
      int COUNT_W       = 32,
      int TIME_W        = 48
  );
    virtual tb_opah_pileup_if #(
        .WINDOW_PIN_W (WINDOW_PIN_W),
        .HOLDOFF_PIN_W(HOLDOFF_PIN_W),
        .COUNT_W      (COUNT_W),
        .TIME_W       (TIME_W)
    ) vif;

    function new(virtual tb_opah_pileup_if #(
                 .WINDOW_PIN_W (WINDOW_PIN_W),
                 .HOLDOFF_PIN_W(HOLDOFF_PIN_W),
                 .COUNT_W      (COUNT_W),
                 .TIME_W       (TIME_W)
                 ) pins);
      vif = pins;
    endfunction

    // Before the first edge: every input idle and one falling rst_n edge over the random state.
    task automatic power_on();
      vif.rst_n = 1'b1;
      vif.in_trig = 1'b0;
      vif.veto = 1'b0;
      vif.flush = 1'b0;
      vif.status_clear = 1'b0;
      vif.counters_clear = 1'b0;
      vif.time_clear = 1'b0;
      vif.pre_window = '0;
      vif.post_window = '0;
      vif.veto_holdoff = '0;
      #1;
      vif.rst_n = 1'b0;
    endtask

    // Called at the rising edge that starts the cycle; returns in the middle of the cycle.
    task automatic drive(pin_vector_t vec, realtime skew, realtime half_period);
      #(skew);
      vif.in_trig = vec.in_trig[0];
      vif.veto = vec.veto[0];
      vif.flush = vec.flush[0];
      vif.status_clear = vec.status_clear[0];
      vif.counters_clear = vec.counters_clear[0];
      vif.time_clear = vec.time_clear[0];
      vif.pre_window = WINDOW_PIN_W'(vec.pre_window);
      vif.post_window = WINDOW_PIN_W'(vec.post_window);
      vif.veto_holdoff = HOLDOFF_PIN_W'(vec.veto_holdoff);
      if (vec.rst_n[0]) vif.rst_n = 1'b1;
      #(half_period - skew);
      if (!vec.rst_n[0]) vif.rst_n = 1'b0;
    endtask

    // A cycle whose rst_n low is a pulse inside it: the inputs as drive() gives them, rst_n kept
    // high until delay after the falling clock edge and then driven low; returns there.
    task automatic drive_pulse(pin_vector_t vec, realtime skew, realtime half_period,
                               realtime delay);
      pin_vector_t high;
      high = vec;
      high.rst_n = 1;
      drive(high, skew, half_period);
      #(delay);
      vif.rst_n = 1'b0;
    endtask

    // The end of the pulse: rst_n high again, before the next rising edge.
    task automatic end_pulse();
      vif.rst_n = 1'b1;
    endtask
  endclass

  // Samples every pin, inputs included, just before the rising edge that ends the cycle.
  class pin_monitor #(
      int WINDOW_PIN_W  = 11,
      int HOLDOFF_PIN_W = 11,
      int COUNT_W       = 32,
      int TIME_W        = 48
  );
    virtual tb_opah_pileup_if #(
        .WINDOW_PIN_W (WINDOW_PIN_W),
        .HOLDOFF_PIN_W(HOLDOFF_PIN_W),
        .COUNT_W      (COUNT_W),
        .TIME_W       (TIME_W)
    ) vif;

    function new(virtual tb_opah_pileup_if #(
                 .WINDOW_PIN_W (WINDOW_PIN_W),
                 .HOLDOFF_PIN_W(HOLDOFF_PIN_W),
                 .COUNT_W      (COUNT_W),
                 .TIME_W       (TIME_W)
                 ) pins);
      vif = pins;
    endfunction

    function automatic pin_vector_t sample ();
      pin_vector_t pins;
      pins.rst_n = 64'(vif.rst_n);
      pins.in_trig = 64'(vif.in_trig);
      pins.veto = 64'(vif.veto);
      pins.flush = 64'(vif.flush);
      pins.status_clear = 64'(vif.status_clear);
      pins.counters_clear = 64'(vif.counters_clear);
      pins.time_clear = 64'(vif.time_clear);
      pins.pre_window = 64'(vif.pre_window);
      pins.post_window = 64'(vif.post_window);
      pins.veto_holdoff = 64'(vif.veto_holdoff);
      pins.decision_valid = 64'(vif.decision_valid);
      pins.decision_pileup = 64'(vif.decision_pileup);
      pins.decision_vetoed = 64'(vif.decision_vetoed);
      pins.decision_stamp = 64'(vif.decision_stamp);
      pins.real_time = 64'(vif.real_time);
      pins.live_time = 64'(vif.live_time);
      pins.trig_count = 64'(vif.trig_count);
      pins.accepted_count = 64'(vif.accepted_count);
      pins.pileup_count = 64'(vif.pileup_count);
      pins.vetoed_count = 64'(vif.vetoed_count);
      pins.config_error = 64'(vif.config_error);
      return pins;
    endfunction
  endclass

  // Compares every output of a cycle with the model's expected values; each differing field is
  // counted and the first ones printed with the cycle, the field, the expected and the got value.
  class scoreboard;
    int unsigned mismatches;
    int unsigned mismatch_cycles;
    int unsigned checked_cycles;
    int unsigned max_print;
    string       first_mismatch;
    local bit    cycle_failed;

    function new(int unsigned print_limit);
      mismatches = 0;
      mismatch_cycles = 0;
      checked_cycles = 0;
      max_print = print_limit;
      first_mismatch = "";
    endfunction

    local function automatic void compare_field(int unsigned cycle, int line_number, string name,
                                                longint unsigned expected,
                                                longint unsigned observed);
      string text;
      if (expected != observed) begin
        mismatches++;
        cycle_failed = 1'b1;
        text = $sformatf(
            "MISMATCH cycle %0d (vector line %0d): %s expected %0d (0x%0h), got %0d (0x%0h)",
            cycle,
            line_number,
            name,
            expected,
            expected,
            observed,
            observed
        );
        if (first_mismatch == "") first_mismatch = text;
        if (mismatches <= max_print) $display("%s", text);
      end
    endfunction

    // Returns 1 when every output of the cycle is as expected.
    function automatic bit compare(int unsigned cycle, int line_number, pin_vector_t expected,
                                   pin_vector_t observed);
      cycle_failed = 1'b0;
      compare_outputs(cycle, line_number, expected, observed);
      checked_cycles++;
      if (cycle_failed) mismatch_cycles++;
      return !cycle_failed;
    endfunction

    // Every output 0 while a reset pulse holds rst_n low, the reset's values at once; returns 1
    // when they are.
    function automatic bit compare_in_pulse(int unsigned cycle, int line_number,
                                            pin_vector_t observed);
      pin_vector_t zero;
      zero = '{default: 0};
      cycle_failed = 1'b0;
      compare_outputs(cycle, line_number, zero, observed);
      if (cycle_failed) begin
        mismatch_cycles++;
        $display("MISMATCH cycle %0d (vector line %0d): an output not 0 while rst_n is low", cycle,
                 line_number);
      end
      return !cycle_failed;
    endfunction

    local function automatic void compare_outputs(int unsigned cycle, int line_number,
                                                  pin_vector_t expected, pin_vector_t observed);
      compare_field(cycle, line_number, "decision_valid", expected.decision_valid,
                    observed.decision_valid);
      compare_field(cycle, line_number, "decision_pileup", expected.decision_pileup,
                    observed.decision_pileup);
      compare_field(cycle, line_number, "decision_vetoed", expected.decision_vetoed,
                    observed.decision_vetoed);
      compare_field(cycle, line_number, "decision_stamp", expected.decision_stamp,
                    observed.decision_stamp);
      compare_field(cycle, line_number, "real_time", expected.real_time, observed.real_time);
      compare_field(cycle, line_number, "live_time", expected.live_time, observed.live_time);
      compare_field(cycle, line_number, "trig_count", expected.trig_count, observed.trig_count);
      compare_field(cycle, line_number, "accepted_count", expected.accepted_count,
                    observed.accepted_count);
      compare_field(cycle, line_number, "pileup_count", expected.pileup_count,
                    observed.pileup_count);
      compare_field(cycle, line_number, "vetoed_count", expected.vetoed_count,
                    observed.vetoed_count);
      compare_field(cycle, line_number, "config_error", expected.config_error,
                    observed.config_error);
    endfunction
  endclass

  // A trigger of the history as the meter rebuilds it from the pins: its pins cycle and stamp,
  // the restart it belongs to, the POST in force, dead and the two window flags.
  typedef struct {
    int unsigned     cycle;
    int unsigned     decision_cycle;
    longint unsigned stamp;
    int unsigned     epoch;
    int unsigned     post;
    bit              dead;
    bit              pre;
    bit              post_flag;
  } pending_t;

  // What the counters do at the edge before a cycle, as scheduled by the clocks that cause it.
  typedef struct {
    bit clear;
    bit real_count;
    bit live_count;
  } time_update_t;

  // The specification's rules rebuilt from the input pins alone (never from the design or the
  // model): the reset release, the time base, the settings capture with its clamp, the restarts,
  // the veto hold-off, each trigger's windows and fate, the decision POST + 4 clocks after it with
  // its flags and stamp, the six counters and config_error. Every output is checked against this
  // reading in every cycle, and each decision's latency is measured from its trigger's pins cycle.
  class target_meter;
    params_t               params;
    int unsigned           max_print;
    int unsigned           errors;
    string                 first_error;
    // Triggers on the pins in registered clocks, and their fates as rebuilt here.
    int unsigned           triggers;
    int unsigned           decided;
    int unsigned           dropped_flush;
    int unsigned           dropped_reset;
    int unsigned           accepted;
    int unsigned           piled;
    int unsigned           vetoed;
    int unsigned           real_clocks;
    int unsigned           live_clocks;
    int unsigned           captures;
    int unsigned           last_pre;
    int unsigned           last_post;
    // Decisions measured on the pins: latency from the trigger's pins cycle, and that latency
    // less the POST the trigger was inspected with.
    int unsigned           measured;
    int                    latency_min;
    int                    latency_max;
    int                    offset_min;
    int                    offset_max;
    int unsigned           decisions_seen;
    // Triggers in the model's list checked against this reading.
    int unsigned           listed;

    local trig_line_t      trig_list                    [$];
    local int unsigned     trig_index;
    local bit              rst_n_history                [3];
    local bit              registered_prev;
    local longint unsigned time_now;
    local int unsigned     epoch;
    local int unsigned     pre_window;
    local int unsigned     post_window;
    local int unsigned     holdoff;
    local int unsigned     holdoff_count;
    local bit              last_valid;
    local int unsigned     last_cycle;
    local int unsigned     last_epoch;
    local pending_t        pending                      [$];
    local time_update_t    time_updates[int unsigned];
    local bit              counter_clears[int unsigned];
    local bit              config_sets[int unsigned];
    local bit              config_clears[int unsigned];
    local longint unsigned count_max;
    local longint unsigned real_time;
    local longint unsigned live_time;
    local longint unsigned trig_count;
    local longint unsigned accepted_count;
    local longint unsigned pileup_count;
    local longint unsigned vetoed_count;
    local bit              config_error;
    local bit              flag_pileup;
    local bit              flag_vetoed;
    local longint unsigned flag_stamp;
    // Triggers in pins order whose line in the model's list is not checked yet, and the fates
    // (with the POST) of those settled out of order.
    local bit              fate_known[int unsigned];
    local byte             fate_of[int unsigned];
    local int unsigned     post_of[int unsigned];
    local int unsigned     order                        [$];

    function new(params_t block_params, int unsigned print_limit, trig_line_t model_list[$]);
      params = block_params;
      max_print = print_limit;
      trig_list = model_list;
      errors = 0;
      first_error = "";
      triggers = 0;
      decided = 0;
      dropped_flush = 0;
      dropped_reset = 0;
      accepted = 0;
      piled = 0;
      vetoed = 0;
      real_clocks = 0;
      live_clocks = 0;
      captures = 0;
      last_pre = 0;
      last_post = 0;
      measured = 0;
      latency_min = 0;
      latency_max = 0;
      offset_min = 0;
      offset_max = 0;
      decisions_seen = 0;
      listed = 0;
      trig_index = 0;
      rst_n_history = '{1'b0, 1'b0, 1'b0};
      registered_prev = 1'b0;
      time_now = 0;
      epoch = 0;
      pre_window = 0;
      post_window = 0;
      holdoff = 0;
      holdoff_count = 0;
      last_valid = 1'b0;
      last_cycle = 0;
      last_epoch = 0;
      count_max = width_mask(params.count_w);
      reset_outputs();
    endfunction

    local function automatic void reset_outputs();
      real_time = 0;
      live_time = 0;
      trig_count = 0;
      accepted_count = 0;
      pileup_count = 0;
      vetoed_count = 0;
      config_error = 1'b0;
      flag_pileup = 1'b0;
      flag_vetoed = 1'b0;
      flag_stamp = 0;
    endfunction

    local function automatic void error(int unsigned cycle, string text);
      string line;
      errors++;
      line = $sformatf("TARGET ERROR cycle %0d: %s", cycle, text);
      if (first_error == "") first_error = line;
      if (errors <= max_print) $display("%s", line);
    endfunction

    local function automatic void expect_field(
        int unsigned cycle, string name, longint unsigned expected, longint unsigned observed);
      if (expected != observed) begin
        error(cycle, $sformatf(
              "%s expected %0d by the rules on the pins, got %0d", name, expected, observed));
      end
    endfunction

    local function automatic longint unsigned saturating(longint unsigned value, bit increment);
      if (!increment || value == count_max) return value;
      return value + 1;
    endfunction

    // The counter after its edge: a clear loses the old value, a count at the clearing edge wins.
    local function automatic longint unsigned counted(longint unsigned value, bit clear,
                                                      bit increment);
      if (clear) return increment ? 1 : 0;
      return saturating(value, increment);
    endfunction

    local function automatic int unsigned clamp(longint unsigned value, int unsigned maximum,
                                                ref bit clamped);
      if (value > longint'(maximum)) begin
        clamped = 1'b1;
        return maximum;
      end
      return int'(value);
    endfunction

    // The model's line for the next trigger on the pins: same cycle, POST and fate as rebuilt.
    local function automatic void check_listed(int unsigned cycle, int unsigned post, byte fate);
      trig_line_t row;
      if (trig_index >= trig_list.size()) begin
        error(cycle, $sformatf("trigger of cycle %0d is not in the model's trigger list", cycle));
        return;
      end
      row = trig_list[trig_index];
      trig_index++;
      listed++;
      if (row.cycle != cycle || row.fate != fate || (fate == "D" && row.post != post)) begin
        error(cycle, $sformatf(
              "trigger of cycle %0d rebuilt with POST %0d, fate %c; the model's list: %0d %0d %c",
              cycle,
              post,
              fate,
              row.cycle,
              row.post,
              row.fate
              ));
      end
    endfunction

    // Triggers are checked against the model's list in pins order, the flush-clock ones included;
    // the fate of each is known only when it is decided or dropped, so they are checked then.
    local function automatic void settle(int unsigned trig_cycle, int unsigned post, byte fate);
      fate_known[trig_cycle] = 1'b1;
      fate_of[trig_cycle] = fate;
      post_of[trig_cycle] = post;
      while (order.size() != 0 && fate_known.exists(
          order[0]
      )) begin
        check_listed(order[0], post_of[order[0]], fate_of[order[0]]);
        order.pop_front();
      end
    endfunction

    local function automatic void drop_all(byte fate);
      foreach (pending[index]) begin
        if (fate == "R") dropped_reset++;
        else dropped_flush++;
        settle(pending[index].cycle, pending[index].post, fate);
      end
      pending.delete();
    endfunction

    // A reset pulse inside the coming cycle, which the pins sampled at its end do not show: the
    // reset history restarts as from rst_n's falling edge.
    function automatic void reset_pulse();
      rst_n_history = '{1'b0, 1'b0, 1'b0};
    endfunction

    // pins as sampled just before the edge that ends the cycle (rst_n is its level at that edge).
    function automatic void observe(int unsigned cycle, pin_vector_t pins);
      bit registered;
      bit first_registered;
      bit restart;
      bit dead;
      bit clamped;
      bit decision_valid;
      bit decision_pileup;
      bit decision_vetoed;
      bit trigger_counts;
      longint unsigned decision_stamp;
      pending_t entry;
      time_update_t update;
      int latency;
      int offset;

      rst_n_history = '{rst_n_history[1], rst_n_history[2], pins.rst_n[0]};
      // The specification's release: the pins of a cycle are registered when rst_n was high at
      // the two edges before it and at the edge that ends it; the first such cycle is r+1.
      registered = rst_n_history[0] && rst_n_history[1] && rst_n_history[2];
      first_registered = registered && !registered_prev;
      registered_prev = registered;

      if (!registered) begin
        // Reset: every output 0 within the clock, the pending decisions and the scheduled
        // counter and flag updates lost, the hold-off ended.
        drop_all("R");
        reset_outputs();
        time_updates.delete();
        counter_clears.delete();
        config_sets.delete();
        config_clears.delete();
        holdoff_count = 0;
        last_valid = 1'b0;
        time_now = 0;
        expect_quiet(cycle, pins);
        return;
      end

      // The decision due in this cycle: the oldest pending trigger, POST + 4 after its pins clock.
      decision_valid  = pending.size() != 0 && pending[0].decision_cycle == cycle;
      decision_pileup = 1'b0;
      decision_vetoed = 1'b0;
      decision_stamp  = 0;
      if (decision_valid) begin
        entry = pending.pop_front();
        decision_vetoed = entry.dead;
        decision_pileup = !entry.dead && (entry.pre || entry.post_flag);
        decision_stamp = entry.stamp;
        decided++;
        if (decision_vetoed) vetoed++;
        else if (decision_pileup) piled++;
        else accepted++;
        settle(entry.cycle, entry.post, "D");
      end
      if (pins.decision_valid[0]) begin
        decisions_seen++;
        if (decision_valid) begin
          latency = int'(cycle - entry.cycle);
          offset  = latency - int'(entry.post);
          if (measured == 0 || latency < latency_min) latency_min = latency;
          if (measured == 0 || latency > latency_max) latency_max = latency;
          if (measured == 0 || offset < offset_min) offset_min = offset;
          if (measured == 0 || offset > offset_max) offset_max = offset;
          measured++;
          if (offset != params.decision_lat) begin
            error(cycle, $sformatf(
                  "decision of the trigger of cycle %0d after %0d clocks, POST %0d + %0d expected",
                  entry.cycle,
                  latency,
                  entry.post,
                  params.decision_lat
                  ));
          end
        end else begin
          error(cycle, "decision_valid with no trigger due for a decision in this cycle");
        end
      end else if (decision_valid) begin
        error(cycle, $sformatf(
              "no decision for the trigger of cycle %0d (POST %0d) due in this cycle",
              entry.cycle,
              entry.post
              ));
      end
      if (decision_valid) begin
        flag_pileup = decision_pileup;
        flag_vetoed = decision_vetoed;
        flag_stamp  = decision_stamp;
      end
      expect_field(cycle, "decision_valid", 64'(decision_valid), pins.decision_valid);
      expect_field(cycle, "decision_pileup", 64'(flag_pileup), pins.decision_pileup);
      expect_field(cycle, "decision_vetoed", 64'(flag_vetoed), pins.decision_vetoed);
      expect_field(cycle, "decision_stamp", flag_stamp, pins.decision_stamp);

      // The counters as they are in this cycle: the time counters count a pins clock 3 clocks
      // later, the trigger counters the decision now on the pins; counters_clear of the pins 3
      // clocks back clears all six at the same edge, a same-edge count reading 1.
      trigger_counts = counter_clears.exists(cycle);
      update = time_updates.exists(cycle) ? time_updates[cycle] : '{1'b0, 1'b0, 1'b0};
      real_time = counted(real_time, update.clear, update.real_count);
      live_time = counted(live_time, update.clear, update.live_count);
      trig_count = counted(trig_count, trigger_counts, decision_valid);
      accepted_count = counted(accepted_count, trigger_counts,
                               decision_valid && !decision_pileup && !decision_vetoed);
      pileup_count = counted(pileup_count, trigger_counts, decision_pileup);
      vetoed_count = counted(vetoed_count, trigger_counts, decision_vetoed);
      if (time_updates.exists(cycle)) time_updates.delete(cycle);
      if (counter_clears.exists(cycle)) counter_clears.delete(cycle);
      expect_field(cycle, "real_time", real_time, pins.real_time);
      expect_field(cycle, "live_time", live_time, pins.live_time);
      expect_field(cycle, "trig_count", trig_count, pins.trig_count);
      expect_field(cycle, "accepted_count", accepted_count, pins.accepted_count);
      expect_field(cycle, "pileup_count", pileup_count, pins.pileup_count);
      expect_field(cycle, "vetoed_count", vetoed_count, pins.vetoed_count);
      if (pins.trig_count != count_max && pins.accepted_count != count_max &&
          pins.pileup_count != count_max && pins.vetoed_count != count_max &&
          pins.accepted_count + pins.pileup_count + pins.vetoed_count != pins.trig_count) begin
        error(cycle, $sformatf(
              "accepted %0d + piled up %0d + vetoed %0d is not trig_count %0d",
              pins.accepted_count,
              pins.pileup_count,
              pins.vetoed_count,
              pins.trig_count
              ));
      end
      if (pins.live_time > pins.real_time) begin
        error(cycle, $sformatf("live_time %0d above real_time %0d", pins.live_time, pins.real_time
              ));
      end

      // config_error: a clamping capture of the pins 2 clocks back sets it, status_clear of those
      // pins clears what was set before; the set wins.
      if (config_clears.exists(cycle)) config_error = 1'b0;
      if (config_sets.exists(cycle)) config_error = 1'b1;
      if (config_clears.exists(cycle)) config_clears.delete(cycle);
      if (config_sets.exists(cycle)) config_sets.delete(cycle);
      expect_field(cycle, "config_error", 64'(config_error), pins.config_error);

      // This clock's pins. A restart (the first registered clock, or a flush) captures the
      // settings and empties the history; a flush drops the triggers whose post window reaches it.
      restart = first_registered || pins.flush[0];
      if (pins.flush[0]) begin
        for (int index = pending.size() - 1; index >= 0; index--) begin
          if (pending[index].cycle + pending[index].post < cycle) break;
          dropped_flush++;
          settle(pending[index].cycle, pending[index].post, "F");
          pending.delete(index);
        end
      end
      if (restart) begin
        clamped = 1'b0;
        pre_window = clamp(pins.pre_window, params.window_max, clamped);
        post_window = clamp(pins.post_window, params.window_max, clamped);
        holdoff = clamp(pins.veto_holdoff, params.holdoff_max, clamped);
        captures++;
        last_pre  = pre_window;
        last_post = post_window;
        epoch++;
        if (clamped) config_sets[cycle+2] = 1'b1;
      end
      if (pins.status_clear[0]) config_clears[cycle+2] = 1'b1;

      // The veto and its hold-off: dead at a veto clock and the HOLDOFF clocks after the last one;
      // the hold-off a veto starts has the HOLDOFF in force at its clock.
      dead = pins.veto[0] || holdoff_count > 0;
      if (pins.veto[0]) holdoff_count = holdoff;
      else if (holdoff_count > 0) holdoff_count--;

      // The trigger: a neighbour of every trigger of the same history within the windows.
      if (pins.in_trig[0]) begin
        triggers++;
        order.push_back(cycle);
        if (pins.flush[0]) begin
          dropped_flush++;
          settle(cycle, post_window, "F");
        end else begin
          entry.cycle = cycle;
          entry.decision_cycle = cycle + post_window + params.decision_lat;
          entry.stamp = time_now;
          entry.epoch = epoch;
          entry.post = post_window;
          entry.dead = dead;
          entry.pre = last_valid && last_epoch == epoch && cycle - last_cycle <= pre_window;
          entry.post_flag = 1'b0;
          // Only the latest earlier trigger can have its post window open (any older one has
          // that one inside its window already).
          if (last_valid && last_epoch == epoch && pending.size() != 0 &&
              pending[$].cycle == last_cycle && cycle - last_cycle <= pending[$].post) begin
            pending[$].post_flag = 1'b1;
          end
          pending.push_back(entry);
          last_valid = 1'b1;
          last_cycle = cycle;
          last_epoch = epoch;
        end
      end

      // The clock counts in real_time, and in live_time unless dead, 3 clocks later; a
      // counters_clear of this clock clears at that edge the time counters and, with the decision
      // on the pins then, the trigger counters.
      real_clocks++;
      if (!dead) live_clocks++;
      time_updates[cycle+3] = '{pins.counters_clear[0], 1'b1, !dead};
      if (pins.counters_clear[0]) counter_clears[cycle+3] = 1'b1;

      // The time base: T(t+1) = 0 after time_clear, else T(t) + 1.
      time_now = pins.time_clear[0] ? 0 : ((time_now + 1) & width_mask(params.time_w));
    endfunction

    // Out of reset and in the first clock after it every output is 0.
    local function automatic void expect_quiet(int unsigned cycle, pin_vector_t pins);
      if ({pins.decision_valid, pins.decision_pileup, pins.decision_vetoed, pins.decision_stamp,
           pins.real_time, pins.live_time, pins.trig_count, pins.accepted_count,
           pins.pileup_count, pins.vetoed_count, pins.config_error} != '0) begin
        error(cycle, "an output is not 0 in reset");
      end
    endfunction

    // After the last cycle: every trigger was decided or dropped, and the model lists no more.
    function automatic void finish(int unsigned cycle);
      if (pending.size() != 0) begin
        error(cycle, $sformatf(
              "%0d triggers still without their decision at the end of the case (the first of %s",
              pending.size(),
              $sformatf(
                  "cycle %0d, due in cycle %0d)", pending[0].cycle, pending[0].decision_cycle
              )
              ));
      end
      if (order.size() != 0) begin
        error(cycle, $sformatf("%0d triggers without a fate at the end", order.size()));
      end
      if (trig_index != trig_list.size()) begin
        error(cycle, $sformatf(
              "%0d triggers on the pins, the model's list has %0d", trig_index, trig_list.size()));
      end
    endfunction
  endclass

endpackage
