// opah_baseline_restore: the restored sample of the decision slot, x - b rounded half up and
// saturated to DATA_W, while the window is full; the input itself before. Registers every output
// pin of the stream and the baseline aligned with it.
module opah_baseline_restore #(
    parameter  int  DATA_W       = opah_baseline_pkg::DATA_W_DEFAULT,
    parameter  int  AVG_LOG2_MAX = opah_baseline_pkg::AVG_LOG2_MAX_DEFAULT,
    parameter  type slot2_t      = opah_baseline_pkg::slot2_t,
    localparam int  S_W          = opah_baseline_pkg::s_w(DATA_W, AVG_LOG2_MAX)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     input_all_flush_s1,
    input  slot2_t                   guard_restore_slot_s2,
    input  logic                     window_restore_full,
    input  logic signed [   S_W-1:0] window_restore_baseline,
    output logic signed [DATA_W-1:0] out_data,
    output logic                     out_valid,
    output logic                     out_sat,
    output logic                     out_trig,
    output logic                     out_admitted,
    output logic                     restored_ok,
    output logic                     baseline_valid,
    output logic signed [   S_W-1:0] baseline_value,
    output logic                     restore_status_sat_s2
);

  localparam int A = AVG_LOG2_MAX;
  // x 2^A + 2^(A-1) - b cannot wrap in S_W + 1 bits; its quotient by 2^A has DATA_W + 1.
  localparam int DIFF_W = S_W + 1;
  localparam int Q_W = DATA_W + 1;
  localparam logic [S_W-1:0] HALF = S_W'(1) << (A - 1);
  localparam logic signed [DATA_W-1:0] OUT_MAX = {1'b0, {(DATA_W - 1) {1'b1}}};
  localparam logic signed [DATA_W-1:0] OUT_MIN = {1'b1, {(DATA_W - 1) {1'b0}}};

  if ($bits(guard_restore_slot_s2.data) != DATA_W) begin : g_data_width_check
    $error("opah_baseline_restore: slot2_t data must be DATA_W bits wide");
  end

  logic                     restore_valid_s2;
  logic signed [   S_W-1:0] restore_sample_scaled_s2;
  logic signed [DIFF_W-1:0] restore_sum_s2;
  logic signed [   Q_W-1:0] restore_quotient_s2;
  logic                     restore_over_s2;
  logic signed [DATA_W-1:0] restore_clamped_s2;
  logic                     restore_sat_s2;
  logic signed [DATA_W-1:0] restore_data_next_s2;
  logic        [     A-1:0] unused_restore_fraction;

  // A flush drops the slot in the decision stage: no output for it.
  assign restore_valid_s2 = guard_restore_slot_s2.valid & ~input_all_flush_s1;

  // floor((x 2^A + 2^(A-1) - b) / 2^A) = floor((x 2^N - S + 2^(N-1)) / 2^N) for N >= 1 and x - S
  // for N = 0: the division by the constant 2^A is a choice of bits. The low A bits of x 2^A are
  // zero, so adding the half is setting bit A-1.
  assign restore_sample_scaled_s2 = {guard_restore_slot_s2.data, {A{1'b0}}} | HALF;
  assign restore_sum_s2 = DIFF_W'(restore_sample_scaled_s2) - DIFF_W'(window_restore_baseline);
  assign restore_quotient_s2 = restore_sum_s2[DIFF_W-1:A];
  assign unused_restore_fraction = restore_sum_s2[A-1:0];

  // q is in the DATA_W range exactly when its top two bits agree; out of it, the end on q's side.
  assign restore_over_s2 = restore_quotient_s2[Q_W-1] ^ restore_quotient_s2[Q_W-2];
  assign restore_sat_s2 = window_restore_full & restore_over_s2;

  always_comb begin
    if (!restore_over_s2) begin
      restore_clamped_s2 = restore_quotient_s2[DATA_W-1:0];
    end else if (restore_quotient_s2[Q_W-1]) begin
      restore_clamped_s2 = OUT_MIN;
    end else begin
      restore_clamped_s2 = OUT_MAX;
    end
  end

  // Before the window is full there is no baseline: the sample passes unchanged.
  assign restore_data_next_s2 = window_restore_full ? restore_clamped_s2 :
      guard_restore_slot_s2.data;
  assign restore_status_sat_s2 = restore_valid_s2 & restore_sat_s2;

  // The per-sample flags and the window's state every clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid      <= 1'b0;
      out_trig       <= 1'b0;
      out_admitted   <= 1'b0;
      restored_ok    <= 1'b0;
      baseline_valid <= 1'b0;
      baseline_value <= '0;
    end else begin
      out_valid      <= restore_valid_s2;
      out_trig       <= restore_valid_s2 & guard_restore_slot_s2.trig;
      out_admitted   <= restore_valid_s2 & guard_restore_slot_s2.admit;
      restored_ok    <= restore_valid_s2 & window_restore_full;
      baseline_valid <= window_restore_full;
      baseline_value <= window_restore_baseline;
    end
  end

  // The sample and its flag only with a sample; they hold through gaps.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_data <= '0;
      out_sat  <= 1'b0;
    end else if (restore_valid_s2) begin
      out_data <= restore_data_next_s2;
      out_sat  <= restore_sat_s2;
    end
  end

endmodule
