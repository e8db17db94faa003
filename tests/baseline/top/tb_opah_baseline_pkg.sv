// tb_opah_baseline_pkg: classes of the opah_baseline top-level bench: vector, reference and summary
// readers, pin driver, pin monitor, scoreboard (every expected output every cycle) and the meter of
// the block's targets and pin-level rules (latency, throughput, restore, window, gate with its
// shut limit, flags, the recovery after a shut).
package tb_opah_baseline_pkg;
  import tb_text_pkg::*;

  // The specification's pipeline beyond the admission line: in_valid in cycle t gives out_valid in
  // cycle t + G + LATENCY_EXTRA.
  localparam int LATENCY_EXTRA = 3;

  // One clock cycle of a case: the 10 driven inputs then the 10 expected outputs, in file order.
  // Signed fields hold their two's complement bits at port width.
  typedef struct {
    longint unsigned rst_n;
    longint unsigned in_data;
    longint unsigned in_valid;
    longint unsigned in_trig;
    longint unsigned flush;
    longint unsigned status_clear;
    longint unsigned avg_log2;
    longint unsigned gate_threshold;
    longint unsigned gate_hold;
    longint unsigned pre_guard;
    longint unsigned out_data;
    longint unsigned out_valid;
    longint unsigned out_sat;
    longint unsigned out_trig;
    longint unsigned out_admitted;
    longint unsigned restored_ok;
    longint unsigned baseline_valid;
    longint unsigned baseline_value;
    longint unsigned sat_sticky;
    longint unsigned config_error;
  } pin_vector_t;

  localparam string FIELD_NAMES = {
    "rst_n in_data in_valid in_trig flush status_clear avg_log2 gate_threshold gate_hold ",
    "pre_guard out_data out_valid out_sat out_trig out_admitted restored_ok baseline_valid ",
    "baseline_value sat_sticky config_error"
  };

  // The block's parameters as the bench was built with them, and the widths they give.
  typedef struct {
    int data_w;
    int avg_log2_max;
    int pre_guard_max;
    int hold_max;
    int shut_limit;
    int s_w;
    int avg_pin_w;
    int hold_pin_w;
    int guard_pin_w;
  } params_t;

  function automatic string params_line(params_t params);
    return $sformatf(
        "# params DATA_W=%0d AVG_LOG2_MAX=%0d PRE_GUARD_MAX=%0d HOLD_MAX=%0d SHUT_LIMIT=%0d",
        params.data_w,
        params.avg_log2_max,
        params.pre_guard_max,
        params.hold_max,
        params.shut_limit
    );
  endfunction

  // Two's complement bits of a width-bit field as a signed value.
  function automatic longint to_signed(longint unsigned value, int width);
    if (width >= 64) return longint'(value);
    if (value[width-1]) return longint'(value) - (longint'(1) << width);
    return longint'(value);
  endfunction

  // floor(value / 2^shift) for any sign.
  function automatic longint floor_shift(longint value, int shift);
    return value >>> shift;
  endfunction

  function automatic longint abs_long(longint value);
    return value < 0 ? -value : value;
  endfunction

  // Reads a <case>.vec file (tb_vector_pkg::vector_reader: every field hexadecimal, with the
  // digits its port width takes, and within that width).
  class vector_file extends tb_vector_pkg::vector_reader #(pin_vector_t);
    virtual function automatic pin_vector_t unpack(longint unsigned field_values[]);
      pin_vector_t row;
      row.rst_n = field_values[0];
      row.in_data = field_values[1];
      row.in_valid = field_values[2];
      row.in_trig = field_values[3];
      row.flush = field_values[4];
      row.status_clear = field_values[5];
      row.avg_log2 = field_values[6];
      row.gate_threshold = field_values[7];
      row.gate_hold = field_values[8];
      row.pre_guard = field_values[9];
      row.out_data = field_values[10];
      row.out_valid = field_values[11];
      row.out_sat = field_values[12];
      row.out_trig = field_values[13];
      row.out_admitted = field_values[14];
      row.restored_ok = field_values[15];
      row.baseline_valid = field_values[16];
      row.baseline_value = field_values[17];
      row.sat_sticky = field_values[18];
      row.config_error = field_values[19];
      return row;
    endfunction

    function automatic void load(string path, params_t params);
      expect_format("# params ", params_line(params), "# fields ", "# fields ", FIELD_NAMES,
                    '{
                        1,
                        params.data_w,
                        1,
                        1,
                        1,
                        1,
                        params.avg_pin_w,
                        params.data_w,
                        params.hold_pin_w,
                        params.guard_pin_w,
                        params.data_w,
                        1,
                        1,
                        1,
                        1,
                        1,
                        1,
                        params.s_w,
                        1,
                        1
                    },
                    1'b1);
      read(path);
    endfunction
  endclass

  // Reads a <case>.ref file: one signed decimal true baseline (in baseline_value's units) per
  // output sample, in order; a malformed line is fatal.
  class reference_file;
    longint values[$];

    function automatic void load(string path);
      int     file;
      int     line_number;
      int     fields;
      string  line;
      string  text;
      longint value;
      file = $fopen(path, "r");
      if (file == 0) $fatal(1, "cannot open reference file %s", path);
      line_number = 0;
      while ($fgets(
          line, file
      ) != 0) begin
        line_number++;
        if (line.len() == 0 || line[0] == "\n" || line[0] == "#") continue;
        text = trim_line(line);
        for (int index = 0; index < text.len(); index++) begin
          if (!((text[index] >= "0" && text[index] <= "9") || (index == 0 && text[index] == "-")))
          begin
            $fatal(1, "%s:%0d: '%s' is not a signed decimal integer", path, line_number, text);
          end
        end
        fields = $sscanf(text, "%d", value);
        if (fields != 1 || count_tokens(text) != 1) begin
          $fatal(1, "%s:%0d: '%s' is not one signed decimal integer", path, line_number, text);
        end
        values.push_back(value);
      end
      $fclose(file);
    endfunction
  endclass

  // Drives the 10 inputs of a cycle just after the rising edge that starts it. rst_n is
  // asynchronous: a falling rst_n is driven in the middle of its cycle, a rising one with the rest.
  class pin_driver #(
      int DATA_W      = 16,
      int S_W         = 26,
      int AVG_PIN_W   = 5,
      int HOLD_PIN_W  = 11,
      int GUARD_PIN_W = 6
  );
    virtual tb_opah_baseline_if #(
        .DATA_W     (DATA_W),
        .S_W        (S_W),
        .AVG_PIN_W  (AVG_PIN_W),
        .HOLD_PIN_W (HOLD_PIN_W),
        .GUARD_PIN_W(GUARD_PIN_W)
    ) vif;

    function new(virtual tb_opah_baseline_if #(
                 .DATA_W     (DATA_W),
                 .S_W        (S_W),
                 .AVG_PIN_W  (AVG_PIN_W),
                 .HOLD_PIN_W (HOLD_PIN_W),
                 .GUARD_PIN_W(GUARD_PIN_W)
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
      vif.avg_log2 = '0;
      vif.gate_threshold = '0;
      vif.gate_hold = '0;
      vif.pre_guard = '0;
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
      vif.avg_log2 = AVG_PIN_W'(vec.avg_log2);
      vif.gate_threshold = DATA_W'(vec.gate_threshold);
      vif.gate_hold = HOLD_PIN_W'(vec.gate_hold);
      vif.pre_guard = GUARD_PIN_W'(vec.pre_guard);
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

  // Samples every pin, inputs included, just before the rising edge that ends the cycle. An output
  // bit that is X or Z reads as a mismatch against any expected value.
  class pin_monitor #(
      int DATA_W      = 16,
      int S_W         = 26,
      int AVG_PIN_W   = 5,
      int HOLD_PIN_W  = 11,
      int GUARD_PIN_W = 6
  );
    virtual tb_opah_baseline_if #(
        .DATA_W     (DATA_W),
        .S_W        (S_W),
        .AVG_PIN_W  (AVG_PIN_W),
        .HOLD_PIN_W (HOLD_PIN_W),
        .GUARD_PIN_W(GUARD_PIN_W)
    ) vif;

    function new(virtual tb_opah_baseline_if #(
                 .DATA_W     (DATA_W),
                 .S_W        (S_W),
                 .AVG_PIN_W  (AVG_PIN_W),
                 .HOLD_PIN_W (HOLD_PIN_W),
                 .GUARD_PIN_W(GUARD_PIN_W)
                 ) pins);
      vif = pins;
    endfunction

    function automatic pin_vector_t sample ();
      pin_vector_t pins;
      pins.rst_n = 64'(vif.rst_n);
      pins.in_data = 64'(unsigned'(vif.in_data));
      pins.in_valid = 64'(vif.in_valid);
      pins.in_trig = 64'(vif.in_trig);
      pins.flush = 64'(vif.flush);
      pins.status_clear = 64'(vif.status_clear);
      pins.avg_log2 = 64'(vif.avg_log2);
      pins.gate_threshold = 64'(vif.gate_threshold);
      pins.gate_hold = 64'(vif.gate_hold);
      pins.pre_guard = 64'(vif.pre_guard);
      pins.out_data = 64'(unsigned'(vif.out_data));
      pins.out_valid = 64'(vif.out_valid);
      pins.out_sat = 64'(vif.out_sat);
      pins.out_trig = 64'(vif.out_trig);
      pins.out_admitted = 64'(vif.out_admitted);
      pins.restored_ok = 64'(vif.restored_ok);
      pins.baseline_valid = 64'(vif.baseline_valid);
      pins.baseline_value = 64'(unsigned'(vif.baseline_value));
      pins.sat_sticky = 64'(vif.sat_sticky);
      pins.config_error = 64'(vif.config_error);
      return pins;
    endfunction
  endclass

  // Compares the 10 expected outputs of every cycle with the sampled pins. A mismatch prints every
  // differing field of its cycle with the expected and the observed value and ends the run with
  // $fatal; with checkers_only, or in a case with a recovery rule (whose result is reported
  // whatever the comparison gives), it is counted instead and the bench fails at the end.
  class scoreboard;
    int unsigned mismatches;
    int unsigned mismatch_cycles;
    int unsigned checked_cycles;
    int unsigned max_print;
    bit          checkers_only;
    bit          keep_going;
    local bit    cycle_failed;

    function new(int unsigned print_limit, bit only_checkers, bit count_only);
      mismatches = 0;
      mismatch_cycles = 0;
      checked_cycles = 0;
      max_print = print_limit;
      checkers_only = only_checkers;
      keep_going = only_checkers || count_only;
    endfunction

    local function automatic void compare_field(int unsigned cycle, int line_number, string name,
                                                longint unsigned expected,
                                                longint unsigned observed);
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
      compare_outputs(cycle, line_number, expected, observed);
      checked_cycles++;
      if (cycle_failed) begin
        mismatch_cycles++;
        if (!keep_going) begin
          $fatal(1, "MISMATCH cycle %0d (vector line %0d): the outputs differ from the model's",
                 cycle, line_number);
        end
      end
    endfunction

    // Every output 0 while a reset pulse holds rst_n low, the reset's values at once.
    function automatic void compare_in_pulse(int unsigned cycle, int line_number,
                                             pin_vector_t observed);
      pin_vector_t zero;
      zero = '{default: 0};
      cycle_failed = 1'b0;
      compare_outputs(cycle, line_number, zero, observed);
      if (cycle_failed) begin
        mismatch_cycles++;
        if (!keep_going) begin
          $fatal(1, "MISMATCH cycle %0d (vector line %0d): an output not 0 while rst_n is low",
                 cycle, line_number);
        end
      end
    endfunction

    local function automatic void compare_outputs(int unsigned cycle, int line_number,
                                                  pin_vector_t expected, pin_vector_t observed);
      compare_field(cycle, line_number, "out_data", expected.out_data, observed.out_data);
      compare_field(cycle, line_number, "out_valid", expected.out_valid, observed.out_valid);
      compare_field(cycle, line_number, "out_sat", expected.out_sat, observed.out_sat);
      compare_field(cycle, line_number, "out_trig", expected.out_trig, observed.out_trig);
      compare_field(cycle, line_number, "out_admitted", expected.out_admitted,
                    observed.out_admitted);
      compare_field(cycle, line_number, "restored_ok", expected.restored_ok, observed.restored_ok);
      compare_field(cycle, line_number, "baseline_valid", expected.baseline_valid,
                    observed.baseline_valid);
      compare_field(cycle, line_number, "baseline_value", expected.baseline_value,
                    observed.baseline_value);
      compare_field(cycle, line_number, "sat_sticky", expected.sat_sticky, observed.sat_sticky);
      compare_field(cycle, line_number, "config_error", expected.config_error,
                    observed.config_error);
    endfunction
  endclass

  // A working set as the specification's capture gives it from the pins of one cycle.
  typedef struct {
    int unsigned cycle;
    int unsigned n;
    longint      threshold;
    int unsigned hold;
    int unsigned guard;
    bit          clamped;
  } capture_t;

  // A sample the block registered outside a flush: its pins cycle, its capture, x and trigger, and
  // the G in force in its s1 clock.
  typedef struct {
    int unsigned cycle;
    int unsigned capture;
    longint      data;
    bit          trig;
    int unsigned guard;
  } sample_t;

  // Measures the targets from the pins alone, with the specification's reset release, capture,
  // flush and window rebuilt from the input pins and the admitted outputs: the latency of every
  // output sample (the registered samples popped in order at each out_valid), the throughput, the
  // restore of every output from its own x and the baseline_value on the pins, the window (S and
  // full from the admitted outputs, emptied by a capture or the shut limit's restart), the gate
  // (withdraw, hold, trigger hold and shut counter), the sticky flags, in the drift cases the
  // deviation of baseline_value from the true baseline and, in the shut cases, the recovery: every
  // output sample from the bound's pins cycle on restored within the band, except those in the
  // withdrawn and held span t - G .. t + H of a trigger t on the pins.
  class target_meter;
    params_t           params;
    int unsigned       max_print;
    int unsigned       errors;
    // Counts to compare with the model's summary.
    int unsigned       samples;
    int unsigned       taken;
    int unsigned       outputs;
    int unsigned       admitted;
    int unsigned       restored;
    int unsigned       saturated;
    int unsigned       triggers;
    int unsigned       gap_triggers;
    int unsigned       out_trigs;
    int unsigned       captures;
    int unsigned       clamps;
    int unsigned       discarded;
    int unsigned       dropped;
    int unsigned       cut;
    int unsigned       in_reset;
    // Latency: out_valid cycle minus in_valid cycle, and that less G, over every output.
    int unsigned       latency_count;
    int                latency_min;
    int                latency_max;
    int                extra_min;
    int                extra_max;
    int                guard_min;
    int                guard_max;
    // Throughput: the longest run of out_valid clocks back to back.
    int unsigned       run_now;
    int unsigned       run_longest;
    // Drift: the largest abs(baseline_value - true baseline) over restored outputs, in 2^-A LSB.
    bit                has_reference;
    longint            deviation_max;
    int unsigned       deviation_count;
    int unsigned       reference_used;
    // The shut limit's restarts of the window, from the gate's rule on the pins.
    int unsigned       restarts;
    // Recovery: the output samples whose input was on the pins in cycle recover_from or later,
    // outside every trigger span, those of them restored, within the band and admitted, the
    // largest abs(out_data) among them and the first pins cycle of one that misses, and the ones
    // left out in a trigger span; over the whole case, outside the spans, the pins cycle from
    // which every output is restored within the band (-1 while the last output misses).
    bit                has_recovery;
    int unsigned       recover_from;
    longint            recover_band;
    int unsigned       recovery_count;
    int unsigned       recovery_restored;
    int unsigned       recovery_within;
    int unsigned       recovery_admitted;
    int unsigned       recovery_excluded;
    longint            recovery_largest;
    int                recovery_first_miss;
    int                recovery_settled;

    local bit          rst_log                  [$];
    // Per cycle: a reset pulse inside it (rst_n low between its edges, high at both).
    local bit          pulse_log                [$];
    local bit          pulse_next;
    local bit          registered_log           [$];
    local bit          clear_log                [$];
    local capture_t    capture_list             [$];
    local int          capture_at[int unsigned];
    local int          working;
    // Per pins cycle: the s1 slot (its capture, or -1 when not registered or in a flush) and the
    // window as the gate sees it in that cycle's clock (full, b).
    local int          slot_capture_log         [$];
    local bit          slot_valid_log           [$];
    local bit          slot_trig_log            [$];
    local longint      slot_data_log            [$];
    local bit          gate_full_log            [$];
    local longint      gate_baseline_log        [$];
    // The gate's counters over the s1 clocks, and per pins cycle whether its s1 slot was held and
    // whether it restarted the window.
    local int unsigned gate_hold;
    local int unsigned gate_trig_hold;
    local int unsigned gate_shut;
    local bit          slot_held_log            [$];
    local bit          slot_restart_log         [$];
    // The pins cycles of the registered triggers outside a flush, in order.
    local int unsigned trigger_log              [$];
    local sample_t     in_flight                [$];
    local pin_vector_t previous;
    // The window as the admitted outputs give it, for the capture in force at the output pins.
    local int          window_capture;
    local longint      window_samples           [$];
    local longint      window_sum;
    local int unsigned window_admitted;
    local bit          expect_sat_sticky;
    local bit          expect_config_error;
    local longint      references               [$];

    function new(params_t block_params, int unsigned print_limit);
      params = block_params;
      max_print = print_limit;
      errors = 0;
      samples = 0;
      taken = 0;
      outputs = 0;
      admitted = 0;
      restored = 0;
      saturated = 0;
      triggers = 0;
      gap_triggers = 0;
      out_trigs = 0;
      captures = 0;
      clamps = 0;
      discarded = 0;
      dropped = 0;
      cut = 0;
      in_reset = 0;
      latency_count = 0;
      latency_min = 0;
      latency_max = 0;
      extra_min = 0;
      extra_max = 0;
      guard_min = 0;
      guard_max = 0;
      run_now = 0;
      run_longest = 0;
      has_reference = 1'b0;
      deviation_max = 0;
      deviation_count = 0;
      reference_used = 0;
      restarts = 0;
      has_recovery = 1'b0;
      recover_from = 0;
      recover_band = 0;
      recovery_count = 0;
      recovery_restored = 0;
      recovery_within = 0;
      recovery_admitted = 0;
      recovery_excluded = 0;
      recovery_largest = 0;
      recovery_first_miss = -1;
      recovery_settled = -1;
      gate_hold = 0;
      gate_trig_hold = 0;
      gate_shut = 0;
      working = -1;
      window_capture = -1;
      window_sum = 0;
      window_admitted = 0;
      expect_sat_sticky = 1'b0;
      expect_config_error = 1'b0;
      pulse_next = 1'b0;
    endfunction

    function automatic void set_references(longint values[$]);
      references = values;
      has_reference = 1'b1;
    endfunction

    // The recovery rule of a shut case: the bound's pins cycle and the band in LSB.
    function automatic void set_recovery(int unsigned from_cycle, longint band);
      has_recovery = 1'b1;
      recover_from = from_cycle;
      recover_band = band;
    endfunction

    // Whether the recovery rule holds: at least one output sample from the bound on outside the
    // trigger spans, every one restored and within the band, one at least admitted.
    function automatic bit recovered();
      return recovery_count != 0 && recovery_restored == recovery_count
          && recovery_within == recovery_count && recovery_admitted != 0;
    endfunction

    local function automatic void error(int unsigned cycle, string text);
      errors++;
      if (errors <= max_print) $display("TARGET ERROR cycle %0d: %s", cycle, text);
    endfunction

    local function automatic void note_range(int value, int count, ref int low, ref int high);
      if (count == 0 || value < low) low = value;
      if (count == 0 || value > high) high = value;
    endfunction

    // The settings captured from the pins of this cycle, clamped as the specification states.
    local function automatic void capture(int unsigned cycle, pin_vector_t pins);
      capture_t settings;
      settings.cycle = cycle;
      settings.n = pins.avg_log2 > longint'(params.avg_log2_max) ? params.avg_log2_max
          : int'(pins.avg_log2);
      settings.threshold = longint'(pins.gate_threshold);
      settings.hold = pins.gate_hold > longint'(params.hold_max) ? params.hold_max
          : int'(pins.gate_hold);
      settings.guard = pins.pre_guard > longint'(params.pre_guard_max) ? params.pre_guard_max
          : int'(pins.pre_guard);
      settings.clamped = pins.avg_log2 > longint'(params.avg_log2_max)
          || pins.gate_hold > longint'(params.hold_max)
          || pins.pre_guard > longint'(params.pre_guard_max);
      capture_list.push_back(settings);
      capture_at[cycle] = capture_list.size() - 1;
      working = capture_list.size() - 1;
      captures++;
      if (settings.clamped) clamps++;
    endfunction

    // x minus the baseline b (A fraction bits), rounded half up, and whether it leaves DATA_W.
    local function automatic longint restore(longint data, longint baseline, output bit sat);
      longint q;
      longint high;
      longint low;
      high = (longint'(1) <<< (params.data_w - 1)) - 1;
      low = -(longint'(1) <<< (params.data_w - 1));
      q = floor_shift(
          (data <<< params.avg_log2_max) + (longint'(1) <<< (params.avg_log2_max - 1)) - baseline,
          params.avg_log2_max
      );
      sat = q > high || q < low;
      if (q > high) return high;
      if (q < low) return low;
      return q;
    endfunction

    // The window's outputs of this cycle: baseline_valid and baseline_value describe the window
    // after the admissions of the out_admitted clocks before this one, in the capture in force.
    local function automatic void check_window(int unsigned cycle, pin_vector_t pins);
      longint      expected_value;
      bit          expected_valid;
      int unsigned n;
      if (window_capture < 0) begin
        expected_valid = 1'b0;
        expected_value = 0;
      end else begin
        n = capture_list[window_capture].n;
        expected_valid = window_admitted >= (1 << n);
        expected_value = window_sum <<< (params.avg_log2_max - int'(n));
      end
      if (pins.baseline_valid[0] != expected_valid) begin
        error(cycle, $sformatf(
              "baseline_valid %0b after %0d admitted outputs since the last restart, expected %0b",
              pins.baseline_valid[0],
              window_admitted,
              expected_valid
              ));
      end
      if (to_signed(pins.baseline_value, params.s_w) != expected_value) begin
        error(cycle, $sformatf(
              "baseline_value %0d, the admitted outputs give S 2^(A-N) = %0d",
              to_signed(
                  pins.baseline_value, params.s_w
              ),
              expected_value
              ));
      end
    endfunction

    local function automatic void admit(longint data);
      int unsigned n;
      n = capture_list[window_capture].n;
      window_samples.push_back(data);
      window_sum += data;
      if (window_samples.size() > (1 << n)) window_sum -= window_samples.pop_front();
      window_admitted++;
    endfunction

    // One output sample: its latency, its trigger, its restore from its own x and the baseline on
    // the pins, and the trigger gate's rule for its admission.
    local function automatic void check_output(int unsigned cycle, pin_vector_t pins);
      sample_t  sample;
      int       latency;
      bit       sat;
      longint   expected_data;
      longint   baseline;
      capture_t settings;
      bit       withdrawn;
      bit       held;
      outputs++;
      if (pins.out_admitted[0]) admitted++;
      if (pins.restored_ok[0]) restored++;
      if (pins.out_sat[0]) saturated++;
      if (pins.out_trig[0]) out_trigs++;
      if (in_flight.size() == 0) begin
        error(cycle, "out_valid with no sample in flight");
        return;
      end
      sample  = in_flight.pop_front();
      latency = int'(cycle) - int'(sample.cycle);
      note_range(latency, latency_count, latency_min, latency_max);
      note_range(latency - int'(sample.guard), latency_count, extra_min, extra_max);
      note_range(int'(sample.guard), latency_count, guard_min, guard_max);
      latency_count++;
      if (latency != int'(sample.guard) + LATENCY_EXTRA) begin
        error(cycle, $sformatf(
              "the sample of cycle %0d out after %0d clocks, G + %0d = %0d",
              sample.cycle,
              latency,
              LATENCY_EXTRA,
              sample.guard + LATENCY_EXTRA
              ));
      end
      if (pins.out_trig[0] != sample.trig) begin
        error(cycle, $sformatf(
              "out_trig %0b, the sample of cycle %0d had in_trig %0b",
              pins.out_trig[0],
              sample.cycle,
              sample.trig
              ));
      end
      if (pins.restored_ok[0] != pins.baseline_valid[0]) begin
        error(cycle, "restored_ok differs from baseline_valid on an output sample");
      end
      baseline = to_signed(pins.baseline_value, params.s_w);
      if (pins.baseline_valid[0]) begin
        expected_data = restore(sample.data, baseline, sat);
      end else begin
        expected_data = sample.data;
        sat = 1'b0;
      end
      if (to_signed(pins.out_data, params.data_w) != expected_data || pins.out_sat[0] != sat) begin
        error(cycle, $sformatf(
              "out_data %0d out_sat %0b, x = %0d and b = %0d (valid %0b) give %0d and %0b",
              to_signed(
                  pins.out_data, params.data_w
              ),
              pins.out_sat[0],
              sample.data,
              baseline,
              pins.baseline_valid[0],
              expected_data,
              sat
              ));
      end
      // The gate's rule: a withdraw (a trigger, or self-gating against the window of its s1
      // clock) takes its own sample and the G before it; the hold counter (gate_slot) holds the
      // H after it, within one capture, unless the shut limit's restart clears it.
      settings = capture_list[sample.capture];
      withdrawn = 1'b0;
      held = 1'b0;
      for (int offset = 0; offset <= int'(settings.guard); offset++) begin
        if (withdraws(sample.cycle + offset, sample.capture)) withdrawn = 1'b1;
      end
      held = slot_held_log[sample.cycle];
      if (pins.out_admitted[0] != !(withdrawn || held)) begin
        error(cycle, $sformatf(
              "out_admitted %0b, sample of cycle %0d withdrawn %0b, held %0b (G %0d, H %0d)",
              pins.out_admitted[0],
              sample.cycle,
              withdrawn,
              held,
              settings.guard,
              settings.hold
              ));
      end
      if (pins.out_admitted[0]) begin
        if (int'(sample.capture) != window_capture) begin
          error(cycle, "an admitted output from another capture than the window's");
        end else begin
          admit(sample.data);
        end
      end
      if (has_recovery) note_recovery(cycle, sample, pins);
      if (has_reference) begin
        if (reference_used >= references.size()) begin
          error(cycle, "an output sample beyond the reference file's lines");
        end else begin
          if (pins.restored_ok[0]) begin
            if (deviation_count == 0 || abs_long(
                    baseline - references[reference_used]
                ) > deviation_max) begin
              deviation_max = abs_long(baseline - references[reference_used]);
            end
            deviation_count++;
          end
          reference_used++;
        end
      end
    endfunction

    // Whether the input of a pins cycle lies in the withdrawn and held span t - G .. t + H of a
    // trigger t of its own capture (G and H as captured).
    local function automatic bit in_trigger_span(int pins_cycle, int capture_index);
      capture_t settings;
      int       trigger_cycle;
      settings = capture_list[capture_index];
      for (int index = trigger_log.size() - 1; index >= 0; index--) begin
        trigger_cycle = int'(trigger_log[index]);
        if (trigger_cycle + int'(settings.hold) < pins_cycle) break;
        if (slot_capture_log[trigger_cycle] == capture_index
            && trigger_cycle - int'(settings.guard) <= pins_cycle) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // One output sample against the recovery rule, its input's pins cycle counted back from the
    // output by G + 3; a sample in a trigger span is left out.
    local function automatic void note_recovery(int unsigned cycle, sample_t sample,
                                                pin_vector_t pins);
      int     pins_cycle;
      longint magnitude;
      bit     good;
      pins_cycle = int'(cycle) - int'(sample.guard) - LATENCY_EXTRA;
      if (in_trigger_span(pins_cycle, int'(sample.capture))) begin
        if (pins_cycle >= int'(recover_from)) recovery_excluded++;
        return;
      end
      magnitude = abs_long(to_signed(pins.out_data, params.data_w));
      good = pins.restored_ok[0] && magnitude <= recover_band;
      if (!good) recovery_settled = -1;
      else if (recovery_settled < 0) recovery_settled = pins_cycle;
      if (pins_cycle < int'(recover_from)) return;
      if (recovery_count == 0 || magnitude > recovery_largest) recovery_largest = magnitude;
      recovery_count++;
      if (pins.restored_ok[0]) recovery_restored++;
      if (magnitude <= recover_band) recovery_within++;
      if (pins.out_admitted[0]) recovery_admitted++;
      if (!good && recovery_first_miss < 0) recovery_first_miss = pins_cycle;
    endfunction

    // A reset pulse inside the coming cycle, which the pins sampled at its end do not show.
    function automatic void reset_pulse();
      pulse_next = 1'b1;
    endfunction

    // Every pin of one cycle as sampled just before the edge that ends it (rst_n is its level at
    // that edge).
    function automatic void observe(int unsigned cycle, pin_vector_t pins);
      bit registered;
      bit first_registered;
      bit clear_at_edge;
      bit reset_now;
      rst_log.push_back(pins.rst_n[0]);
      pulse_log.push_back(pulse_next);
      pulse_next = 1'b0;
      // rst_n low at the edge that ends the cycle or in a pulse inside it: everything resets.
      reset_now = !pins.rst_n[0] || pulse_log[cycle];
      // The specification's release: the inputs of a cycle are registered when rst_n was high at
      // the two edges before it and at the edge that ends it, with no pulse since the first.
      registered = cycle >= 2 && rst_log[cycle] && !pulse_log[cycle] && rst_log[cycle-1]
          && !pulse_log[cycle-1] && rst_log[cycle-2];
      first_registered = registered && !registered_log[cycle-1];
      registered_log.push_back(registered);
      clear_log.push_back(registered && pins.status_clear[0]);

      if (reset_now) begin
        // Everything is cleared at once: samples in flight, the window, captures not yet landed.
        cut += in_flight.size();
        in_flight.delete();
        working = -1;
        window_capture = -1;
        window_samples.delete();
        window_sum = 0;
        window_admitted = 0;
        // A capture lands two edges after its pins: those of the two cycles before never land.
        for (int back = 1; back <= 2; back++) begin
          if (cycle >= back && capture_at.exists(cycle - back)) capture_at.delete(cycle - back);
        end
        expect_sat_sticky   = 1'b0;
        expect_config_error = 1'b0;
      end else if (cycle >= 3 && capture_at.exists(cycle - 3)) begin
        // A capture restarts the window at the edge two after its pins; the outputs show it from
        // the cycle after.
        window_capture = capture_at[cycle-3];
        window_samples.delete();
        window_sum = 0;
        window_admitted = 0;
      end else if (cycle >= 3 && slot_restart_log[cycle-3]) begin
        // The shut limit restarts the window at the edge ending the s1 clock of its slot, as a
        // capture does, in the capture in force.
        window_samples.delete();
        window_sum = 0;
        window_admitted = 0;
      end

      // Outputs: every one 0 in reset (flop outputs reset at once).
      if (reset_now && (pins.out_data != 0 || pins.out_valid != 0 || pins.out_sat != 0
          || pins.out_trig != 0 || pins.out_admitted != 0 || pins.restored_ok != 0
          || pins.baseline_valid != 0 || pins.baseline_value != 0 || pins.sat_sticky != 0
          || pins.config_error != 0)) begin
        error(cycle, "an output is not 0 in reset");
      end
      check_window(cycle, pins);
      if (pins.out_valid[0]) begin
        check_output(cycle, pins);
        run_now++;
        if (run_now > run_longest) run_longest = run_now;
      end else begin
        run_now = 0;
        if (pins.out_trig[0] || pins.out_admitted[0] || pins.restored_ok[0]) begin
          error(cycle, "out_trig, out_admitted or restored_ok high without out_valid");
        end
        if (cycle >= 1 && !reset_now
            && (pins.out_data != previous.out_data || pins.out_sat != previous.out_sat)) begin
          error(cycle, "out_data or out_sat changed without out_valid");
        end
      end
      while (in_flight.size() > 0
             && int'(in_flight[0].cycle + in_flight[0].guard) + LATENCY_EXTRA < int'(cycle)) begin
        sample_t lost;
        lost = in_flight.pop_front();
        error(cycle, $sformatf("the sample of cycle %0d never came out", lost.cycle));
      end

      log_gate_window(cycle, reset_now);
      gate_slot(cycle, reset_now);

      // The sticky flags: set by the event landing at this cycle's edge, cleared by the
      // status_clear registered two cycles before, the set winning.
      if (!reset_now) begin
        clear_at_edge = cycle >= 2 && clear_log[cycle-2];
        expect_sat_sticky = (pins.out_valid[0] && pins.out_sat[0])
            || (expect_sat_sticky && !clear_at_edge);
        expect_config_error = (cycle >= 2 && capture_at.exists(cycle - 2) &&
                               capture_list[capture_at[cycle-2]].clamped) ||
            (expect_config_error && !clear_at_edge);
      end
      if (pins.sat_sticky[0] != expect_sat_sticky) begin
        error(cycle, $sformatf(
              "sat_sticky %0b, the outputs and status_clear give %0b",
              pins.sat_sticky[0],
              expect_sat_sticky
              ));
      end
      if (pins.config_error[0] != expect_config_error) begin
        error(cycle, $sformatf(
              "config_error %0b, the captures and status_clear give %0b",
              pins.config_error[0],
              expect_config_error
              ));
      end

      // Inputs of this cycle, registered at the edge that ends it.
      if (pins.in_valid[0]) samples++;
      if (pins.in_valid[0] && !registered) in_reset++;
      if (registered) begin
        if (pins.flush[0]) begin
          // A flush drops every sample whose output would come from edge t + 2 on.
          while (in_flight.size() > 0 && int'(in_flight[$].cycle + in_flight[$].guard)
                 + LATENCY_EXTRA >= int'(cycle) + 2) begin
            void'(in_flight.pop_back());
            dropped++;
          end
          if (pins.in_valid[0]) discarded++;
        end
        if (first_registered || pins.flush[0]) capture(cycle, pins);
        if (working < 0) $fatal(1, "tb: a registered cycle without a capture");
        if (!pins.flush[0]) begin
          if (pins.in_trig[0]) begin
            triggers++;
            if (!pins.in_valid[0]) gap_triggers++;
            trigger_log.push_back(cycle);
          end
          if (pins.in_valid[0]) begin
            taken++;
            in_flight.push_back('{cycle: cycle, capture: working,
                                data: to_signed(pins.in_data, params.data_w),
                                trig: pins.in_trig[0], guard: capture_list[working].guard});
          end
        end
      end
      slot_capture_log.push_back(registered && !pins.flush[0] ? working : -1);
      slot_valid_log.push_back(pins.in_valid[0]);
      slot_trig_log.push_back(pins.in_trig[0]);
      slot_data_log.push_back(to_signed(pins.in_data, params.data_w));
      previous = pins;
    endfunction

    // Whether the s1 slot of the pins of this cycle self-gated, in the given capture: a valid
    // sample more than T from the baseline of its s1 clock with the window full.
    local function automatic bit self_gates(int unsigned pins_cycle, int capture_index);
      longint distance;
      longint limit;
      if (slot_capture_log[pins_cycle] != capture_index) return 1'b0;
      if (!slot_valid_log[pins_cycle] || !gate_full_log[pins_cycle+1]) return 1'b0;
      distance = (slot_data_log[pins_cycle] <<< params.avg_log2_max)
          - gate_baseline_log[pins_cycle+1];
      limit = capture_list[capture_index].threshold <<< params.avg_log2_max;
      return distance > limit || -distance > limit;
    endfunction

    // Whether the s1 slot of the pins of this cycle withdrew, in the given capture: its trigger
    // or self-gating.
    local function automatic bit withdraws(int unsigned pins_cycle, int capture_index);
      if (slot_capture_log[pins_cycle] != capture_index) return 1'b0;
      return slot_trig_log[pins_cycle] || self_gates(pins_cycle, capture_index);
    endfunction

    // The window in this cycle's clock as the gate sees it: the admissions up to this cycle's
    // edge, empty from the edge a capture or the shut limit restarts it (two after the pins of
    // its slot) and in reset.
    local function automatic void log_gate_window(int unsigned cycle, bit in_reset);
      int unsigned n;
      bit          restarted;
      restarted = cycle >= 2 && (capture_at.exists(cycle - 2) || slot_restart_log[cycle-2]);
      if (in_reset || window_capture < 0 || restarted) begin
        gate_full_log.push_back(1'b0);
        gate_baseline_log.push_back(0);
      end else begin
        n = capture_list[window_capture].n;
        gate_full_log.push_back(window_admitted >= (1 << n));
        gate_baseline_log.push_back(window_sum <<< (params.avg_log2_max - int'(n)));
      end
    endfunction

    // The gate in the s1 clock of the slot of the pins of the cycle before (this cycle's clock),
    // from the counters at the start of the clock: the slot is held while the hold counter is
    // nonzero, in a trigger's hold while the trigger-hold counter is; the shut counter counts the
    // self-gating samples without a trigger outside a trigger's hold, an admission clears it and
    // every other slot (a trigger's, one in a trigger's hold, a held one within T, an empty one)
    // leaves it, and the SHUT_LIMIT-th counted sample restarts the window and clears the hold. A
    // reset, a flush slot and a slot not registered clear all three.
    local function automatic void gate_slot(int unsigned cycle, bit in_reset);
      int unsigned pins_cycle;
      int          capture_index;
      int unsigned hold;
      bit          trig;
      bit          valid;
      bit          self_gate;
      bit          withdraw;
      bit          held;
      bit          in_trig_hold;
      bit          restart;
      if (cycle == 0) return;
      pins_cycle = cycle - 1;
      capture_index = slot_capture_log[pins_cycle];
      held = 1'b0;
      restart = 1'b0;
      if (in_reset || capture_index < 0) begin
        gate_hold = 0;
        gate_trig_hold = 0;
        gate_shut = 0;
      end else begin
        hold = capture_list[capture_index].hold;
        trig = slot_trig_log[pins_cycle];
        valid = slot_valid_log[pins_cycle];
        self_gate = self_gates(pins_cycle, capture_index);
        withdraw = trig || self_gate;
        held = gate_hold != 0;
        in_trig_hold = gate_trig_hold != 0;
        if (valid && !withdraw && !held) begin
          gate_shut = 0;
        end else if (self_gate && !trig && !in_trig_hold) begin
          if (gate_shut == params.shut_limit - 1) begin
            gate_shut = 0;
            restart   = 1'b1;
            restarts++;
          end else begin
            gate_shut++;
          end
        end
        if (restart) gate_hold = 0;
        else if (withdraw) gate_hold = hold;
        else if (gate_hold != 0) gate_hold--;
        if (trig) gate_trig_hold = hold;
        else if (gate_trig_hold != 0) gate_trig_hold--;
      end
      slot_held_log.push_back(held);
      slot_restart_log.push_back(restart);
    endfunction

    // After the last cycle: the samples still in flight are cut by the end of the case.
    function automatic void finish();
      cut += in_flight.size();
      in_flight.delete();
      if (has_reference && reference_used != references.size()) begin
        error(0, $sformatf(
              "%0d reference lines for %0d output samples", references.size(), reference_used));
      end
    endfunction
  endclass

endpackage
