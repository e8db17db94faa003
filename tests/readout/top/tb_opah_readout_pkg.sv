// tb_opah_readout_pkg: classes of the opah_readout top-level bench: vector and summary file readers,
// pin driver, pin monitor, scoreboard (every expected output every cycle) and the meter of the
// block's targets (sample accounting, readout rate, trigger-to-header latency, event counts).
package tb_opah_readout_pkg;
  import tb_text_pkg::*;

  // One clock cycle of a case: the 11 driven fields then the 8 expected outputs, in file order.
  // Signed fields hold their two's complement bits at port width. rst_pulse is no port: with rst_n
  // 0 it makes the cycle's low rst_n a pulse between the falling clock edge and the next rising
  // edge; in a monitor's sample it says that such a pulse was seen.
  typedef struct {
    int unsigned rst_n;
    int unsigned rst_pulse;
    int unsigned in_valid;
    int unsigned in_data;
    int unsigned in_trig;
    int unsigned flush;
    int unsigned status_clear;
    int unsigned time_clear;
    int unsigned window_pre;
    int unsigned window_post;
    int unsigned out_ready;
    int unsigned out_valid;
    int unsigned out_data;
    int unsigned out_last;
    int unsigned overflow;
    int unsigned config_error;
    int unsigned trig_orphan;
    int unsigned events_stored;
    int unsigned events_dropped;
  } pin_vector_t;

  localparam string FIELD_NAMES = {
    "rst_n rst_pulse in_valid in_data in_trig flush status_clear time_clear window_pre ",
    "window_post out_ready out_valid out_data out_last overflow config_error trig_orphan ",
    "events_stored events_dropped"
  };

  // The block's parameters as the bench was built with them.
  typedef struct {
    int data_w;
    int buf_samples;
    int pre_max;
    int post_max;
    int max_event;
    int desc_depth;
    int count_w;
    int time_w;
    int setting_w;
  } params_t;

  // What the bench reads of the block's own state each cycle, just before the edge that ends it:
  // the write side's decision for the sample in s1 and the window tracker's events. Used only to
  // account for every input sample against the model; expected values never come from here.
  typedef struct {
    bit running;  // the block's flops are out of reset
    bit write;  // the sample in s1 is written at this edge
    bit lost;  // the sample in s1 is lost to a full ring
    bit flush_s1;  // a flush acts at this edge
    bit drop;  // a trigger is dropped at this edge
    bit push;  // an event closes into the descriptor FIFO at this edge
  } probe_t;

  // The parameter line of the vectors written for this parameter set.
  function automatic string params_line(params_t params);
    return $sformatf(
        "# Params(DATA_W=%0d, BUF_SAMPLES=%0d, PRE_MAX=%0d, POST_MAX=%0d, MAX_EVENT=%0d, %s",
        params.data_w,
        params.buf_samples,
        params.pre_max,
        params.post_max,
        params.max_event,
        $sformatf(
            "DESC_DEPTH=%0d, COUNT_W=%0d, TIME_W=%0d), SETTING_W %0d",
            params.desc_depth,
            params.count_w,
            params.time_w,
            params.setting_w
        )
    );
  endfunction

  // Reads a <case>.vec file (tb_vector_pkg::vector_reader: every field hexadecimal and within
  // its port width, out_data 32 bits).
  class vector_file extends tb_vector_pkg::vector_reader #(pin_vector_t);
    virtual function automatic pin_vector_t unpack(longint unsigned field_values[]);
      pin_vector_t row;
      row.rst_n = 32'(field_values[0]);
      row.rst_pulse = 32'(field_values[1]);
      row.in_valid = 32'(field_values[2]);
      row.in_data = 32'(field_values[3]);
      row.in_trig = 32'(field_values[4]);
      row.flush = 32'(field_values[5]);
      row.status_clear = 32'(field_values[6]);
      row.time_clear = 32'(field_values[7]);
      row.window_pre = 32'(field_values[8]);
      row.window_post = 32'(field_values[9]);
      row.out_ready = 32'(field_values[10]);
      row.out_valid = 32'(field_values[11]);
      row.out_data = 32'(field_values[12]);
      row.out_last = 32'(field_values[13]);
      row.overflow = 32'(field_values[14]);
      row.config_error = 32'(field_values[15]);
      row.trig_orphan = 32'(field_values[16]);
      row.events_stored = 32'(field_values[17]);
      row.events_dropped = 32'(field_values[18]);
      if (row.rst_pulse != 0 && row.rst_n != 0) $fatal(1, "rst_pulse in a cycle with rst_n high");
      return row;
    endfunction

    function automatic void load(string path, params_t params);
      expect_format("# Params(", params_line(params), "# rst_n ", "# ", FIELD_NAMES,
                    '{
                        1,
                        1,
                        1,
                        params.data_w,
                        1,
                        1,
                        1,
                        1,
                        params.setting_w,
                        params.setting_w,
                        1,
                        1,
                        32,
                        1,
                        1,
                        1,
                        1,
                        params.count_w,
                        params.count_w
                    });
      read(path);
    endfunction
  endclass

  // Drives the 10 inputs of a cycle just after the rising edge that starts it. rst_n is
  // asynchronous: a falling rst_n is driven in the middle of its cycle, a rising one with the rest;
  // a reset pulse falls and rises again within its cycle (reset_pulse_fall, reset_pulse_rise).
  class pin_driver #(
      int DATA_W    = 16,
      int SETTING_W = 11,
      int COUNT_W   = 32
  );
    virtual tb_opah_readout_if #(
        .DATA_W   (DATA_W),
        .SETTING_W(SETTING_W),
        .COUNT_W  (COUNT_W)
    ) vif;

    function new(virtual tb_opah_readout_if #(
                 .DATA_W   (DATA_W),
                 .SETTING_W(SETTING_W),
                 .COUNT_W  (COUNT_W)
                 ) pins);
      vif = pins;
    endfunction

    // Before the first edge: every input idle and one falling rst_n edge over the random state.
    task automatic power_on();
      vif.rst_n = 1'b1;
      vif.in_data = '0;
      vif.in_valid = 1'b0;
      vif.in_trig = 1'b0;
      vif.flush = 1'b0;
      vif.status_clear = 1'b0;
      vif.time_clear = 1'b0;
      vif.window_pre = '0;
      vif.window_post = '0;
      vif.out_ready = 1'b0;
      #1;
      vif.rst_n = 1'b0;
    endtask

    // Called at the rising edge that starts the cycle; returns in the middle of the cycle.
    task automatic drive(pin_vector_t vec, realtime skew, realtime half_period);
      #(skew);
      vif.in_data = DATA_W'(vec.in_data);
      vif.in_valid = vec.in_valid[0];
      vif.in_trig = vec.in_trig[0];
      vif.flush = vec.flush[0];
      vif.status_clear = vec.status_clear[0];
      vif.time_clear = vec.time_clear[0];
      vif.window_pre = SETTING_W'(vec.window_pre);
      vif.window_post = SETTING_W'(vec.window_post);
      vif.out_ready = vec.out_ready[0];
      if (vec.rst_n[0]) vif.rst_n = 1'b1;
      #(half_period - skew);
      if (!vec.rst_n[0] && !vec.rst_pulse[0]) vif.rst_n = 1'b0;
    endtask

    // A reset pulse, called in the middle of its cycle: rst_n falls `delay` after the falling clock
    // edge (returns there); reset_pulse_rise ends it before the next rising edge.
    task automatic reset_pulse_fall(realtime delay);
      #(delay);
      vif.rst_n = 1'b0;
    endtask

    task automatic reset_pulse_rise();
      vif.rst_n = 1'b1;
    endtask
  endclass

  // Samples every pin, inputs included, just before the rising edge that ends the cycle.
  class pin_monitor #(
      int DATA_W    = 16,
      int SETTING_W = 11,
      int COUNT_W   = 32
  );
    virtual tb_opah_readout_if #(
        .DATA_W   (DATA_W),
        .SETTING_W(SETTING_W),
        .COUNT_W  (COUNT_W)
    ) vif;

    function new(virtual tb_opah_readout_if #(
                 .DATA_W   (DATA_W),
                 .SETTING_W(SETTING_W),
                 .COUNT_W  (COUNT_W)
                 ) pins);
      vif = pins;
    endfunction

    // The falls of rst_n counted by the interface up to the last sample.
    local int unsigned rst_n_falls_seen = 0;

    // With end_of_cycle, rst_pulse tells whether rst_n fell since the last such sample and is high
    // again: a pulse that no edge saw.
    function automatic pin_vector_t sample (bit end_of_cycle = 1'b1);
      pin_vector_t pins;
      pins.rst_n = 32'(vif.rst_n);
      pins.rst_pulse = 0;
      if (end_of_cycle) begin
        pins.rst_pulse   = 32'(vif.rst_n && vif.rst_n_falls != rst_n_falls_seen);
        rst_n_falls_seen = vif.rst_n_falls;
      end
      pins.in_valid = 32'(vif.in_valid);
      pins.in_data = 32'(unsigned'(vif.in_data));
      pins.in_trig = 32'(vif.in_trig);
      pins.flush = 32'(vif.flush);
      pins.status_clear = 32'(vif.status_clear);
      pins.time_clear = 32'(vif.time_clear);
      pins.window_pre = 32'(vif.window_pre);
      pins.window_post = 32'(vif.window_post);
      pins.out_ready = 32'(vif.out_ready);
      pins.out_valid = 32'(vif.out_valid);
      pins.out_data = 32'(vif.out_data);
      pins.out_last = 32'(vif.out_last);
      pins.overflow = 32'(vif.overflow);
      pins.config_error = 32'(vif.config_error);
      pins.trig_orphan = 32'(vif.trig_orphan);
      pins.events_stored = 32'(vif.events_stored);
      pins.events_dropped = 32'(vif.events_dropped);
      return pins;
    endfunction
  endclass

  // Compares the 8 expected outputs of every cycle with the sampled pins; prints the first few.
  class scoreboard;
    int unsigned mismatches;
    int unsigned mismatch_cycles;
    int unsigned checked_cycles;
    int unsigned max_print;
    local bit    cycle_failed;

    function new(int unsigned print_limit);
      mismatches = 0;
      mismatch_cycles = 0;
      checked_cycles = 0;
      max_print = print_limit;
    endfunction

    local function automatic void compare_field(int unsigned cycle, int line_number, string name,
                                                int unsigned expected, int unsigned observed);
      if (expected != observed) begin
        mismatches++;
        cycle_failed = 1'b1;
        if (mismatches <= max_print) begin
          $display("MISMATCH cycle %0d (vector line %0d): %s expected %h, got %h", cycle,
                   line_number, name, expected, observed);
        end
      end
    endfunction

    function automatic void compare(int unsigned cycle, int line_number, pin_vector_t expected,
                                    pin_vector_t observed);
      cycle_failed = 1'b0;
      compare_field(cycle, line_number, "out_valid", expected.out_valid, observed.out_valid);
      compare_field(cycle, line_number, "out_data", expected.out_data, observed.out_data);
      compare_field(cycle, line_number, "out_last", expected.out_last, observed.out_last);
      compare_field(cycle, line_number, "overflow", expected.overflow, observed.overflow);
      compare_field(cycle, line_number, "config_error", expected.config_error,
                    observed.config_error);
      compare_field(cycle, line_number, "trig_orphan", expected.trig_orphan, observed.trig_orphan);
      compare_field(cycle, line_number, "events_stored", expected.events_stored,
                    observed.events_stored);
      compare_field(cycle, line_number, "events_dropped", expected.events_dropped,
                    observed.events_dropped);
      checked_cycles++;
      if (cycle_failed) mismatch_cycles++;
    endfunction

    // Every output 0 while rst_n is low in a reset pulse: the reset clears them at once.
    function automatic void compare_quiet(int unsigned cycle, int line_number,
                                          pin_vector_t observed);
      cycle_failed = 1'b0;
      compare_field(cycle, line_number, "out_valid in the reset pulse", 0, observed.out_valid);
      compare_field(cycle, line_number, "out_data in the reset pulse", 0, observed.out_data);
      compare_field(cycle, line_number, "out_last in the reset pulse", 0, observed.out_last);
      compare_field(cycle, line_number, "overflow in the reset pulse", 0, observed.overflow);
      compare_field(cycle, line_number, "config_error in the reset pulse", 0,
                    observed.config_error);
      compare_field(cycle, line_number, "trig_orphan in the reset pulse", 0, observed.trig_orphan);
      compare_field(cycle, line_number, "events_stored in the reset pulse", 0,
                    observed.events_stored);
      compare_field(cycle, line_number, "events_dropped in the reset pulse", 0,
                    observed.events_dropped);
      if (cycle_failed) mismatch_cycles++;
    endfunction
  endclass

  // A trigger on a registered sample, as the pins show it: its cycle, the time base value of that
  // cycle (which the header's stamp carries if the trigger opens an event) and the POST that was
  // captured for it.
  typedef struct {
    int unsigned     cycle;
    longint unsigned stamp;
    int unsigned     post;
  } trigger_t;

  // Measures the targets from the pins, with the specification's reset release, capture and time
  // base rebuilt from the input pins alone: the stream decoded into events (words, out_last on the
  // word its header announces), the readout rate over the sample words of events read with
  // out_ready high throughout, the latency from an isolated trigger's sample to its header on the
  // pins, and the accounting of every input sample (written, lost, flushed, never registered).
  class target_meter;
    params_t               params;
    int unsigned           max_print;
    int unsigned           errors;
    // Sample accounting.
    int unsigned           samples;
    int unsigned           written;
    int unsigned           lost;
    int unsigned           flushed;
    int unsigned           unregistered;
    int unsigned           cut;
    int unsigned           dropped;
    int unsigned           stored;
    // Reset pulses seen on rst_n between two edges.
    int unsigned           reset_pulses;
    // The stream.
    int unsigned           words;
    int unsigned           events_read;
    // Readout rate: sample words, their samples and the clocks they took, over the measured events.
    int unsigned           rate_events;
    int unsigned           rate_words;
    int unsigned           rate_samples;
    int unsigned           rate_clocks;
    int unsigned           rate_even_samples;
    int unsigned           rate_even_clocks;
    // Latency of isolated triggers: header on the pins minus the trigger's cycle.
    int unsigned           latency_count;
    int unsigned           latency_min;
    int unsigned           latency_max;
    int                    latency_offset_min;
    int                    latency_offset_max;

    local bit              rst_n_history          [3];
    local bit              registered_prev;
    local bit              in_valid_prev;
    local longint unsigned time_now;
    local int unsigned     post_captured;
    local trigger_t        triggers               [$];
    // Per cycle, from the first cycle: out_ready, and whether the cycle registered a valid,
    // unflushed sample.
    local bit              ready_log              [$];
    local bit              sample_log             [$];
    // The event on the pins.
    local int unsigned     word_index;
    local int unsigned     event_length;
    local int unsigned     event_words;
    local int unsigned     event_trig_count;
    local bit              event_truncated;
    local int unsigned     header_cycle;
    local int unsigned     first_sample_cycle;
    local longint unsigned event_stamp;
    local bit              event_open;
    local bit              first_sample_seen;
    local bit              event_matched;
    local trigger_t        event_trigger;
    local int              last_release_cycle;
    local int              previous_release_cycle;

    function new(params_t block_params, int unsigned print_limit);
      params = block_params;
      max_print = print_limit;
      errors = 0;
      samples = 0;
      written = 0;
      lost = 0;
      flushed = 0;
      unregistered = 0;
      cut = 0;
      dropped = 0;
      stored = 0;
      reset_pulses = 0;
      words = 0;
      events_read = 0;
      rate_events = 0;
      rate_words = 0;
      rate_samples = 0;
      rate_clocks = 0;
      rate_even_samples = 0;
      rate_even_clocks = 0;
      latency_count = 0;
      latency_min = '1;
      latency_max = 0;
      latency_offset_min = 0;
      latency_offset_max = 0;
      rst_n_history = '{1'b0, 1'b0, 1'b0};
      registered_prev = 1'b0;
      in_valid_prev = 1'b0;
      time_now = 0;
      post_captured = 0;
      last_release_cycle = -1;
      previous_release_cycle = -1;
      stream_restart();
    endfunction

    local function automatic void error(int unsigned cycle, string text);
      errors++;
      if (errors <= max_print) $display("TARGET ERROR cycle %0d: %s", cycle, text);
    endfunction

    local function automatic void stream_restart();
      word_index = 0;
      event_open = 1'b0;
      first_sample_seen = 1'b0;
      event_matched = 1'b0;
    endfunction

    local function automatic longint unsigned time_mask(longint unsigned value);
      return params.time_w >= 64 ? value : value & ((64'd1 << params.time_w) - 1);
    endfunction

    local function automatic int unsigned clamp_post(int unsigned value);
      return value > params.post_max ? params.post_max : value;
    endfunction

    // The header's stamp names its first trigger: triggers leave in order, so the ones before it
    // in the queue were dropped, discarded or retriggers of earlier events.
    local function automatic void match_trigger();
      event_matched = 1'b0;
      while (triggers.size() > 0) begin
        event_trigger = triggers.pop_front();
        if (event_trigger.stamp == event_stamp) begin
          event_matched = 1'b1;
          break;
        end
      end
    endfunction

    // Latency of a trigger with the buffer empty (the previous event's last word taken before the
    // trigger's cycle), out_ready high from the trigger to the header and in_valid high through
    // the post part, for an event of that trigger alone, not cut.
    local function automatic void measure_latency();
      int unsigned trigger_cycle;
      int unsigned latency;
      int          offset;
      bit          ok;
      if (!event_matched || event_trig_count != 1 || event_truncated) return;
      trigger_cycle = event_trigger.cycle;
      if (previous_release_cycle >= int'(trigger_cycle)) return;
      ok = 1'b1;
      for (int unsigned cycle = trigger_cycle; cycle <= header_cycle; cycle++) begin
        if (!ready_log[cycle]) ok = 1'b0;
      end
      for (
          int unsigned cycle = trigger_cycle; cycle <= trigger_cycle + event_trigger.post; cycle++
      ) begin
        if (cycle >= sample_log.size() || !sample_log[cycle]) ok = 1'b0;
      end
      if (!ok) return;
      latency = header_cycle - trigger_cycle;
      offset  = int'(latency) - int'(event_trigger.post);
      if (latency_count == 0 || offset < latency_offset_min) latency_offset_min = offset;
      if (latency_count == 0 || offset > latency_offset_max) latency_offset_max = offset;
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      latency_count++;
    endfunction

    // Readout rate of the event whose last word was taken in this cycle: from the first sample word
    // on the pins to the last one taken, if out_ready was high in every one of those clocks.
    local function automatic void measure_rate(int unsigned cycle);
      int unsigned clocks;
      int unsigned sample_words;
      for (int unsigned index = first_sample_cycle; index <= cycle; index++) begin
        if (!ready_log[index]) return;
      end
      clocks = cycle - first_sample_cycle + 1;
      sample_words = (event_length + 1) / 2;
      rate_events++;
      rate_words += sample_words;
      rate_samples += event_length;
      rate_clocks += clocks;
      if (event_length % 2 == 0) begin
        rate_even_samples += event_length;
        rate_even_clocks += clocks;
      end
    endfunction

    // pins as sampled just before the edge that ends the cycle (rst_n is its level at that edge,
    // rst_pulse whether it fell and rose again since the last edge), probe the block's write-side
    // decisions of the same cycle.
    function automatic void observe(int unsigned cycle, pin_vector_t pins, probe_t probe);
      bit registered;
      bit first_registered;
      bit sample_in;
      bit taken;
      // A fall of rst_n resets the synchronizer at once: the edges before it no longer count.
      if (pins.rst_pulse[0]) begin
        rst_n_history = '{1'b0, 1'b0, 1'b0};
        reset_pulses++;
      end
      rst_n_history = '{rst_n_history[1], rst_n_history[2], pins.rst_n[0]};
      // The specification's release: the inputs of a cycle are registered when rst_n was high at
      // the two edges before it and at the edge that ends it; the first such cycle is r+1.
      registered = rst_n_history[0] && rst_n_history[1] && rst_n_history[2];
      first_registered = registered && !registered_prev;
      if (registered != probe.running) begin
        error(cycle, $sformatf(
              "the block runs %0b where the reset release says %0b", probe.running, registered));
      end

      // Time base and settings capture, rebuilt from the pins: T(r+1) = 0; the pins of r+1 and
      // of a flush cycle are captured.
      if (first_registered) time_now = 0;
      if (registered && (first_registered || pins.flush[0])) begin
        post_captured = clamp_post(pins.window_post);
      end

      // Sample accounting: every valid sample on the pins is written, lost or flushed, or it is
      // never registered (reset) or registered and cut by a reset before the write side judged
      // it. The write side acts one cycle after the pins.
      if (pins.in_valid[0]) samples++;
      if (pins.in_valid[0] && !registered) unregistered++;
      if (registered_prev && in_valid_prev && !registered) cut++;
      if (probe.running && probe.write) written++;
      if (probe.running && probe.lost) lost++;
      if (probe.running && probe.write && probe.lost) error(cycle, "a sample written and lost");
      if (probe.running && probe.flush_s1 && in_valid_prev) flushed++;
      if (probe.running && probe.drop) dropped++;
      if (probe.running && probe.push) stored++;
      sample_in = registered && pins.in_valid[0] && !pins.flush[0];
      if (sample_in && pins.in_trig[0]) begin
        triggers.push_back('{cycle: cycle, stamp: time_now, post: post_captured});
      end
      ready_log.push_back(pins.out_ready[0]);
      sample_log.push_back(sample_in);

      // The stream. A reset cuts the event on the pins.
      if (!registered) begin
        stream_restart();
        triggers.delete();
        last_release_cycle = -1;
      end
      if (pins.out_valid[0]) begin
        if (!pins.rst_n[0]) error(cycle, "out_valid with rst_n low");
        if (word_index == 0 && !event_open) begin
          event_open = 1'b1;
          header_cycle = cycle;
          event_length = 32'(pins.out_data[10:0]);
          event_trig_count = 32'(pins.out_data[25:18]);
          event_truncated = pins.out_data[27];
          event_words = 3 + (event_length + 1) / 2;
          if (pins.out_data[31:28] != 4'hA) error(cycle, "header without its marker");
          if (event_length < 1 || event_length > params.max_event) begin
            error(cycle, $sformatf("header length %0d outside 1 .. MAX_EVENT", event_length));
          end
          previous_release_cycle = last_release_cycle;
          first_sample_seen = 1'b0;
        end
        if (word_index == 3 && !first_sample_seen) begin
          first_sample_seen  = 1'b1;
          first_sample_cycle = cycle;
        end
        if (pins.out_last[0] != (word_index == event_words - 1)) begin
          error(cycle, $sformatf(
                "out_last %0b on word %0d of %0d", pins.out_last[0], word_index, event_words));
        end
      end
      taken = pins.out_valid[0] && pins.out_ready[0] && pins.rst_n[0];
      if (taken) begin
        words++;
        if (word_index == 1) event_stamp = longint'(pins.out_data) << 32;
        if (word_index == 2) begin
          event_stamp = time_mask(event_stamp | longint'(pins.out_data));
          match_trigger();
          measure_latency();
        end
        if (pins.out_last[0]) begin
          events_read++;
          measure_rate(cycle);
          last_release_cycle = cycle;
          word_index = 0;
          event_open = 1'b0;
        end else begin
          word_index++;
        end
      end

      if (registered) time_now = pins.time_clear[0] ? 0 : time_mask(time_now + 1);
      registered_prev = registered;
      in_valid_prev   = pins.in_valid[0];
    endfunction

    // After the last cycle: a sample registered in it is never judged.
    function automatic void finish();
      if (registered_prev && in_valid_prev) cut++;
    endfunction
  endclass

endpackage
