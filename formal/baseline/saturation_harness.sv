// saturation_harness: formal harness on opah_baseline_restore. For every x, S_W-bit baseline word
// b and full flag: with full, out_data = min(max(q, MIN), MAX), q = floor((x 2^A + 2^(A-1) - b) /
// 2^A) in 64-bit arithmetic, and out_sat exactly when clamped (never wrapped); x and no flag
// without full. Both load only with out_valid (a valid slot, no flush) and hold otherwise; the
// other outputs follow the specification's table; all 0 in reset.
module saturation_harness #(
    parameter  int DATA_W       = 8,
    parameter  int AVG_LOG2_MAX = 3,
    localparam int S_W          = opah_baseline_pkg::s_w(DATA_W, AVG_LOG2_MAX)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     input_all_flush_s1,
    input logic                     slot_valid,
    input logic                     slot_trig,
    input logic                     slot_admit,
    input logic signed [DATA_W-1:0] slot_data,
    input logic                     window_restore_full,
    input logic signed [   S_W-1:0] window_restore_baseline
);

  localparam int WIDE_W = 64;
  localparam int A = AVG_LOG2_MAX;
  localparam logic signed [WIDE_W-1:0] OUT_MAX = (WIDE_W'(1) <<< (DATA_W - 1)) - WIDE_W'(1);
  localparam logic signed [WIDE_W-1:0] OUT_MIN = -(WIDE_W'(1) <<< (DATA_W - 1));
  localparam logic signed [WIDE_W-1:0] HALF = WIDE_W'(1) <<< (A - 1);

  typedef struct packed {
    logic                     valid;
    logic                     trig;
    logic                     admit;
    logic signed [DATA_W-1:0] data;
  } harness_slot2_t;

  harness_slot2_t              guard_restore_slot_s2;
  logic signed    [DATA_W-1:0] out_data;
  logic                        out_valid;
  logic                        out_sat;
  logic                        out_trig;
  logic                        out_admitted;
  logic                        restored_ok;
  logic                        baseline_valid;
  logic signed    [   S_W-1:0] baseline_value;
  logic                        restore_status_sat_s2;

  assign guard_restore_slot_s2.valid = slot_valid;
  assign guard_restore_slot_s2.trig  = slot_trig;
  assign guard_restore_slot_s2.admit = slot_admit;
  assign guard_restore_slot_s2.data  = slot_data;

  opah_baseline_restore #(
      .DATA_W      (DATA_W),
      .AVG_LOG2_MAX(AVG_LOG2_MAX),
      .slot2_t     (harness_slot2_t)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .input_all_flush_s1     (input_all_flush_s1),
      .guard_restore_slot_s2  (guard_restore_slot_s2),
      .window_restore_full    (window_restore_full),
      .window_restore_baseline(window_restore_baseline),
      .out_data               (out_data),
      .out_valid              (out_valid),
      .out_sat                (out_sat),
      .out_trig               (out_trig),
      .out_admitted           (out_admitted),
      .restored_ok            (restored_ok),
      .baseline_valid         (baseline_valid),
      .baseline_value         (baseline_value),
      .restore_status_sat_s2  (restore_status_sat_s2)
  );

  // The specification's formula, directly, in wide arithmetic.
  logic signed [WIDE_W-1:0] numerator;
  logic signed [WIDE_W-1:0] quotient;
  logic signed [DATA_W-1:0] restored;
  logic                     clamped;
  logic signed [DATA_W-1:0] expected_data;
  logic                     expected_sat;
  logic                     load;

  assign numerator = (WIDE_W'(slot_data) <<< A) + HALF - WIDE_W'(window_restore_baseline);
  assign quotient  = numerator >>> A;

  always_comb begin
    if (quotient > OUT_MAX) begin
      restored = OUT_MAX[DATA_W-1:0];
      clamped  = 1'b1;
    end else if (quotient < OUT_MIN) begin
      restored = OUT_MIN[DATA_W-1:0];
      clamped  = 1'b1;
    end else begin
      restored = quotient[DATA_W-1:0];
      clamped  = 1'b0;
    end
  end

  assign expected_data = window_restore_full ? restored : slot_data;
  assign expected_sat = window_restore_full && clamped;
  assign load = slot_valid && !input_all_flush_s1;

  // The expected output registers, 0 in reset. Initial values hold in the first proof step only,
  // which is forced into reset.
  logic                     started_q = 1'b0;
  logic signed [DATA_W-1:0] expected_data_q = '0;
  logic                     expected_sat_q = 1'b0;
  logic                     expected_valid_q = 1'b0;
  logic                     expected_trig_q = 1'b0;
  logic                     expected_admitted_q = 1'b0;
  logic                     expected_restored_q = 1'b0;
  logic                     expected_full_q = 1'b0;
  logic signed [   S_W-1:0] expected_baseline_q = '0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) begin
      expected_data_q     <= '0;
      expected_sat_q      <= 1'b0;
      expected_valid_q    <= 1'b0;
      expected_trig_q     <= 1'b0;
      expected_admitted_q <= 1'b0;
      expected_restored_q <= 1'b0;
      expected_full_q     <= 1'b0;
      expected_baseline_q <= '0;
    end else begin
      if (load) begin
        expected_data_q <= expected_data;
        expected_sat_q  <= expected_sat;
      end
      expected_valid_q    <= load;
      expected_trig_q     <= load && slot_trig;
      expected_admitted_q <= load && slot_admit;
      expected_restored_q <= load && window_restore_full;
      expected_full_q     <= window_restore_full;
      expected_baseline_q <= window_restore_baseline;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    if (rst_n) begin
      // the clamped rounded value, never a wrapped one; loaded with out_valid, held otherwise
      a_out_no_wrap : assert (out_data == expected_data_q);
      // high exactly when q was clamped
      a_out_sat_exact : assert (out_sat == expected_sat_q);
      a_out_valid : assert (out_valid == expected_valid_q);
      a_out_trig : assert (out_trig == expected_trig_q);
      a_out_admitted : assert (out_admitted == expected_admitted_q);
      a_restored_ok : assert (restored_ok == expected_restored_q);
      a_baseline_valid : assert (baseline_valid == expected_full_q);
      a_baseline_value : assert (baseline_value == expected_baseline_q);
      // the sticky's set: a saturated sample that is output
      a_sat_set : assert (restore_status_sat_s2 == (load && expected_sat));
    end else begin
      a_restore_reset :
      assert (out_data == '0 && !out_sat && !out_valid && !out_trig && !out_admitted &&
                              !restored_ok && !baseline_valid && baseline_value == '0);
    end
  end

endmodule
