// tb_gate_reset: Icarus bench of the synthesized opah_shaper netlist at the default parameters.
// Starts it from unknown state with every input unknown, asserts reset mid-cycle, checks that every
// output is 0 from then on and known after the release, then plays one top-level case's vectors and
// compares every output every cycle.
module tb_gate_reset;
  timeunit 1ns; timeprecision 1ps;

  // The netlist is synthesized at the default parameters only.
  localparam int DATA_W = 16;
  localparam int SECTIONS = 3;
  localparam string VectorParams =
      "Params(data_w=16, coef_w=27, coef_frac=24, sections=3, guard_w=17)";
  localparam int FIELDS = 21;
  localparam int PRINT_LIMIT = 10;
  // Unknown-input cycles before reset, and reset cycles with unknown inputs before the vectors.
  localparam int X_CYCLES_DEFAULT = 4;
  localparam int RESET_X_CYCLES = 2;
  // Above the longest case's length; the run's own cycles are bounded by its vector file.
  localparam int WATCHDOG_CYCLES_DEFAULT = 20000;
  localparam int WATCHDOG_MARGIN = 16;
  localparam realtime ClkPeriod = 40ns;
  localparam realtime ClkHalf = ClkPeriod / 2;
  // Inputs change this long after the rising edge; outputs are sampled this long before the next.
  localparam realtime DriveSkew = 1ns;
  localparam realtime SampleSkew = 1ns;
  // rst_n falls away from any clock edge, so the clear is seen to be asynchronous.
  localparam realtime ResetSkew = 13ns;

  logic                       clk;
  logic                       rst_n;
  logic signed [  DATA_W-1:0] adc_data;
  logic                       adc_valid;
  logic                       adc_ovr;
  logic                       coef_load;
  logic                       coef_data;
  logic                       coef_commit;
  logic                       flush;
  logic                       status_clear;
  logic signed [  DATA_W-1:0] trig_threshold;
  logic        [  DATA_W-1:0] trig_hysteresis;
  logic                       trig_negative;
  wire                        coef_sdo;
  wire                        coef_busy;
  wire                        coef_error;
  wire         [SECTIONS-1:0] sat_sticky;
  wire signed  [  DATA_W-1:0] out_data;
  wire                        out_valid;
  wire                        out_ovr;
  wire                        out_sat;
  wire                        trig_pulse;

  opah_shaper u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .adc_data       (adc_data),
      .adc_valid      (adc_valid),
      .adc_ovr        (adc_ovr),
      .coef_load      (coef_load),
      .coef_data      (coef_data),
      .coef_commit    (coef_commit),
      .coef_sdo       (coef_sdo),
      .coef_busy      (coef_busy),
      .coef_error     (coef_error),
      .trig_threshold (trig_threshold),
      .trig_hysteresis(trig_hysteresis),
      .trig_negative  (trig_negative),
      .flush          (flush),
      .status_clear   (status_clear),
      .sat_sticky     (sat_sticky),
      .out_data       (out_data),
      .out_valid      (out_valid),
      .out_ovr        (out_ovr),
      .out_sat        (out_sat),
      .trig_pulse     (trig_pulse)
  );

  initial clk = 1'b0;
  always #(ClkHalf) clk = ~clk;

  // Vector fields in file order, as parsed; widths are checked against the ports.
  logic [31:0] field[FIELDS];
  int field_width[FIELDS] = '{
      1,
      1,
      DATA_W,
      1,
      1,
      1,
      1,
      1,
      1,
      DATA_W,
      DATA_W,
      1,
      1,
      DATA_W,
      1,
      1,
      1,
      1,
      1,
      1,
      SECTIONS
  };
  string field_name[FIELDS] = '{
      "rst_n",
      "adc_valid",
      "adc_data",
      "adc_ovr",
      "coef_load",
      "coef_data",
      "coef_commit",
      "flush",
      "status_clear",
      "trig_threshold",
      "trig_hysteresis",
      "trig_negative",
      "out_valid",
      "out_data",
      "out_ovr",
      "out_sat",
      "trig_pulse",
      "coef_busy",
      "coef_error",
      "coef_sdo",
      "sat_sticky"
  };
  localparam int FIRST_OUTPUT = 12;

  // The outputs in vector order, zero-extended to the field width.
  function automatic logic [31:0] observed_output(input int index);
    case (index)
      12: observed_output = {31'b0, out_valid};
      13: observed_output = {16'b0, out_data};
      14: observed_output = {31'b0, out_ovr};
      15: observed_output = {31'b0, out_sat};
      16: observed_output = {31'b0, trig_pulse};
      17: observed_output = {31'b0, coef_busy};
      18: observed_output = {31'b0, coef_error};
      19: observed_output = {31'b0, coef_sdo};
      default: observed_output = {29'b0, sat_sticky};
    endcase
  endfunction

  // The control outputs of the specification's reset rule: one bit each, sat_sticky as a vector.
  function automatic bit control_unknown();
    control_unknown = (^{out_valid, trig_pulse, coef_busy, coef_error, coef_sdo, sat_sticky,
                         out_ovr, out_sat}) === 1'bx;
  endfunction

  function automatic bit control_all_unknown();
    control_all_unknown = (out_valid === 1'bx) && (trig_pulse === 1'bx) && (coef_busy === 1'bx)
        && (coef_error === 1'bx) && (coef_sdo === 1'bx) && ((^sat_sticky) === 1'bx)
        && (out_ovr === 1'bx) && (out_sat === 1'bx);
  endfunction

  task automatic drive_unknown();
    adc_data = 'x;
    adc_valid = 1'bx;
    adc_ovr = 1'bx;
    coef_load = 1'bx;
    coef_data = 1'bx;
    coef_commit = 1'bx;
    flush = 1'bx;
    status_clear = 1'bx;
    trig_threshold = 'x;
    trig_hysteresis = 'x;
    trig_negative = 1'bx;
  endtask

  task automatic drive_fields();
    rst_n = field[0][0];
    adc_valid = field[1][0];
    adc_data = field[2][DATA_W-1:0];
    adc_ovr = field[3][0];
    coef_load = field[4][0];
    coef_data = field[5][0];
    coef_commit = field[6][0];
    flush = field[7][0];
    status_clear = field[8][0];
    trig_threshold = field[9][DATA_W-1:0];
    trig_hysteresis = field[10][DATA_W-1:0];
    trig_negative = field[11][0];
  endtask

  function automatic string outputs_text();
    outputs_text = $sformatf(
        {
          "out_valid %b out_data %h out_ovr %b out_sat %b trig_pulse %b coef_busy %b",
          " coef_error %b coef_sdo %b sat_sticky %b"
        },
        out_valid,
        out_data,
        out_ovr,
        out_sat,
        trig_pulse,
        coef_busy,
        coef_error,
        coef_sdo,
        sat_sticky
    );
  endfunction

  initial begin
    string vec_path;
    string case_name;
    string line;
    int x_cycles;
    int max_cycles;
    int file;
    int line_number;
    int parsed;
    int cycle;
    int mismatches;
    int mismatch_cycles;
    int printed;
    int release_cycle;
    int known_cycles;
    int reset_cycles;
    int outputs_seen;
    bit cycle_bad;
    bit params_seen;
    bit in_reset;
    logic [31:0] expected;
    logic [31:0] observed;

    if (!$value$plusargs("vec=%s", vec_path)) $fatal(1, "no +vec=<case>.vec given");
    if (!$value$plusargs("case=%s", case_name)) case_name = vec_path;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 0;
    if (!$value$plusargs("x_cycles=%d", x_cycles)) x_cycles = X_CYCLES_DEFAULT;
    file = $fopen(vec_path, "r");
    if (file == 0) $fatal(1, "cannot open %s", vec_path);

    // Unknown state, unknown inputs, reset unknown: nothing may come out known but by chance of
    // a constant, and the netlist has no output tied to a constant.
    rst_n = 1'bx;
    drive_unknown();
    repeat (x_cycles) @(posedge clk);
    #(ClkHalf - SampleSkew);
    if (!control_all_unknown()) begin
      $fatal(1,
             "gate/%s: a control output is known before any reset, so the start was not from X: %s",
             case_name, outputs_text());
    end

    // Reset asserted between edges with the inputs still unknown: every output clears at once.
    @(posedge clk);
    #(ResetSkew);
    rst_n = 1'b0;
    reset_cycles = 0;
    repeat (RESET_X_CYCLES) begin
      #(ClkPeriod - ResetSkew - SampleSkew);
      if ({out_valid, out_data, out_ovr, out_sat, trig_pulse, coef_busy, coef_error, coef_sdo,
           sat_sticky} !== '0) begin
        $fatal(1, "gate/%s: an output is not 0 in reset with unknown inputs: %s", case_name,
               outputs_text());
      end
      reset_cycles++;
      @(posedge clk);
      #(ResetSkew);
    end

    // The vectors, from their own reset on; each line is one cycle.
    line_number = 0;
    cycle = 0;
    mismatches = 0;
    mismatch_cycles = 0;
    printed = 0;
    release_cycle = -1;
    known_cycles = 0;
    outputs_seen = 0;
    params_seen = 1'b0;
    in_reset = 1'b1;
    while (!$feof(
        file
    ) && (max_cycles == 0 || cycle < max_cycles)) begin
      line = "";
      if ($fgets(line, file) == 0) break;
      line_number++;
      if (line.len() == 0 || line == "\n") continue;
      if (line[0] == "#") begin
        for (int start = 0; start + VectorParams.len() <= line.len(); start++) begin
          if (line.substr(start, start + VectorParams.len() - 1) == VectorParams)
            params_seen = 1'b1;
        end
        continue;
      end
      if (!params_seen) begin
        $fatal(1, "%s: no '%s' comment before line %0d; the netlist is at the default parameters",
               vec_path, VectorParams, line_number);
      end
      parsed = $sscanf(
          line,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          field[6],
          field[7],
          field[8],
          field[9],
          field[10],
          field[11],
          field[12],
          field[13],
          field[14],
          field[15],
          field[16],
          field[17],
          field[18],
          field[19],
          field[20]
      );
      if (parsed != FIELDS) begin
        $fatal(1, "%s:%0d: %0d fields parsed, %0d wanted", vec_path, line_number, parsed, FIELDS);
      end
      for (int index = 0; index < FIELDS; index++) begin
        if ((^field[index]) === 1'bx || (field[index] >> field_width[index]) != 0) begin
          $fatal(1, "%s:%0d: field %s is not a %0d-bit hexadecimal value", vec_path, line_number,
                 field_name[index], field_width[index]);
        end
      end

      @(posedge clk);
      #(DriveSkew);
      drive_fields();
      #(ClkHalf - DriveSkew);
      #(ClkHalf - SampleSkew);

      // Known from the first cycle after the release; every cycle of the vectors is also compared.
      if (in_reset && field[0][0] == 1'b1) begin
        in_reset = 1'b0;
        release_cycle = cycle;
      end
      if (control_unknown() || (^out_data) === 1'bx) begin
        $fatal(1, "gate/%s: cycle %0d (line %0d): an output is unknown %s: %s", case_name, cycle,
               line_number, in_reset ? "in reset" : "after the release", outputs_text());
      end
      if (!in_reset) known_cycles++;
      cycle_bad = 1'b0;
      for (int index = FIRST_OUTPUT; index < FIELDS; index++) begin
        expected = field[index];
        observed = observed_output(index);
        if (observed !== expected) begin
          mismatches++;
          cycle_bad = 1'b1;
          if (printed < PRINT_LIMIT) begin
            $display("MISMATCH gate/%s: cycle %0d (line %0d) %s: got %h, expected %h", case_name,
                     cycle, line_number, field_name[index], observed, expected);
            printed++;
          end
        end
      end
      if (cycle_bad) mismatch_cycles++;
      if (out_valid === 1'b1) outputs_seen++;
      cycle++;
    end
    $fclose(file);

    if (cycle == 0) $fatal(1, "gate/%s: %s holds no vector line", case_name, vec_path);
    if (release_cycle < 0) $fatal(1, "gate/%s: the vectors never release reset", case_name);
    if (mismatches != 0) begin
      $fatal(1, "gate/%s: %0d mismatching fields in %0d of %0d cycles", case_name, mismatches,
             mismatch_cycles, cycle);
    end
    if (outputs_seen == 0) $fatal(1, "gate/%s: no output sample in %0d cycles", case_name, cycle);
    $display({"PASS gate/%s: started from X (%0d cycles), outputs 0 in %0d reset cycles with",
              " unknown inputs, %0d cycles compared, control outputs known in all %0d after the",
              " release (vector cycle %0d), %0d output samples"}, case_name, x_cycles,
               reset_cycles, cycle, known_cycles, release_cycle, outputs_seen);
    $finish;
  end

  // Cycle watchdog: a run that stops advancing through its vectors ends here.
  initial begin
    int watchdog_cycles;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = WATCHDOG_CYCLES_DEFAULT;
    #(ClkPeriod * (watchdog_cycles + WATCHDOG_MARGIN));
    $fatal(1, "watchdog: %0d cycles without the end of the run", watchdog_cycles);
  end

endmodule
