// tb_opah_shaper_pkg: classes of the opah_shaper top-level bench: vector file reader, pin driver,
// pin monitor, scoreboard (every expected output every cycle) and the meter of the block's targets.
package tb_opah_shaper_pkg;

  // One clock cycle of a case: the 12 driven inputs then the 9 expected outputs, in file order.
  // Signed fields hold their two's complement bits at port width.
  typedef struct {
    int unsigned rst_n;
    int unsigned adc_valid;
    int unsigned adc_data;
    int unsigned adc_ovr;
    int unsigned coef_load;
    int unsigned coef_data;
    int unsigned coef_commit;
    int unsigned flush;
    int unsigned status_clear;
    int unsigned trig_threshold;
    int unsigned trig_hysteresis;
    int unsigned trig_negative;
    int unsigned out_valid;
    int unsigned out_data;
    int unsigned out_ovr;
    int unsigned out_sat;
    int unsigned trig_pulse;
    int unsigned coef_busy;
    int unsigned coef_error;
    int unsigned coef_sdo;
    int unsigned sat_sticky;
  } pin_vector_t;

  localparam int FIELDS_PER_LINE = 21;

  // Reads a <case>.vec file; any missing file, short, long or out-of-range line is fatal.
  class vector_file;
    pin_vector_t cycles      [$];
    int          line_numbers[$];

    local function automatic void check_width(string path, int line_number, string name,
                                              int unsigned value, int width);
      if (width < 32 && value >= (32'd1 << width)) begin
        $fatal(1, "%s:%0d: field %s = %h does not fit %0d bits", path, line_number, name, value,
               width);
      end
    endfunction

    local function automatic int count_tokens(string line);
      int  tokens;
      bit  in_token;
      byte character;
      tokens   = 0;
      in_token = 1'b0;
      for (int index = 0; index < line.len(); index++) begin
        character = line[index];
        if (character == " " || character == "\t" || character == "\n" || character == "\r") begin
          in_token = 1'b0;
        end else if (!in_token) begin
          in_token = 1'b1;
          tokens++;
        end
      end
      return tokens;
    endfunction

    function automatic void load(string path, int data_w, int sections);
      int          file;
      int          line_number;
      int          fields;
      string       line;
      pin_vector_t vec;
      file = $fopen(path, "r");
      if (file == 0) $fatal(1, "cannot open vector file %s", path);
      line_number = 0;
      while ($fgets(
          line, file
      ) != 0) begin
        line_number++;
        if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
        fields = $sscanf(
            line,
            "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
            vec.rst_n,
            vec.adc_valid,
            vec.adc_data,
            vec.adc_ovr,
            vec.coef_load,
            vec.coef_data,
            vec.coef_commit,
            vec.flush,
            vec.status_clear,
            vec.trig_threshold,
            vec.trig_hysteresis,
            vec.trig_negative,
            vec.out_valid,
            vec.out_data,
            vec.out_ovr,
            vec.out_sat,
            vec.trig_pulse,
            vec.coef_busy,
            vec.coef_error,
            vec.coef_sdo,
            vec.sat_sticky
        );
        if (fields != FIELDS_PER_LINE || count_tokens(line) != FIELDS_PER_LINE) begin
          $fatal(1, "%s:%0d: %0d fields where %0d are expected", path, line_number, count_tokens(
                 line), FIELDS_PER_LINE);
        end
        check_width(path, line_number, "rst_n", vec.rst_n, 1);
        check_width(path, line_number, "adc_valid", vec.adc_valid, 1);
        check_width(path, line_number, "adc_data", vec.adc_data, data_w);
        check_width(path, line_number, "adc_ovr", vec.adc_ovr, 1);
        check_width(path, line_number, "coef_load", vec.coef_load, 1);
        check_width(path, line_number, "coef_data", vec.coef_data, 1);
        check_width(path, line_number, "coef_commit", vec.coef_commit, 1);
        check_width(path, line_number, "flush", vec.flush, 1);
        check_width(path, line_number, "status_clear", vec.status_clear, 1);
        check_width(path, line_number, "trig_threshold", vec.trig_threshold, data_w);
        check_width(path, line_number, "trig_hysteresis", vec.trig_hysteresis, data_w);
        check_width(path, line_number, "trig_negative", vec.trig_negative, 1);
        check_width(path, line_number, "out_valid", vec.out_valid, 1);
        check_width(path, line_number, "out_data", vec.out_data, data_w);
        check_width(path, line_number, "out_ovr", vec.out_ovr, 1);
        check_width(path, line_number, "out_sat", vec.out_sat, 1);
        check_width(path, line_number, "trig_pulse", vec.trig_pulse, 1);
        check_width(path, line_number, "coef_busy", vec.coef_busy, 1);
        check_width(path, line_number, "coef_error", vec.coef_error, 1);
        check_width(path, line_number, "coef_sdo", vec.coef_sdo, 1);
        check_width(path, line_number, "sat_sticky", vec.sat_sticky, sections);
        cycles.push_back(vec);
        line_numbers.push_back(line_number);
      end
      $fclose(file);
      if (cycles.size() == 0) $fatal(1, "%s: no cycles", path);
    endfunction

    // A reset of one cycle: rst_n low in this cycle only, high in the cycles before and after.
    function automatic bit single_reset(int index);
      if (index <= 0 || index + 1 >= cycles.size()) return 1'b0;
      return !cycles[index].rst_n[0] && cycles[index-1].rst_n[0] && cycles[index+1].rst_n[0];
    endfunction
  endclass

  // Drives the 12 inputs of a cycle just after the rising edge that starts it. rst_n is
  // asynchronous: a falling rst_n is driven in the middle of its cycle, a rising one with the rest.
  class pin_driver #(
      int DATA_W   = 16,
      int SECTIONS = 3
  );
    virtual tb_opah_shaper_if #(
        .DATA_W  (DATA_W),
        .SECTIONS(SECTIONS)
    ) vif;
    local bit reset_level;

    function new(
    virtual tb_opah_shaper_if #(
    .DATA_W  (DATA_W),
    .SECTIONS(SECTIONS)
    ) pins);
      vif = pins;
      reset_level = 1'b1;
    endfunction

    // Before the first edge: every input idle and one falling rst_n edge over the random state.
    task automatic power_on();
      vif.rst_n = 1'b1;
      vif.adc_data = '0;
      vif.adc_valid = 1'b0;
      vif.adc_ovr = 1'b0;
      vif.coef_load = 1'b0;
      vif.coef_data = 1'b0;
      vif.coef_commit = 1'b0;
      vif.flush = 1'b0;
      vif.status_clear = 1'b0;
      vif.trig_threshold = '0;
      vif.trig_hysteresis = '0;
      vif.trig_negative = 1'b0;
      #1;
      vif.rst_n   = 1'b0;
      reset_level = 1'b0;
    endtask

    // Called at the rising edge that starts the cycle; returns in the middle of the cycle.
    task automatic drive(pin_vector_t vec, realtime skew, realtime half_period);
      #(skew);
      vif.adc_data = DATA_W'(vec.adc_data);
      vif.adc_valid = vec.adc_valid[0];
      vif.adc_ovr = vec.adc_ovr[0];
      vif.coef_load = vec.coef_load[0];
      vif.coef_data = vec.coef_data[0];
      vif.coef_commit = vec.coef_commit[0];
      vif.flush = vec.flush[0];
      vif.status_clear = vec.status_clear[0];
      vif.trig_threshold = DATA_W'(vec.trig_threshold);
      vif.trig_hysteresis = DATA_W'(vec.trig_hysteresis);
      vif.trig_negative = vec.trig_negative[0];
      if (vec.rst_n[0]) vif.rst_n = 1'b1;
      #(half_period - skew);
      if (!vec.rst_n[0]) vif.rst_n = 1'b0;
      reset_level = vec.rst_n[0];
    endtask

    // A reset pulse inside a cycle whose rst_n is high, away from both clock edges: rst_n low at
    // its start, back at the cycle's level at its end. The bench times both.
    function automatic void pulse_start();
      vif.rst_n = 1'b0;
    endfunction

    function automatic void pulse_end();
      vif.rst_n = reset_level;
    endfunction
  endclass

  // Samples every pin, inputs included, just before the rising edge that ends the cycle.
  class pin_monitor #(
      int DATA_W   = 16,
      int SECTIONS = 3
  );
    virtual tb_opah_shaper_if #(
        .DATA_W  (DATA_W),
        .SECTIONS(SECTIONS)
    ) vif;

    function new(
    virtual tb_opah_shaper_if #(
    .DATA_W  (DATA_W),
    .SECTIONS(SECTIONS)
    ) pins);
      vif = pins;
    endfunction

    function automatic pin_vector_t sample ();
      pin_vector_t pins;
      pins.rst_n = 32'(vif.rst_n);
      pins.adc_valid = 32'(vif.adc_valid);
      pins.adc_data = 32'(unsigned'(vif.adc_data));
      pins.adc_ovr = 32'(vif.adc_ovr);
      pins.coef_load = 32'(vif.coef_load);
      pins.coef_data = 32'(vif.coef_data);
      pins.coef_commit = 32'(vif.coef_commit);
      pins.flush = 32'(vif.flush);
      pins.status_clear = 32'(vif.status_clear);
      pins.trig_threshold = 32'(unsigned'(vif.trig_threshold));
      pins.trig_hysteresis = 32'(vif.trig_hysteresis);
      pins.trig_negative = 32'(vif.trig_negative);
      pins.out_valid = 32'(vif.out_valid);
      pins.out_data = 32'(unsigned'(vif.out_data));
      pins.out_ovr = 32'(vif.out_ovr);
      pins.out_sat = 32'(vif.out_sat);
      pins.trig_pulse = 32'(vif.trig_pulse);
      pins.coef_busy = 32'(vif.coef_busy);
      pins.coef_error = 32'(vif.coef_error);
      pins.coef_sdo = 32'(vif.coef_sdo);
      pins.sat_sticky = 32'(vif.sat_sticky);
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
      compare_field(cycle, line_number, "out_ovr", expected.out_ovr, observed.out_ovr);
      compare_field(cycle, line_number, "out_sat", expected.out_sat, observed.out_sat);
      compare_field(cycle, line_number, "trig_pulse", expected.trig_pulse, observed.trig_pulse);
      compare_field(cycle, line_number, "coef_busy", expected.coef_busy, observed.coef_busy);
      compare_field(cycle, line_number, "coef_error", expected.coef_error, observed.coef_error);
      compare_field(cycle, line_number, "coef_sdo", expected.coef_sdo, observed.coef_sdo);
      compare_field(cycle, line_number, "sat_sticky", expected.sat_sticky, observed.sat_sticky);
      checked_cycles++;
      if (cycle_failed) mismatch_cycles++;
    endfunction
  endclass

  // Measures the targets from the pins alone: the latency of every sample (a FIFO of the cycle
  // stamps of accepted adc_valid), to out_valid and to trig_pulse, and the throughput over the
  // longest run of adc_valid held high. Writes out_data of every valid output to the .out file.
  class target_meter;
    int unsigned spec_latency;
    int unsigned errors;
    int unsigned inputs;
    int unsigned outputs;
    int unsigned triggers;
    int unsigned latency_min;
    int unsigned latency_max;
    int unsigned trigger_latency_min;
    int unsigned trigger_latency_max;
    int unsigned last_cycle;
    int unsigned max_print;
    local int unsigned stamps[$];
    local bit rst_n_history[3];
    local bit input_log[$];
    local bit output_log[$];
    local int out_file;
    local int data_w;

    function new(int unsigned latency, int width, string out_path, int unsigned print_limit);
      spec_latency = latency;
      data_w = width;
      errors = 0;
      inputs = 0;
      outputs = 0;
      triggers = 0;
      latency_min = '1;
      latency_max = 0;
      trigger_latency_min = '1;
      trigger_latency_max = 0;
      max_print = print_limit;
      rst_n_history = '{1'b0, 1'b0, 1'b0};
      out_file = 0;
      if (out_path != "") begin
        out_file = $fopen(out_path, "w");
        if (out_file == 0) $fatal(1, "cannot write %s", out_path);
      end
    endfunction

    local function automatic void error(int unsigned cycle, string text);
      errors++;
      if (errors <= max_print) $display("TARGET ERROR cycle %0d: %s", cycle, text);
    endfunction

    local function automatic int signed to_signed(int unsigned bits);
      int unsigned sign_bit;
      sign_bit = 32'd1 << (data_w - 1);
      return (bits & sign_bit) != 0 ? int'(bits) - int'(sign_bit << 1) : int'(bits);
    endfunction

    // pins as sampled just before the edge that ends the cycle: rst_n is its level at that edge.
    function automatic void observe(int unsigned cycle, pin_vector_t pins);
      int unsigned stamp;
      int unsigned lat;
      bit          accepted;
      last_cycle = cycle;
      rst_n_history = '{rst_n_history[1], rst_n_history[2], pins.rst_n[0]};
      // The specification's release: the first inputs taken are those of the cycle in which rst_n
      // has been high at the two edges before and stays high at the edge that captures them.
      accepted = rst_n_history[0] && rst_n_history[1] && rst_n_history[2];
      if (pins.trig_pulse[0] && !pins.out_valid[0]) error(cycle, "trig_pulse without out_valid");
      if (pins.out_valid[0]) begin
        if (!pins.rst_n[0]) error(cycle, "out_valid with rst_n low");
        if (stamps.size() == 0) begin
          error(cycle, "out_valid with no sample in flight");
        end else begin
          stamp = stamps.pop_front();
          lat   = cycle - stamp;
          outputs++;
          if (lat < latency_min) latency_min = lat;
          if (lat > latency_max) latency_max = lat;
          if (pins.trig_pulse[0]) begin
            triggers++;
            if (lat < trigger_latency_min) trigger_latency_min = lat;
            if (lat > trigger_latency_max) trigger_latency_max = lat;
          end
        end
        if (out_file != 0) $fdisplay(out_file, "%0d", to_signed(pins.out_data));
      end
      if (!pins.rst_n[0]) stamps.delete();
      // A flush drops the samples of the LATENCY cycles ending with the flush cycle.
      if (pins.flush[0]) begin
        while (stamps.size() > 0 && stamps[$] + spec_latency > cycle) void'(stamps.pop_back());
      end
      if (accepted && pins.adc_valid[0] && !pins.flush[0]) begin
        stamps.push_back(cycle);
        inputs++;
      end
      input_log.push_back(accepted && pins.adc_valid[0] && !pins.flush[0]);
      output_log.push_back(pins.out_valid[0]);
    endfunction

    // Samples still in flight whose output was due before the end were lost.
    function automatic void finish();
      foreach (stamps[index]) begin
        if (stamps[index] + spec_latency <= last_cycle) begin
          error(stamps[index], "sample never reached out_valid");
        end
      end
      if (out_file != 0) $fclose(out_file);
    endfunction

    // Longest run of accepted adc_valid and the outputs in the cycles it maps to at the measured
    // latency, cut at the end of the case.
    function automatic void throughput(output int unsigned run_cycles,
                                       output int unsigned run_outputs,
                                       output int unsigned window_cycles);
      int unsigned run_start;
      int unsigned best_start;
      int unsigned best_length;
      int unsigned length;
      int unsigned first;
      int unsigned last;
      best_start = 0;
      best_length = 0;
      length = 0;
      run_start = 0;
      foreach (input_log[index]) begin
        if (input_log[index]) begin
          if (length == 0) run_start = index;
          length++;
          if (length > best_length) begin
            best_length = length;
            best_start  = run_start;
          end
        end else begin
          length = 0;
        end
      end
      run_cycles = best_length;
      run_outputs = 0;
      window_cycles = 0;
      if (best_length == 0 || latency_max < latency_min) return;
      first = best_start + latency_min;
      last  = best_start + best_length - 1 + latency_min;
      if (last >= output_log.size()) last = output_log.size() - 1;
      for (int unsigned index = first; index <= last && index < output_log.size(); index++) begin
        window_cycles++;
        if (output_log[index]) run_outputs++;
      end
    endfunction
  endclass

endpackage
