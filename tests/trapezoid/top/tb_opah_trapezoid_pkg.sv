// tb_opah_trapezoid_pkg: classes of the opah_trapezoid top-level bench: vector, reference and
// summary file readers, pin driver, pin monitor, scoreboard (every expected output every cycle) and
// the meter of the block's targets (throughput, latencies, accuracy, flat top), from the pins.
package tb_opah_trapezoid_pkg;
  import tb_text_pkg::*;

  // The specification's fixed pipeline: in_valid in cycle t gives trap_valid in cycle t + 4.
  localparam int SPEC_LATENCY = 4;
  // A sample still without its trap_valid this many clocks after its cycle is lost.
  localparam int LOST_AFTER = 16;

  // One clock cycle of a case: the 13 driven fields then the 9 expected outputs, in file order.
  // Signed fields hold their two's complement bits at port width. rst_pulse is no port: with rst_n
  // 0 it makes the cycle's low rst_n a pulse between the falling clock edge and the next rising
  // edge; in a monitor's sample it says that such a pulse was seen.
  typedef struct {
    longint unsigned rst_n;
    longint unsigned rst_pulse;
    longint unsigned in_valid;
    longint unsigned in_data;
    longint unsigned in_trig;
    longint unsigned flush;
    longint unsigned status_clear;
    longint unsigned rise;
    longint unsigned flat;
    longint unsigned decay;
    longint unsigned trap_shift;
    longint unsigned energy_shift;
    longint unsigned peak_delay;
    longint unsigned trap_valid;
    longint unsigned trap_data;
    longint unsigned trap_sat;
    longint unsigned energy_valid;
    longint unsigned energy;
    longint unsigned energy_sat;
    longint unsigned energy_pileup;
    longint unsigned config_error;
    longint unsigned trig_orphan;
  } pin_vector_t;

  localparam string FIELD_NAMES = {
    "rst_n rst_pulse in_valid in_data in_trig flush status_clear rise flat decay trap_shift ",
    "energy_shift peak_delay trap_valid trap_data trap_sat energy_valid energy energy_sat ",
    "energy_pileup config_error trig_orphan"
  };

  // The block's parameters as the bench was built with them, and the derived constants the
  // vectors state.
  typedef struct {
    int data_w;
    int rise_max;
    int flat_max;
    int decay_w;
    int decay_frac;
    int energy_w;
    int peak_max;
    int s_w;
    int shift_max;
    int rise_pin_w;
    int flat_pin_w;
    int shift_pin_w;
    int peak_pin_w;
  } params_t;

  // Only the characters of the given set, at least one.
  function automatic bit token_of(string token, string allowed);
    bit found;
    if (token.len() == 0) return 1'b0;
    for (int index = 0; index < token.len(); index++) begin
      found = 1'b0;
      for (int scan = 0; scan < allowed.len(); scan++) begin
        if (token[index] == allowed[scan]) found = 1'b1;
      end
      if (!found) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Two's complement bits of a width-bit field as a signed value.
  function automatic longint to_signed(longint unsigned value, int width);
    if (width >= 64) return longint'(value);
    if (value[width-1]) return longint'(value) - (longint'(1) << width);
    return longint'(value);
  endfunction

  function automatic longint unsigned clamp_setting(longint unsigned value, longint unsigned low,
                                                    longint unsigned high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // The parameter line of the vectors written for this parameter set.
  function automatic string params_line(params_t params);
    return $sformatf(
        "# Params(DATA_W=%0d, RISE_MAX=%0d, FLAT_MAX=%0d, DECAY_W=%0d, DECAY_FRAC=%0d, %s",
        params.data_w,
        params.rise_max,
        params.flat_max,
        params.decay_w,
        params.decay_frac,
        $sformatf(
            "ENERGY_W=%0d, PEAK_MAX=%0d), S_W %0d, SHIFT_MAX %0d, LATENCY %0d",
            params.energy_w,
            params.peak_max,
            params.s_w,
            params.shift_max,
            SPEC_LATENCY
        )
    );
  endfunction

  // Reads a <case>.vec file (tb_vector_pkg::vector_reader: every field hexadecimal and within
  // its port width).
  class vector_file extends tb_vector_pkg::vector_reader #(pin_vector_t);
    virtual function automatic pin_vector_t unpack(longint unsigned field_values[]);
      pin_vector_t row;
      row.rst_n = field_values[0];
      row.rst_pulse = field_values[1];
      row.in_valid = field_values[2];
      row.in_data = field_values[3];
      row.in_trig = field_values[4];
      row.flush = field_values[5];
      row.status_clear = field_values[6];
      row.rise = field_values[7];
      row.flat = field_values[8];
      row.decay = field_values[9];
      row.trap_shift = field_values[10];
      row.energy_shift = field_values[11];
      row.peak_delay = field_values[12];
      row.trap_valid = field_values[13];
      row.trap_data = field_values[14];
      row.trap_sat = field_values[15];
      row.energy_valid = field_values[16];
      row.energy = field_values[17];
      row.energy_sat = field_values[18];
      row.energy_pileup = field_values[19];
      row.config_error = field_values[20];
      row.trig_orphan = field_values[21];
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
                        params.rise_pin_w,
                        params.flat_pin_w,
                        params.decay_w,
                        params.shift_pin_w,
                        params.shift_pin_w,
                        params.peak_pin_w,
                        1,
                        params.data_w,
                        1,
                        1,
                        params.energy_w,
                        1,
                        1,
                        1,
                        1
                    });
      read(path);
    endfunction
  endclass

  // One line of a <case>.ref file: a trapezoid sample (T) or an energy event (E) on the pins in
  // that cycle, its float64 reference in output LSB and whether the accuracy target applies.
  typedef struct {
    byte kind;
    int  cycle;
    real value;
    bit  applies;
  } reference_t;

  // Reads a <case>.ref file; a missing file or any malformed line is fatal.
  class reference_file;
    reference_t entries[$];

    function automatic void load(string path);
      int         file;
      int         line_number;
      int         applies;
      string      line;
      string      tokens      [$];
      reference_t entry;
      file = $fopen(path, "r");
      if (file == 0) $fatal(1, "cannot open reference file %s", path);
      line_number = 0;
      while ($fgets(
          line, file
      ) != 0) begin
        line_number++;
        if (line.len() == 0 || line[0] == "\n" || line[0] == "#") continue;
        line = trim_line(line);
        if (line.len() < 3 || (line[0] != "T" && line[0] != "E") || line[1] != " " || count_tokens(
                line
            ) != 4) begin
          $fatal(1, "%s:%0d: malformed reference line '%s'", path, line_number, line);
        end
        split_tokens(line, tokens);
        if (!token_of(
                tokens[1], "0123456789"
            ) || !token_of(
                tokens[2], "0123456789.-+eE"
            ) || (tokens[3] != "0" && tokens[3] != "1")) begin
          $fatal(1, "%s:%0d: malformed reference line '%s'", path, line_number, line);
        end
        entry.cycle = tokens[1].atoi();
        entry.value = tokens[2].atoreal();
        applies = tokens[3].atoi();
        entry.kind = line[0];
        entry.applies = applies[0];
        if (entries.size() > 0 && entry.cycle < entries[$].cycle) begin
          $fatal(1, "%s:%0d: reference lines out of cycle order", path, line_number);
        end
        entries.push_back(entry);
      end
      $fclose(file);
    endfunction
  endclass

  // Drives the 12 inputs of a cycle just after the rising edge that starts it. rst_n is
  // asynchronous: a falling rst_n is driven in the middle of its cycle, a rising one with the rest;
  // a reset pulse falls and rises again within its cycle (reset_pulse_fall, reset_pulse_rise).
  class pin_driver #(
      int DATA_W      = 16,
      int DECAY_W     = 24,
      int ENERGY_W    = 24,
      int RISE_PIN_W  = 9,
      int FLAT_PIN_W  = 9,
      int SHIFT_PIN_W = 6,
      int PEAK_PIN_W  = 11
  );
    virtual tb_opah_trapezoid_if #(
        .DATA_W     (DATA_W),
        .DECAY_W    (DECAY_W),
        .ENERGY_W   (ENERGY_W),
        .RISE_PIN_W (RISE_PIN_W),
        .FLAT_PIN_W (FLAT_PIN_W),
        .SHIFT_PIN_W(SHIFT_PIN_W),
        .PEAK_PIN_W (PEAK_PIN_W)
    ) vif;

    function new(virtual tb_opah_trapezoid_if #(
                 .DATA_W     (DATA_W),
                 .DECAY_W    (DECAY_W),
                 .ENERGY_W   (ENERGY_W),
                 .RISE_PIN_W (RISE_PIN_W),
                 .FLAT_PIN_W (FLAT_PIN_W),
                 .SHIFT_PIN_W(SHIFT_PIN_W),
                 .PEAK_PIN_W (PEAK_PIN_W)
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
      vif.rise = RISE_PIN_W'(1);
      vif.flat = '0;
      vif.decay = '0;
      vif.trap_shift = '0;
      vif.energy_shift = '0;
      vif.peak_delay = '0;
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
      vif.rise = RISE_PIN_W'(vec.rise);
      vif.flat = FLAT_PIN_W'(vec.flat);
      vif.decay = DECAY_W'(vec.decay);
      vif.trap_shift = SHIFT_PIN_W'(vec.trap_shift);
      vif.energy_shift = SHIFT_PIN_W'(vec.energy_shift);
      vif.peak_delay = PEAK_PIN_W'(vec.peak_delay);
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
      int DATA_W      = 16,
      int DECAY_W     = 24,
      int ENERGY_W    = 24,
      int RISE_PIN_W  = 9,
      int FLAT_PIN_W  = 9,
      int SHIFT_PIN_W = 6,
      int PEAK_PIN_W  = 11
  );
    virtual tb_opah_trapezoid_if #(
        .DATA_W     (DATA_W),
        .DECAY_W    (DECAY_W),
        .ENERGY_W   (ENERGY_W),
        .RISE_PIN_W (RISE_PIN_W),
        .FLAT_PIN_W (FLAT_PIN_W),
        .SHIFT_PIN_W(SHIFT_PIN_W),
        .PEAK_PIN_W (PEAK_PIN_W)
    ) vif;

    function new(virtual tb_opah_trapezoid_if #(
                 .DATA_W     (DATA_W),
                 .DECAY_W    (DECAY_W),
                 .ENERGY_W   (ENERGY_W),
                 .RISE_PIN_W (RISE_PIN_W),
                 .FLAT_PIN_W (FLAT_PIN_W),
                 .SHIFT_PIN_W(SHIFT_PIN_W),
                 .PEAK_PIN_W (PEAK_PIN_W)
                 ) pins);
      vif = pins;
    endfunction

    // The falls of rst_n counted by the interface up to the last end-of-cycle sample.
    local int unsigned rst_n_falls_seen = 0;

    // An output bit that is X or Z reads as a mismatch against any expected value. With
    // end_of_cycle, rst_pulse tells whether rst_n fell since the last such sample and is high
    // again: a pulse that no edge saw.
    function automatic pin_vector_t sample (bit end_of_cycle = 1'b1);
      pin_vector_t pins;
      pins.rst_n = 64'(vif.rst_n);
      pins.rst_pulse = 0;
      if (end_of_cycle) begin
        pins.rst_pulse   = 64'(vif.rst_n && vif.rst_n_falls != rst_n_falls_seen);
        rst_n_falls_seen = vif.rst_n_falls;
      end
      pins.in_valid = 64'(vif.in_valid);
      pins.in_data = 64'(unsigned'(vif.in_data));
      pins.in_trig = 64'(vif.in_trig);
      pins.flush = 64'(vif.flush);
      pins.status_clear = 64'(vif.status_clear);
      pins.rise = 64'(vif.rise);
      pins.flat = 64'(vif.flat);
      pins.decay = 64'(vif.decay);
      pins.trap_shift = 64'(vif.trap_shift);
      pins.energy_shift = 64'(vif.energy_shift);
      pins.peak_delay = 64'(vif.peak_delay);
      pins.trap_valid = 64'(vif.trap_valid);
      pins.trap_data = 64'(unsigned'(vif.trap_data));
      pins.trap_sat = 64'(vif.trap_sat);
      pins.energy_valid = 64'(vif.energy_valid);
      pins.energy = 64'(unsigned'(vif.energy));
      pins.energy_sat = 64'(vif.energy_sat);
      pins.energy_pileup = 64'(vif.energy_pileup);
      pins.config_error = 64'(vif.config_error);
      pins.trig_orphan = 64'(vif.trig_orphan);
      return pins;
    endfunction
  endclass

  // Compares the 9 expected outputs of every cycle with the sampled pins; prints the first few.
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
      compare_field(cycle, line_number, "trap_valid", expected.trap_valid, observed.trap_valid);
      compare_field(cycle, line_number, "trap_data", expected.trap_data, observed.trap_data);
      compare_field(cycle, line_number, "trap_sat", expected.trap_sat, observed.trap_sat);
      compare_field(cycle, line_number, "energy_valid", expected.energy_valid,
                    observed.energy_valid);
      compare_field(cycle, line_number, "energy", expected.energy, observed.energy);
      compare_field(cycle, line_number, "energy_sat", expected.energy_sat, observed.energy_sat);
      compare_field(cycle, line_number, "energy_pileup", expected.energy_pileup,
                    observed.energy_pileup);
      compare_field(cycle, line_number, "config_error", expected.config_error,
                    observed.config_error);
      compare_field(cycle, line_number, "trig_orphan", expected.trig_orphan, observed.trig_orphan);
      checked_cycles++;
      if (cycle_failed) mismatch_cycles++;
    endfunction

    // Every output 0 while rst_n is low in a reset pulse: the reset clears them at once.
    function automatic void compare_quiet(int unsigned cycle, int line_number,
                                          pin_vector_t observed);
      cycle_failed = 1'b0;
      compare_field(cycle, line_number, "trap_valid in the reset pulse", 0, observed.trap_valid);
      compare_field(cycle, line_number, "trap_data in the reset pulse", 0, observed.trap_data);
      compare_field(cycle, line_number, "trap_sat in the reset pulse", 0, observed.trap_sat);
      compare_field(cycle, line_number, "energy_valid in the reset pulse", 0,
                    observed.energy_valid);
      compare_field(cycle, line_number, "energy in the reset pulse", 0, observed.energy);
      compare_field(cycle, line_number, "energy_sat in the reset pulse", 0, observed.energy_sat);
      compare_field(cycle, line_number, "energy_pileup in the reset pulse", 0,
                    observed.energy_pileup);
      compare_field(cycle, line_number, "config_error in the reset pulse", 0,
                    observed.config_error);
      compare_field(cycle, line_number, "trig_orphan in the reset pulse", 0, observed.trig_orphan);
      if (cycle_failed) mismatch_cycles++;
    endfunction
  endclass

  // A capture of the settings as the pins show it: reset release or flush.
  typedef struct {
    int unsigned cycle;
    int unsigned k;
    int unsigned m;
    int unsigned peak_delay;
    bit          clamped;
  } epoch_t;

  // A sample the block registered and no flush dropped: its pins cycle, its capture, its index n
  // since that capture and its trigger.
  typedef struct {
    int unsigned cycle;
    int unsigned epoch;
    int unsigned index;
    bit          trig;
  } sample_t;

  // A trapezoid output as the pins show it, with the sample it belongs to.
  typedef struct {
    int unsigned index;
    int unsigned cycle;
    longint      value;
  } output_t;

  // Measures the targets from the pins alone, with the specification's reset release, settings
  // capture, flush and peak capture rebuilt from the input pins: the latency of every trapezoid
  // sample (the sample stream popped in order at each trap_valid), the throughput over stretches of
  // consecutive samples, the latency of every energy event from its trigger's sample, the error to
  // the float64 reference and, in the matched-M cases, the flat top and the tail.
  class target_meter;
    params_t           params;
    int unsigned       max_print;
    int unsigned       errors;
    // Counts to compare with the model's summary.
    int unsigned       samples;
    int unsigned       outputs;
    int unsigned       triggers;
    int unsigned       events;
    int unsigned       pileups;
    int unsigned       orphans;
    int unsigned       trap_sats;
    int unsigned       energy_sats;
    int unsigned       captures;
    int unsigned       clamps;
    int unsigned       discarded;
    int unsigned       dropped;
    int unsigned       cut;
    int unsigned       in_reset;
    // Reset pulses seen on rst_n between two edges.
    int unsigned       reset_pulses;
    // Trapezoid latency over every output.
    int unsigned       latency_count;
    int                latency_min;
    int                latency_max;
    // Throughput over stretches of consecutive samples.
    int unsigned       stretch_samples;
    int unsigned       stretch_outputs;
    int unsigned       stretch_count;
    int unsigned       stretch_longest;
    // Energy events: trigger to energy_valid, energy sample to energy_valid, and trigger to
    // energy_valid less the peaking delay over the events with in_valid high throughout.
    int unsigned       energy_count;
    int                energy_latency_min;
    int                energy_latency_max;
    int                energy_pipeline_min;
    int                energy_pipeline_max;
    int unsigned       gapless_count;
    int                gapless_offset_min;
    int                gapless_offset_max;
    // Accuracy against the float64 reference.
    int unsigned       trap_error_count;
    real               trap_error_max;
    int unsigned       energy_error_count;
    real               energy_error_max;
    // Flat top and tail of the pulses of a matched-M case.
    int unsigned       flat_pulses;
    longint            flat_span_max;
    longint            tail_max;

    // Per cycle: rst_n high through the cycle; a reset pulse in it (rst_n high at its end edge).
    local bit          rst_log             [$];
    local bit          pulse_log           [$];
    local bit          registered_log      [$];
    local bit          valid_log           [$];
    local bit          flush_log           [$];
    local bit          trap_valid_log      [$];
    local bit          energy_valid_log    [$];
    local longint      trap_data_log       [$];
    local longint      energy_log          [$];
    local epoch_t      epochs              [$];
    local sample_t     in_flight           [$];
    local output_t     epoch_outputs       [$] [$];
    local sample_t     epoch_triggers      [$] [$];
    local int unsigned next_index;
    local bit          epoch_open;
    // The peak capture as the specification states it, over the samples in order.
    local int          track_epoch;
    local bit          track_pending;
    local int unsigned track_start_index;
    local int unsigned track_start_cycle;
    local bit          track_mark;
    local pin_vector_t previous_pins;

    function new(params_t block_params, int unsigned print_limit);
      params = block_params;
      max_print = print_limit;
      errors = 0;
      samples = 0;
      outputs = 0;
      triggers = 0;
      events = 0;
      pileups = 0;
      orphans = 0;
      trap_sats = 0;
      energy_sats = 0;
      captures = 0;
      clamps = 0;
      discarded = 0;
      dropped = 0;
      cut = 0;
      in_reset = 0;
      reset_pulses = 0;
      latency_count = 0;
      latency_min = 0;
      latency_max = 0;
      stretch_samples = 0;
      stretch_outputs = 0;
      stretch_count = 0;
      stretch_longest = 0;
      energy_count = 0;
      energy_latency_min = 0;
      energy_latency_max = 0;
      energy_pipeline_min = 0;
      energy_pipeline_max = 0;
      gapless_count = 0;
      gapless_offset_min = 0;
      gapless_offset_max = 0;
      trap_error_count = 0;
      trap_error_max = 0.0;
      energy_error_count = 0;
      energy_error_max = 0.0;
      flat_pulses = 0;
      flat_span_max = 0;
      tail_max = 0;
      next_index = 0;
      epoch_open = 1'b0;
      track_epoch = -1;
      track_pending = 1'b0;
      track_start_index = 0;
      track_start_cycle = 0;
      track_mark = 1'b0;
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
    local function automatic void open_epoch(int unsigned cycle, pin_vector_t pins);
      epoch_t  epoch;
      output_t no_outputs [$];
      sample_t no_triggers[$];
      epoch.cycle = cycle;
      epoch.k = int'(clamp_setting(pins.rise, 1, longint'(params.rise_max)));
      epoch.m = int'(clamp_setting(pins.flat, 0, longint'(params.flat_max)));
      epoch.peak_delay = int'(clamp_setting(pins.peak_delay, 0, longint'(params.peak_max)));
      epoch.clamped = pins.rise == 0 || pins.rise > longint'(params.rise_max)
          || pins.flat > longint'(params.flat_max)
          || pins.trap_shift > longint'(params.shift_max)
          || pins.energy_shift > longint'(params.shift_max)
          || pins.peak_delay > longint'(params.peak_max);
      epochs.push_back(epoch);
      epoch_outputs.push_back(no_outputs);
      epoch_triggers.push_back(no_triggers);
      captures++;
      if (epoch.clamped) clamps++;
      next_index = 0;
      epoch_open = 1'b1;
    endfunction

    // The energy event the sample makes, by the specification's capture table.
    local function automatic bit capture_step(sample_t sample, output bit pileup,
                                              output int unsigned trigger_index,
                                              output int unsigned trigger_cycle);
      int unsigned peak_delay;
      pileup = 1'b0;
      trigger_index = 0;
      trigger_cycle = 0;
      if (int'(sample.epoch) != track_epoch) begin
        track_epoch   = int'(sample.epoch);
        track_pending = 1'b0;
        track_mark    = 1'b0;
      end
      peak_delay = epochs[sample.epoch].peak_delay;
      if (track_pending) begin
        if (sample.index == track_start_index + peak_delay) begin
          track_pending = 1'b0;
          pileup = track_mark || sample.trig;
          trigger_index = track_start_index;
          trigger_cycle = track_start_cycle;
          return 1'b1;
        end
        if (sample.trig) track_mark = 1'b1;
        return 1'b0;
      end
      if (!sample.trig) return 1'b0;
      if (peak_delay == 0) begin
        trigger_index = sample.index;
        trigger_cycle = sample.cycle;
        return 1'b1;
      end
      track_pending = 1'b1;
      track_start_index = sample.index;
      track_start_cycle = sample.cycle;
      track_mark = 1'b0;
      return 1'b0;
    endfunction

    // pins as sampled just before the edge that ends the cycle (rst_n is its level at that edge,
    // rst_pulse whether it fell and rose again since the last edge).
    function automatic void observe(int unsigned cycle, pin_vector_t pins);
      bit          registered;
      bit          event_expected;
      bit          pileup_expected;
      int unsigned trigger_index;
      int unsigned trigger_cycle;
      int          latency;
      int          pipeline;
      bit          gapless;
      sample_t     sample;
      output_t     trap_output;

      // The specification's release: the inputs of a cycle are registered when rst_n was high at
      // the two edges before it and at the edge that ends it; the first such cycle is r+1. A reset
      // pulse resets at once: the cycles of and after it are not registered, though rst_n is high
      // at the edge that ends it, which is the first of the release's two.
      rst_log.push_back(pins.rst_n[0] && !pins.rst_pulse[0]);
      pulse_log.push_back(pins.rst_pulse[0]);
      if (pins.rst_pulse[0]) reset_pulses++;
      registered = cycle >= 2 && rst_log[cycle] && rst_log[cycle-1]
          && (rst_log[cycle-2] || pulse_log[cycle-2]);
      registered_log.push_back(registered);
      valid_log.push_back(pins.in_valid[0]);
      flush_log.push_back(pins.flush[0]);
      trap_valid_log.push_back(pins.trap_valid[0]);
      energy_valid_log.push_back(pins.energy_valid[0]);
      trap_data_log.push_back(to_signed(pins.trap_data, params.data_w));
      energy_log.push_back(to_signed(pins.energy, params.energy_w));

      // The outputs of this cycle: trap_valid takes the oldest sample in flight.
      if (pins.trap_valid[0]) begin
        outputs++;
        if (pins.trap_sat[0]) trap_sats++;
        if (in_flight.size() == 0) begin
          error(cycle, "trap_valid with no sample in flight");
        end else begin
          sample  = in_flight.pop_front();
          latency = int'(cycle) - int'(sample.cycle);
          note_range(latency, latency_count, latency_min, latency_max);
          latency_count++;
          trap_output = '{
              index: sample.index,
              cycle: sample.cycle,
              value: to_signed(pins.trap_data, params.data_w)
          };
          epoch_outputs[sample.epoch].push_back(trap_output);
          event_expected = capture_step(sample, pileup_expected, trigger_index, trigger_cycle);
          if (event_expected != pins.energy_valid[0]) begin
            error(cycle, $sformatf(
                  "energy_valid %0b with the output of sample n=%0d (cycle %0d), expected %0b",
                  pins.energy_valid[0],
                  sample.index,
                  sample.cycle,
                  event_expected
                  ));
          end else if (event_expected) begin
            latency  = int'(cycle) - int'(trigger_cycle);
            pipeline = int'(cycle) - int'(sample.cycle);
            note_range(latency, energy_count, energy_latency_min, energy_latency_max);
            note_range(pipeline, energy_count, energy_pipeline_min, energy_pipeline_max);
            energy_count++;
            gapless = 1'b1;
            for (int unsigned index = trigger_cycle; index <= sample.cycle; index++) begin
              if (!valid_log[index]) gapless = 1'b0;
            end
            if (gapless) begin
              note_range(latency - int'(sample.index - trigger_index), gapless_count,
                         gapless_offset_min, gapless_offset_max);
              gapless_count++;
            end
            if (pins.energy_pileup[0] != pileup_expected) begin
              error(cycle, $sformatf(
                    "energy_pileup %0b, the capture table gives %0b",
                    pins.energy_pileup[0],
                    pileup_expected
                    ));
            end
          end
        end
      end else if (pins.energy_valid[0]) begin
        error(cycle, "energy_valid without trap_valid");
      end
      if (pins.energy_valid[0]) begin
        events++;
        if (pins.energy_pileup[0]) pileups++;
        if (pins.energy_sat[0]) energy_sats++;
      end
      while (in_flight.size() > 0 && int'(cycle) - int'(in_flight[0].cycle) >= LOST_AFTER) begin
        sample = in_flight.pop_front();
        error(cycle, $sformatf("the sample of cycle %0d never came out", sample.cycle));
      end

      // The pins of the cycle before, judged now: they act only if rst_n stayed high through
      // this cycle, as the specification's s1 slot is cleared by a reset in the cycle after its
      // pins.
      if (cycle >= 1 && registered_log[cycle-1]) judge(cycle - 1, previous_pins, rst_log[cycle]);
      // A reset clears every sample in flight.
      if (!rst_log[cycle]) begin
        cut += in_flight.size();
        in_flight.delete();
        epoch_open = 1'b0;
      end
      if (pins.in_valid[0]) samples++;
      if (pins.in_valid[0] && pins.in_trig[0]) triggers++;
      if (pins.in_valid[0] && !registered) in_reset++;
      previous_pins = pins;
    endfunction

    // The registered pins of one cycle: a sample, a trigger, a flush, a capture, an orphan. Not
    // judged (a reset in the next cycle), a sample is cut and nothing else happens.
    local function automatic void judge(int unsigned cycle, pin_vector_t pins, bit judged);
      sample_t sample;
      bit      first_registered;
      if (!judged) begin
        if (pins.in_valid[0]) cut++;
        return;
      end
      first_registered = cycle < 1 || !registered_log[cycle-1];
      if (pins.in_trig[0] && !pins.in_valid[0]) orphans++;
      if (pins.flush[0]) begin
        // A flush drops the samples of the two cycles before it and discards its own.
        while (in_flight.size() > 0 && int'(in_flight[$].cycle) >= int'(cycle) - 2) begin
          void'(in_flight.pop_back());
          dropped++;
        end
        if (pins.in_valid[0]) discarded++;
      end
      if (first_registered || pins.flush[0]) open_epoch(cycle, pins);
      if (pins.in_valid[0] && !pins.flush[0]) begin
        if (!epoch_open) $fatal(1, "tb: a registered sample outside a capture");
        sample = '{
            cycle: cycle,
            epoch: epochs.size() - 1,
            index: next_index,
            trig: pins.in_trig[0]
        };
        next_index++;
        in_flight.push_back(sample);
        if (sample.trig) epoch_triggers[sample.epoch].push_back(sample);
      end
    endfunction

    // Throughput: every maximal run of consecutive cycles whose sample the specification lets
    // through (registered, rst_n high until its output, no flush in its cycle or the two after)
    // must give as many trap_valid clocks, LATENCY clocks later.
    local function automatic void measure_throughput();
      int unsigned cycles;
      int          run_start;
      bit          through;
      cycles = valid_log.size();
      run_start = -1;
      for (int cycle = 0; cycle <= int'(cycles); cycle++) begin
        through = 1'b0;
        if (cycle + SPEC_LATENCY < int'(cycles) && valid_log[cycle] && registered_log[cycle]) begin
          through = 1'b1;
          for (int ahead = 0; ahead <= 2; ahead++) if (flush_log[cycle+ahead]) through = 1'b0;
          for (int ahead = 1; ahead <= SPEC_LATENCY; ahead++) begin
            if (!rst_log[cycle+ahead]) through = 1'b0;
          end
        end
        if (through && run_start < 0) run_start = cycle;
        if (!through && run_start >= 0) begin
          stretch_count++;
          stretch_samples += cycle - run_start;
          if (cycle - run_start > int'(stretch_longest)) stretch_longest = cycle - run_start;
          for (int index = run_start; index < cycle; index++) begin
            if (trap_valid_log[index+SPEC_LATENCY]) stretch_outputs++;
          end
          run_start = -1;
        end
      end
    endfunction

    // Every reference line on a cycle with its output on the pins, every output with its line;
    // the largest error where the target applies.
    local function automatic void measure_accuracy(reference_file ref_lines);
      int unsigned trap_lines;
      int unsigned energy_lines;
      real         error_now;
      trap_lines   = 0;
      energy_lines = 0;
      foreach (ref_lines.entries[index]) begin
        reference_t entry;
        entry = ref_lines.entries[index];
        if (entry.cycle >= int'(valid_log.size())) begin
          error(entry.cycle, "reference line beyond the last cycle");
          continue;
        end
        if (entry.kind == "T") begin
          trap_lines++;
          if (!trap_valid_log[entry.cycle]) begin
            error(entry.cycle, "a trapezoid reference line without trap_valid");
          end else if (entry.applies) begin
            error_now = abs_real(real'(trap_data_log[entry.cycle]) - entry.value);
            if (trap_error_count == 0 || error_now > trap_error_max) trap_error_max = error_now;
            trap_error_count++;
          end
        end else begin
          energy_lines++;
          if (!energy_valid_log[entry.cycle]) begin
            error(entry.cycle, "an energy reference line without energy_valid");
          end else if (entry.applies) begin
            error_now = abs_real(real'(energy_log[entry.cycle]) - entry.value);
            if (energy_error_count == 0 || error_now > energy_error_max) begin
              energy_error_max = error_now;
            end
            energy_error_count++;
          end
        end
      end
      if (trap_lines != outputs || energy_lines != events) begin
        error(0, $sformatf(
              "%0d trapezoid and %0d energy reference lines for %0d outputs, %0d %s",
              trap_lines,
              energy_lines,
              outputs,
              events,
              "events"
              ));
      end
    endfunction

    // Each trigger starts a pulse: its flat top is samples n0 + k - 1 .. n0 + l - 1, its tail the
    // samples from n0 + k + l - 1 up to the next pulse's first sample or the end of the capture.
    local function automatic void measure_flat_top();
      foreach (epoch_triggers[epoch]) begin
        foreach (epoch_triggers[epoch][pulse]) begin
          sample_t     first;
          int unsigned k;
          int unsigned l;
          int unsigned until_cycle;
          bit          bounded;
          longint      low;
          longint      high;
          longint      tail;
          int unsigned flat_seen;
          int unsigned tail_seen;
          first = epoch_triggers[epoch][pulse];
          k = epochs[epoch].k;
          l = k + epochs[epoch].m;
          bounded = pulse + 1 < epoch_triggers[epoch].size();
          until_cycle = bounded ? epoch_triggers[epoch][pulse+1].cycle : 0;
          flat_seen = 0;
          tail_seen = 0;
          low = 0;
          high = 0;
          tail = 0;
          foreach (epoch_outputs[epoch][index]) begin
            output_t out;
            out = epoch_outputs[epoch][index];
            if (out.index >= first.index + k - 1 && out.index <= first.index + l - 1) begin
              if (flat_seen == 0 || out.value < low) low = out.value;
              if (flat_seen == 0 || out.value > high) high = out.value;
              flat_seen++;
            end
            if (out.index >= first.index + k + l - 1 && (!bounded || out.cycle < until_cycle)) begin
              if (out.value > tail) tail = out.value;
              if (-out.value > tail) tail = -out.value;
              tail_seen++;
            end
          end
          if (flat_seen != l - k + 1 || tail_seen == 0) begin
            error(first.cycle, $sformatf(
                  "pulse of cycle %0d: %0d of %0d flat-top samples out, %s",
                  first.cycle,
                  flat_seen,
                  l - k + 1,
                  $sformatf(
                      "%0d tail samples", tail_seen
                  )
                  ));
            continue;
          end
          if (high - low > flat_span_max) flat_span_max = high - low;
          if (tail > tail_max) tail_max = tail;
          flat_pulses++;
        end
      end
    endfunction

    // After the last cycle: the samples still in flight never came out.
    function automatic void finish(reference_file ref_lines, bit flat_top);
      int unsigned last;
      last = registered_log.size() - 1;
      if (registered_log[last]) judge(last, previous_pins, 1'b0);
      cut += in_flight.size();
      measure_throughput();
      measure_accuracy(ref_lines);
      if (flat_top) measure_flat_top();
    endfunction
  endclass

endpackage
