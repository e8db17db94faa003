// tb_opah_cfd_pkg: classes of the opah_cfd top-level bench: vector, summary and event-reference
// file readers, pin driver, pin monitor, scoreboard (every expected output every cycle) and the
// meter of the block's targets (one sample per clock, the cfd_trig and time event latencies, the
// fine time against a float64 interpolation computed here from the samples on the pins, the walk).
package tb_opah_cfd_pkg;
  import tb_text_pkg::*;

  // One clock cycle of a case: the 12 driven inputs then the 8 expected outputs, in file order.
  // Signed fields hold their two's complement bits at port width.
  typedef struct {
    longint unsigned rst_n;
    longint unsigned in_valid;
    longint unsigned in_data;
    longint unsigned flush;
    longint unsigned status_clear;
    longint unsigned time_clear;
    longint unsigned cfd_delay;
    longint unsigned cfd_fraction;
    longint unsigned cfd_negative;
    longint unsigned arm_threshold;
    longint unsigned arm_hysteresis;
    longint unsigned cross_window;
    longint unsigned cfd_trig;
    longint unsigned time_valid;
    longint unsigned time_coarse;
    longint unsigned time_fine;
    longint unsigned time_gap;
    longint unsigned cfd_missed;
    longint unsigned missed_count;
    longint unsigned config_error;
  } pin_vector_t;

  localparam string FIELD_NAMES = {
    "rst_n in_valid in_data flush status_clear time_clear cfd_delay cfd_fraction cfd_negative ",
    "arm_threshold arm_hysteresis cross_window cfd_trig time_valid time_coarse time_fine time_gap ",
    "cfd_missed missed_count config_error"
  };

  // The block's parameters as the bench was built with them, and the pin widths they give.
  typedef struct {
    int data_w;
    int delay_max;
    int fraction_w;
    int fine_w;
    int window_max;
    int missed_w;
    int time_w;
    int delay_pin_w;
    int window_pin_w;
  } params_t;

  // What the bench reads of the block's own state each cycle, just before the edge that ends it:
  // whether its flops run, whether slot s2 carries a sample to judge, and whether that sample ends
  // a window as missed. Used only to show every sample judged one a clock and to count misses
  // against the model; expected values never come from here.
  typedef struct {
    bit running;
    bit judged;
    bit missed;
  } probe_t;

  function automatic string params_line(params_t params);
    return $sformatf(
        "# Params(DATA_W=%0d, DELAY_MAX=%0d, FRACTION_W=%0d, FINE_W=%0d, WINDOW_MAX=%0d, %s",
        params.data_w,
        params.delay_max,
        params.fraction_w,
        params.fine_w,
        params.window_max,
        $sformatf(
            "MISSED_W=%0d, TIME_W=%0d)", params.missed_w, params.time_w
        )
    );
  endfunction

  // Reads a <case>.vec file (tb_vector_pkg::vector_reader: every field hexadecimal and within
  // its port width).
  class vector_file extends tb_vector_pkg::vector_reader #(pin_vector_t);
    virtual function automatic pin_vector_t unpack(longint unsigned field_values[]);
      pin_vector_t row;
      row.rst_n = field_values[0];
      row.in_valid = field_values[1];
      row.in_data = field_values[2];
      row.flush = field_values[3];
      row.status_clear = field_values[4];
      row.time_clear = field_values[5];
      row.cfd_delay = field_values[6];
      row.cfd_fraction = field_values[7];
      row.cfd_negative = field_values[8];
      row.arm_threshold = field_values[9];
      row.arm_hysteresis = field_values[10];
      row.cross_window = field_values[11];
      row.cfd_trig = field_values[12];
      row.time_valid = field_values[13];
      row.time_coarse = field_values[14];
      row.time_fine = field_values[15];
      row.time_gap = field_values[16];
      row.cfd_missed = field_values[17];
      row.missed_count = field_values[18];
      row.config_error = field_values[19];
      return row;
    endfunction

    function automatic void load(string path, params_t params);
      expect_format("# Params(", params_line(params), "# rst_n ", "# ", FIELD_NAMES,
                    '{
                        1,
                        1,
                        params.data_w,
                        1,
                        1,
                        1,
                        params.delay_pin_w,
                        params.fraction_w,
                        1,
                        params.data_w,
                        params.data_w,
                        params.window_pin_w,
                        1,
                        1,
                        params.time_w,
                        params.fine_w,
                        1,
                        1,
                        params.missed_w,
                        1
                    });
      read(path);
    endfunction
  endclass

  // One time event as the model's <case>.ref lists it, in event order: the expected coarse and
  // fine, the model's float64 interpolation from the sample time_coarse names (in LSB), and for a
  // pulse of the walk its amplitude group (-1 otherwise) and true start (in stamp units).
  typedef struct {
    longint unsigned coarse;
    longint unsigned fine;
    real             reference;
    int              amplitude_group;
    real             t0;
  } event_ref_t;

  class ref_file;
    event_ref_t events[$];

    function automatic void load(string path, params_t params);
      int         file;
      int         line_number;
      int         fields;
      string      line;
      bit         params_seen;
      event_ref_t row;
      file = $fopen(path, "r");
      if (file == 0) $fatal(1, "cannot open event reference file %s", path);
      line_number = 0;
      params_seen = 1'b0;
      while ($fgets(
          line, file
      ) != 0) begin
        line_number++;
        if (line.len() == 0 || line[0] == "\n") continue;
        if (line[0] == "#") begin
          if (line.substr(0, 8) == "# Params(") begin
            if (trim_line(line) != params_line(params)) begin
              $fatal(1, "%s:%0d: references for another parameter set", path, line_number);
            end
            params_seen = 1'b1;
          end else if (line.substr(0, 13) == "# time_coarse ") begin
            if (trim_line(line) != "# time_coarse time_fine ref_fine group t0") begin
              $fatal(1, "%s:%0d: field list '%s' is not the bench's", path, line_number, trim_line(
                     line));
            end
          end
          continue;
        end
        if (!params_seen)
          $fatal(1, "%s:%0d: event line before the parameter line", path, line_number);
        fields = $sscanf(line, "%h %h %f %d %f", row.coarse, row.fine, row.reference,
                         row.amplitude_group, row.t0);
        if (fields != 5 || count_tokens(line) != 5) begin
          $fatal(1, "%s:%0d: %0d fields where 5 are expected", path, line_number, count_tokens(line
                 ));
        end
        events.push_back(row);
      end
      $fclose(file);
      if (!params_seen) $fatal(1, "%s: no parameter line", path);
    endfunction
  endclass

  // Drives the 12 inputs of a cycle just after the rising edge that starts it. rst_n is
  // asynchronous: a falling rst_n is driven in the middle of its cycle, a rising one with the rest.
  class pin_driver #(
      int DATA_W       = 16,
      int DELAY_PIN_W  = 7,
      int FRACTION_W   = 8,
      int FINE_W       = 10,
      int WINDOW_PIN_W = 9,
      int MISSED_W     = 16,
      int TIME_W       = 48
  );
    virtual tb_opah_cfd_if #(
        .DATA_W      (DATA_W),
        .DELAY_PIN_W (DELAY_PIN_W),
        .FRACTION_W  (FRACTION_W),
        .FINE_W      (FINE_W),
        .WINDOW_PIN_W(WINDOW_PIN_W),
        .MISSED_W    (MISSED_W),
        .TIME_W      (TIME_W)
    ) vif;

    function new(virtual tb_opah_cfd_if #(
                 .DATA_W      (DATA_W),
                 .DELAY_PIN_W (DELAY_PIN_W),
                 .FRACTION_W  (FRACTION_W),
                 .FINE_W      (FINE_W),
                 .WINDOW_PIN_W(WINDOW_PIN_W),
                 .MISSED_W    (MISSED_W),
                 .TIME_W      (TIME_W)
                 ) pins);
      vif = pins;
    endfunction

    // Before the first edge: every input idle and one falling rst_n edge over the random state.
    task automatic power_on();
      vif.rst_n = 1'b1;
      vif.in_data = '0;
      vif.in_valid = 1'b0;
      vif.flush = 1'b0;
      vif.status_clear = 1'b0;
      vif.time_clear = 1'b0;
      vif.cfd_delay = '0;
      vif.cfd_fraction = '0;
      vif.cfd_negative = 1'b0;
      vif.arm_threshold = '0;
      vif.arm_hysteresis = '0;
      vif.cross_window = '0;
      #1;
      vif.rst_n = 1'b0;
    endtask

    // Called at the rising edge that starts the cycle; returns in the middle of the cycle.
    task automatic drive(pin_vector_t vec, realtime skew, realtime half_period);
      #(skew);
      vif.in_data = DATA_W'(vec.in_data);
      vif.in_valid = vec.in_valid[0];
      vif.flush = vec.flush[0];
      vif.status_clear = vec.status_clear[0];
      vif.time_clear = vec.time_clear[0];
      vif.cfd_delay = DELAY_PIN_W'(vec.cfd_delay);
      vif.cfd_fraction = FRACTION_W'(vec.cfd_fraction);
      vif.cfd_negative = vec.cfd_negative[0];
      vif.arm_threshold = DATA_W'(vec.arm_threshold);
      vif.arm_hysteresis = DATA_W'(vec.arm_hysteresis);
      vif.cross_window = WINDOW_PIN_W'(vec.cross_window);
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
      int DATA_W       = 16,
      int DELAY_PIN_W  = 7,
      int FRACTION_W   = 8,
      int FINE_W       = 10,
      int WINDOW_PIN_W = 9,
      int MISSED_W     = 16,
      int TIME_W       = 48
  );
    virtual tb_opah_cfd_if #(
        .DATA_W      (DATA_W),
        .DELAY_PIN_W (DELAY_PIN_W),
        .FRACTION_W  (FRACTION_W),
        .FINE_W      (FINE_W),
        .WINDOW_PIN_W(WINDOW_PIN_W),
        .MISSED_W    (MISSED_W),
        .TIME_W      (TIME_W)
    ) vif;

    function new(virtual tb_opah_cfd_if #(
                 .DATA_W      (DATA_W),
                 .DELAY_PIN_W (DELAY_PIN_W),
                 .FRACTION_W  (FRACTION_W),
                 .FINE_W      (FINE_W),
                 .WINDOW_PIN_W(WINDOW_PIN_W),
                 .MISSED_W    (MISSED_W),
                 .TIME_W      (TIME_W)
                 ) pins);
      vif = pins;
    endfunction

    function automatic pin_vector_t sample ();
      pin_vector_t pins;
      pins.rst_n = 64'(vif.rst_n);
      pins.in_valid = 64'(vif.in_valid);
      pins.in_data = 64'(unsigned'(vif.in_data));
      pins.flush = 64'(vif.flush);
      pins.status_clear = 64'(vif.status_clear);
      pins.time_clear = 64'(vif.time_clear);
      pins.cfd_delay = 64'(vif.cfd_delay);
      pins.cfd_fraction = 64'(vif.cfd_fraction);
      pins.cfd_negative = 64'(vif.cfd_negative);
      pins.arm_threshold = 64'(unsigned'(vif.arm_threshold));
      pins.arm_hysteresis = 64'(vif.arm_hysteresis);
      pins.cross_window = 64'(vif.cross_window);
      pins.cfd_trig = 64'(vif.cfd_trig);
      pins.time_valid = 64'(vif.time_valid);
      pins.time_coarse = 64'(vif.time_coarse);
      pins.time_fine = 64'(vif.time_fine);
      pins.time_gap = 64'(vif.time_gap);
      pins.cfd_missed = 64'(vif.cfd_missed);
      pins.missed_count = 64'(vif.missed_count);
      pins.config_error = 64'(vif.config_error);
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
      if (cycle_failed) mismatch_cycles++;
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
        $display("MISMATCH cycle %0d (vector line %0d): an output not 0 while rst_n is low", cycle,
                 line_number);
      end
    endfunction

    local function automatic void compare_outputs(int unsigned cycle, int line_number,
                                                  pin_vector_t expected, pin_vector_t observed);
      compare_field(cycle, line_number, "cfd_trig", expected.cfd_trig, observed.cfd_trig);
      compare_field(cycle, line_number, "time_valid", expected.time_valid, observed.time_valid);
      compare_field(cycle, line_number, "time_coarse", expected.time_coarse, observed.time_coarse);
      compare_field(cycle, line_number, "time_fine", expected.time_fine, observed.time_fine);
      compare_field(cycle, line_number, "time_gap", expected.time_gap, observed.time_gap);
      compare_field(cycle, line_number, "cfd_missed", expected.cfd_missed, observed.cfd_missed);
      compare_field(cycle, line_number, "missed_count", expected.missed_count,
                    observed.missed_count);
      compare_field(cycle, line_number, "config_error", expected.config_error,
                    observed.config_error);
    endfunction
  endclass

  // A sample the block registered, as the pins showed it: its cycle and stamp, x' under the
  // polarity captured for it, c(n) in float64 from x' and the captured D and k (in LSB), and the
  // capture it belongs to.
  typedef struct {
    int unsigned     cycle;
    longint unsigned stamp;
    longint          corrected;
    real             c;
    int unsigned     capture;
  } sample_t;

  // Per amplitude group of the walk: the sum and sum of squares of t - t0 and their count.
  typedef struct {
    real         total;
    real         total_squares;
    real         low;
    real         high;
    int unsigned count;
  } walk_group_t;

  // Measures the targets from the pins, with the specification's reset release, capture, time base
  // and signal rebuilt from the input pins alone. Each time event is paired, in order, with a
  // cfd_trig; the sample its time_coarse names and its neighbour give the crossing pair n-1, n,
  // whose float64 interpolation t_ref = (n-1) + c(n-1) / (c(n-1) - c(n)) is computed here.
  class target_meter;
    params_t               params;
    int unsigned           max_print;
    int unsigned           errors;
    // Samples: on the pins, registered and taken (valid, not flushed), judged in slot s2.
    int unsigned           samples;
    int unsigned           taken;
    int unsigned           judged;
    int unsigned           judged_run;
    int unsigned           judged_run_max;
    // Outputs counted on the pins and misses counted in s2.
    int unsigned           trigs;
    int unsigned           events;
    int unsigned           misses;
    int unsigned           trigs_cut;
    // Latencies over the measured crossings, the fine-time error, the closest crossings.
    int unsigned           measured;
    int                    trig_latency_min;
    int                    trig_latency_max;
    int                    time_latency_min;
    int                    time_latency_max;
    real                   error_min;
    real                   error_max;
    real                   error_abs_max;
    real                   reference_diff_max;
    int                    closest;
    // The walk.
    walk_group_t           walk_groups[int];
    int unsigned           walk_pulses;

    local bit              rst_n_history       [3];
    local bit              registered_prev;
    local longint unsigned time_now;
    local int unsigned     capture_id;
    local int unsigned     delay;
    local int unsigned     fraction;
    local bit              negative;
    local longint          history             [$];
    local sample_t         records             [$];
    local bit              taken_log           [$];
    local bit              running_log         [$];
    local int unsigned     trig_cycles         [$];
    local int              last_crossing_cycle;
    local event_ref_t      references          [$];
    local int unsigned     event_index;

    function new(params_t block_params, int unsigned print_limit, event_ref_t event_refs[$]);
      params = block_params;
      max_print = print_limit;
      references = event_refs;
      errors = 0;
      samples = 0;
      taken = 0;
      judged = 0;
      judged_run = 0;
      judged_run_max = 0;
      trigs = 0;
      events = 0;
      misses = 0;
      trigs_cut = 0;
      measured = 0;
      trig_latency_min = 0;
      trig_latency_max = 0;
      time_latency_min = 0;
      time_latency_max = 0;
      error_min = 0.0;
      error_max = 0.0;
      error_abs_max = 0.0;
      reference_diff_max = 0.0;
      closest = -1;
      walk_pulses = 0;
      rst_n_history = '{1'b0, 1'b0, 1'b0};
      registered_prev = 1'b0;
      time_now = 0;
      capture_id = 0;
      delay = 1;
      fraction = 0;
      negative = 1'b0;
      last_crossing_cycle = -1;
      event_index = 0;
    endfunction

    local function automatic void error(int unsigned cycle, string text);
      errors++;
      if (errors <= max_print) $display("TARGET ERROR cycle %0d: %s", cycle, text);
    endfunction

    local function automatic longint unsigned time_mask(longint unsigned value);
      return params.time_w >= 64 ? value : value & ((64'd1 << params.time_w) - 1);
    endfunction

    local function automatic longint to_signed(longint unsigned value, int width);
      longint unsigned sign;
      sign = 64'd1 << (width - 1);
      return longint'(value ^ sign) - longint'(sign);
    endfunction

    // The settings capture, clamped as the specification says: D 0 gives 1, above DELAY_MAX gives
    // DELAY_MAX; k and the polarity as on the pins. The delay history restarts.
    local function automatic void capture(pin_vector_t pins);
      capture_id++;
      delay = pins.cfd_delay == 0 ? 1 :
          (pins.cfd_delay > 64'(params.delay_max) ? params.delay_max : int'(pins.cfd_delay));
      fraction = int'(pins.cfd_fraction);
      negative = pins.cfd_negative[0];
      history.delete();
    endfunction

    // x' of a sample: the sample, or its negation saturated to the largest value.
    local function automatic longint corrected(longint unsigned data);
      longint value;
      longint largest;
      value   = to_signed(data, params.data_w);
      largest = (longint'(1) <<< (params.data_w - 1)) - 1;
      if (!negative) return value;
      return (-value > largest) ? largest : -value;
    endfunction

    local function automatic void take_sample(int unsigned cycle, pin_vector_t pins);
      sample_t record;
      longint  delayed;
      record.cycle = cycle;
      record.stamp = time_now;
      record.corrected = corrected(pins.in_data);
      delayed = (history.size() >= delay) ? history[history.size()-delay] : 0;
      // Exact in float64: k / 2^FRACTION_W is dyadic and every value is far below 2^53.
      record.c = real'(fraction) / real'(longint'(1) <<< params.fraction_w) *
          real'(record.corrected) - real'(delayed);
      record.capture = capture_id;
      history.push_back(record.corrected);
      records.push_back(record);
    endfunction

    // The crossing pair of a time event: the newest sample before its cfd_trig whose stamp is
    // time_coarse and that, with its neighbour in the same capture, forms c(n-1) > 0 >= c(n): as
    // n-1, or as n when c(n) = 0 (then time_fine is 0). Returns 0 when there is none.
    local function automatic bit find_pair(longint unsigned coarse, longint unsigned fine,
                                           int unsigned trig_cycle, output int earlier,
                                           output int later, output bit names_later);
      for (int index = records.size() - 1; index >= 0; index--) begin
        if (records[index].cycle >= trig_cycle || records[index].stamp != coarse) continue;
        if (fine == 0 && records[index].c == 0.0 && index > 0 &&
            records[index-1].capture == records[index].capture && records[index-1].c > 0.0) begin
          earlier = index - 1;
          later = index;
          names_later = 1'b1;
          return 1'b1;
        end
        if (index + 1 < records.size() && records[index+1].capture == records[index].capture &&
            records[index+1].cycle < trig_cycle && records[index].c > 0.0 &&
            records[index+1].c <= 0.0) begin
          earlier = index;
          later = index + 1;
          names_later = 1'b0;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    local function automatic void measure_event(int unsigned cycle, pin_vector_t pins);
      int unsigned trig_cycle;
      int          earlier;
      int          later;
      bit          names_later;
      real         interpolation;
      real         error_lsb;
      real         fine_one;
      int          trig_latency;
      int          time_latency;
      event_ref_t  expected;
      walk_group_t entry;
      real         delta;
      events++;
      if (trig_cycles.size() == 0) begin
        error(cycle, "time_valid without a cfd_trig before it");
        return;
      end
      trig_cycle   = trig_cycles.pop_front();
      time_latency = int'(cycle - trig_cycle);
      if (!find_pair(
              pins.time_coarse, pins.time_fine, trig_cycle, earlier, later, names_later
          )) begin
        error(cycle, $sformatf(
              "time event (coarse %0d, fine %0d) names no crossing pair of %s",
              pins.time_coarse,
              pins.time_fine,
              "samples on the pins"
              ));
        return;
      end
      trig_latency = int'(trig_cycle - records[later].cycle);
      fine_one = real'(longint'(1) <<< params.fine_w);
      // The float64 interpolation from the sample time_coarse names, in LSB of time_fine.
      if (names_later) begin
        interpolation = 0.0;
      end else begin
        interpolation = records[earlier].c / (records[earlier].c - records[later].c) * fine_one;
      end
      error_lsb = interpolation - real'(pins.time_fine);
      if (pins.time_gap[0] != (records[later].cycle != records[earlier].cycle + 1)) begin
        error(cycle, $sformatf(
              "time_gap %0d for samples of cycles %0d and %0d",
              pins.time_gap,
              records[earlier].cycle,
              records[later].cycle
              ));
      end
      if (measured == 0 || trig_latency < trig_latency_min) trig_latency_min = trig_latency;
      if (measured == 0 || trig_latency > trig_latency_max) trig_latency_max = trig_latency;
      if (measured == 0 || time_latency < time_latency_min) time_latency_min = time_latency;
      if (measured == 0 || time_latency > time_latency_max) time_latency_max = time_latency;
      if (measured == 0 || error_lsb < error_min) error_min = error_lsb;
      if (measured == 0 || error_lsb > error_max) error_max = error_lsb;
      if ((error_lsb < 0.0 ? -error_lsb : error_lsb) > error_abs_max) begin
        error_abs_max = error_lsb < 0.0 ? -error_lsb : error_lsb;
      end
      if (last_crossing_cycle >= 0 &&
          (closest < 0 || int'(records[later].cycle) - last_crossing_cycle < closest)) begin
        closest = int'(records[later].cycle) - last_crossing_cycle;
      end
      last_crossing_cycle = int'(records[later].cycle);
      measured++;

      // The model's reference of the same event, and the walk pulse it belongs to.
      if (event_index >= references.size()) begin
        error(cycle, $sformatf(
              "time event %0d, the model's reference lists %0d", event_index + 1, references.size()
              ));
        return;
      end
      expected = references[event_index];
      event_index++;
      if (expected.coarse != pins.time_coarse || expected.fine != pins.time_fine) begin
        error(cycle, $sformatf(
              "time event (%0d, %0d), the model's reference (%0d, %0d)",
              pins.time_coarse,
              pins.time_fine,
              expected.coarse,
              expected.fine
              ));
      end
      delta = interpolation - expected.reference;
      if (delta < 0.0) delta = -delta;
      if (delta > reference_diff_max) reference_diff_max = delta;
      if (expected.amplitude_group >= 0) begin
        delta = real'(pins.time_coarse) + real'(pins.time_fine) / fine_one - expected.t0;
        if (!walk_groups.exists(expected.amplitude_group)) begin
          entry = '{total: 0.0, total_squares: 0.0, low: delta, high: delta, count: 0};
        end else begin
          entry = walk_groups[expected.amplitude_group];
        end
        entry.total += delta;
        entry.total_squares += delta * delta;
        if (delta < entry.low) entry.low = delta;
        if (delta > entry.high) entry.high = delta;
        entry.count++;
        walk_groups[expected.amplitude_group] = entry;
        walk_pulses++;
      end
    endfunction

    // A reset pulse inside the coming cycle, which the pins sampled at its end do not show: the
    // reset history restarts as from rst_n's falling edge.
    function automatic void reset_pulse();
      rst_n_history = '{1'b0, 1'b0, 1'b0};
    endfunction

    // pins as sampled just before the edge that ends the cycle (rst_n is its level at that edge),
    // probe the block's s2 slot of the same cycle.
    function automatic void observe(int unsigned cycle, pin_vector_t pins, probe_t probe);
      bit registered;
      bit first_registered;
      bit sample_in;
      bit expect_judged;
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
      // of a flush cycle are captured, and a flush discards its own cycle's sample.
      if (first_registered) time_now = 0;
      if (registered && (first_registered || pins.flush[0])) capture(pins);
      if (pins.in_valid[0]) samples++;
      sample_in = registered && pins.in_valid[0] && !pins.flush[0];
      if (sample_in) begin
        taken++;
        take_sample(cycle, pins);
      end

      // One sample per clock: each sample taken is judged in s2 two clocks after its pins cycle,
      // unless a reset cuts it.
      taken_log.push_back(sample_in);
      running_log.push_back(probe.running);
      expect_judged = cycle >= 2 && taken_log[cycle-2] && running_log[cycle-1] && probe.running;
      if (probe.running && probe.judged != expect_judged) begin
        error(cycle, $sformatf(
              "slot s2 judges a sample %0b where the pins of two clocks before %s",
              probe.judged,
              expect_judged ? "give one" : "give none"
              ));
      end
      if (probe.running && probe.judged) begin
        judged++;
        judged_run++;
        if (judged_run > judged_run_max) judged_run_max = judged_run;
      end else begin
        judged_run = 0;
      end
      if (probe.running && probe.missed) misses++;

      // A reset loses the divisions in flight.
      if (!probe.running) begin
        trigs_cut += trig_cycles.size();
        trig_cycles.delete();
      end
      if (pins.cfd_trig[0]) begin
        trigs++;
        trig_cycles.push_back(cycle);
      end
      if (pins.time_valid[0]) measure_event(cycle, pins);

      if (registered) time_now = pins.time_clear[0] ? 0 : time_mask(time_now + 1);
      registered_prev = registered;
    endfunction

    // After the last cycle: every event of the model's reference was seen, and every cfd_trig
    // has its time event unless a reset cut it.
    function automatic void finish(int unsigned cycle);
      if (trig_cycles.size() != 0) begin
        error(cycle, $sformatf(
              "%0d cfd_trig pulses without their time event at the end", trig_cycles.size()));
      end
      if (event_index != references.size()) begin
        error(cycle, $sformatf(
              "%0d time events, the model's reference lists %0d", event_index, references.size()));
      end
    endfunction

    // The walk: the spread over amplitude groups of the mean of t - t0, and the largest rms and
    // peak-to-peak spread of t - t0 within a group (the phase jitter).
    function automatic bit walk(output real spread, output real jitter_rms, output real jitter_pp);
      real mean;
      real low;
      real high;
      real rms;
      bit  first;
      spread = 0.0;
      jitter_rms = 0.0;
      jitter_pp = 0.0;
      if (walk_groups.size() == 0) return 1'b0;
      first = 1'b1;
      foreach (walk_groups[amplitude]) begin
        mean = walk_groups[amplitude].total / walk_groups[amplitude].count;
        rms  = walk_groups[amplitude].total_squares / walk_groups[amplitude].count - mean * mean;
        rms  = rms > 0.0 ? $sqrt(rms) : 0.0;
        if (rms > jitter_rms) jitter_rms = rms;
        if (walk_groups[amplitude].high - walk_groups[amplitude].low > jitter_pp) begin
          jitter_pp = walk_groups[amplitude].high - walk_groups[amplitude].low;
        end
        if (first || mean < low) low = mean;
        if (first || mean > high) high = mean;
        first = 1'b0;
      end
      spread = high - low;
      return 1'b1;
    endfunction
  endclass

endpackage
