// tb_opah_biquad: biquad section unit bench. Plays per-cycle vectors from gen_biquad_vectors.py
// (expected values from the model's Section) into opah_biquad and compares every bit of the
// outgoing slot and of sat_set every cycle; reset is driven between edges.
module tb_opah_biquad #(
    parameter int DATA_W       = opah_pkg::DATA_W_DEFAULT,
    parameter int COEF_W       = opah_pkg::COEF_W_DEFAULT,
    parameter int COEF_FRAC    = opah_pkg::COEF_FRAC_DEFAULT,
    parameter int GUARD_W      = opah_pkg::GUARD_W_DEFAULT,
    parameter int INPUT_FRAC_W = 0
);

  localparam int SAMPLE_W = DATA_W + GUARD_W;
  localparam int FIELDS = 19;
  localparam int CLOCK_HALF = 5;
  // inputs change one unit after the edge, rst_n three units after it, outputs are read at nine
  localparam int DRIVE_DELAY = 1;
  localparam int RESET_DELAY = 2;
  localparam int SAMPLE_DELAY = 6;
  localparam longint WATCHDOG_CYCLES = 64'd1_000_000;

  typedef struct packed {
    logic                       valid;
    logic                       swap;
    logic                       ovr;
    logic                       sat;
    logic signed [SAMPLE_W-1:0] data;
  } slot_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] b0;
    logic signed [COEF_W-1:0] b1;
    logic signed [COEF_W-1:0] b2;
    logic signed [COEF_W-1:0] a1;
    logic signed [COEF_W-1:0] a2;
  } coef_set_t;

  logic      clk;
  logic      rst_n;
  logic      flush;
  coef_set_t shadow_coef;
  slot_t     section_in_slot_s0;
  slot_t     section_out_slot_s1;
  logic      section_status_sat_set;

  opah_biquad #(
      .DATA_W      (DATA_W),
      .COEF_W      (COEF_W),
      .COEF_FRAC   (COEF_FRAC),
      .GUARD_W     (GUARD_W),
      .INPUT_FRAC_W(INPUT_FRAC_W),
      .slot_t      (slot_t),
      .coef_set_t  (coef_set_t)
  ) u_biquad (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .flush                 (flush),
      .shadow_coef           (shadow_coef),
      .section_in_slot_s0    (section_in_slot_s0),
      .section_out_slot_s1   (section_out_slot_s1),
      .section_status_sat_set(section_status_sat_set)
  );

  function automatic string describe(input slot_t slot, input logic sat_set);
    return $sformatf(
        "valid %b swap %b ovr %b sat %b data %0d sat_set %b",
        slot.valid,
        slot.swap,
        slot.ovr,
        slot.sat,
        slot.data,
        sat_set
    );
  endfunction

  initial clk = 1'b0;
  always #(CLOCK_HALF) clk = ~clk;

  initial begin
    #(CLOCK_HALF * 2 * WATCHDOG_CYCLES);
    $fatal(1, "tb_opah_biquad: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    string         vector_path;
    string         line;
    int            vector_file;
    int            line_number;
    int            cycles;
    int            end_count;
    bit            end_seen;
    logic   [63:0] field            [FIELDS];
    slot_t         expected_slot;
    logic          expected_sat_set;
    longint        checked_cycles;
    longint        samples;
    longint        clamps;
    longint        swaps_valid;
    longint        swaps_empty;
    longint        flushes;
    longint        reset_cycles;

    if (!$value$plusargs("vectors=%s", vector_path))
      $fatal(1, "tb_opah_biquad: no +vectors=FILE given");
    vector_file = $fopen(vector_path, "r");
    if (vector_file == 0) $fatal(1, "tb_opah_biquad: cannot open %s", vector_path);

    // before the first vector: inputs quiet, rst_n high, the state random as built
    rst_n              = 1'b1;
    flush              = 1'b0;
    shadow_coef        = '0;
    section_in_slot_s0 = '0;
    line_number        = 0;
    cycles             = 0;
    end_seen           = 1'b0;
    checked_cycles     = 0;
    samples            = 0;
    clamps             = 0;
    swaps_valid        = 0;
    swaps_empty        = 0;
    flushes            = 0;
    reset_cycles       = 0;

    while ($fgets(
        line, vector_file
    ) != 0) begin
      line_number++;
      if (end_seen)
        $fatal(1, "tb_opah_biquad: %s:%0d: line after the end mark", vector_path, line_number);
      if (line.len() == 0 || line == "\n") continue;
      if (line.substr(0, 0) == "#") begin
        if ($sscanf(line, "# end %d", end_count) == 1) end_seen = 1'b1;
        continue;
      end
      if ($sscanf(
              line,
              "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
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
              field[18]
          ) != FIELDS)
        $fatal(
            1, "tb_opah_biquad: %s:%0d: not %0d fields: %s", vector_path, line_number, FIELDS, line
        );

      @(posedge clk);
      #(DRIVE_DELAY);
      flush                    = field[2][0];
      section_in_slot_s0.valid = field[3][0];
      section_in_slot_s0.swap  = field[4][0];
      section_in_slot_s0.ovr   = field[5][0];
      section_in_slot_s0.sat   = field[6][0];
      section_in_slot_s0.data  = field[7][SAMPLE_W-1:0];
      shadow_coef.b0           = field[8][COEF_W-1:0];
      shadow_coef.b1           = field[9][COEF_W-1:0];
      shadow_coef.b2           = field[10][COEF_W-1:0];
      shadow_coef.a1           = field[11][COEF_W-1:0];
      shadow_coef.a2           = field[12][COEF_W-1:0];
      #(RESET_DELAY);
      rst_n = field[1][0];
      #(SAMPLE_DELAY);

      expected_slot.valid = field[13][0];
      expected_slot.swap = field[14][0];
      expected_slot.ovr = field[15][0];
      expected_slot.sat = field[16][0];
      expected_slot.data = field[17][SAMPLE_W-1:0];
      expected_sat_set = field[18][0];
      if (field[0][0]) begin
        if (section_out_slot_s1 !== expected_slot || section_status_sat_set !== expected_sat_set)
          $fatal(
              1,
              "tb_opah_biquad: %s:%0d cycle %0d: outgoing %s; expected %s",
              vector_path,
              line_number,
              cycles,
              describe(
                  section_out_slot_s1, section_status_sat_set
              ),
              describe(
                  expected_slot, expected_sat_set
              )
          );
        checked_cycles++;
        if (!rst_n) reset_cycles++;
        else begin
          if (section_in_slot_s0.valid && !flush) samples++;
          if (section_in_slot_s0.swap && section_in_slot_s0.valid) swaps_valid++;
          if (section_in_slot_s0.swap && !section_in_slot_s0.valid) swaps_empty++;
          if (flush) flushes++;
          if (expected_sat_set) clamps++;
        end
      end
      cycles++;
    end
    $fclose(vector_file);
    if (!end_seen) $fatal(1, "tb_opah_biquad: %s has no end mark (truncated?)", vector_path);
    if (end_count != cycles)
      $fatal(
          1,
          "tb_opah_biquad: %s: %0d cycles read, end mark says %0d",
          vector_path,
          cycles,
          end_count
      );
    if (checked_cycles == 0 || samples == 0 || clamps == 0 || swaps_valid == 0 || swaps_empty == 0
        || flushes == 0 || reset_cycles == 0)
      $fatal(1, "tb_opah_biquad: %s: a case class is empty", vector_path);
    $display(
        "PASS tb_opah_biquad: DATA_W %0d COEF_W %0d COEF_FRAC %0d GUARD_W %0d INPUT_FRAC_W %0d: %s",
        DATA_W, COEF_W, COEF_FRAC, GUARD_W, INPUT_FRAC_W,
        $sformatf(
            "%0d cycles checked, %0d samples, %0d clamps, %0d swaps (%0d on valid, %0d on empty slots), %0d flushes, %0d reset cycles",
            checked_cycles, samples, clamps, swaps_valid + swaps_empty, swaps_valid, swaps_empty,
            flushes, reset_cycles));
    $finish;
  end

endmodule
