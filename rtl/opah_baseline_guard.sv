// opah_baseline_guard: the admission line, PRE_GUARD_MAX entries of flops advancing every clock,
// and the decision slot s2 taken G clocks after s1. A withdraw clears the admit mark of the s1
// slot and of every entry, so the samples of the G clocks before a trigger are not admitted.
module opah_baseline_guard #(
    parameter  int  DATA_W        = opah_baseline_pkg::DATA_W_DEFAULT,
    parameter  int  PRE_GUARD_MAX = opah_baseline_pkg::PRE_GUARD_MAX_DEFAULT,
    parameter  type slot1_t       = opah_baseline_pkg::slot1_t,
    parameter  type slot2_t       = opah_baseline_pkg::slot2_t,
    localparam int  G_W           = opah_baseline_pkg::value_w(PRE_GUARD_MAX)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  slot1_t           input_guard_slot_s1,
    input  logic             input_all_flush_s1,
    input  logic             gate_guard_withdraw_s1,
    input  logic             gate_guard_admit_s1,
    // 0 .. PRE_GUARD_MAX, changed only by a capture, which comes with a flush or a reset
    input  logic   [G_W-1:0] settings_guard_pre_guard,
    output slot2_t           guard_all_slot_s2
);

  if (PRE_GUARD_MAX < 1) begin : g_depth_check
    $error("opah_baseline_guard: PRE_GUARD_MAX must be at least 1");
  end
  if ($bits(guard_all_slot_s2.data) != DATA_W) begin : g_data_width_check
    $error("opah_baseline_guard: slot2_t data must be DATA_W bits wide");
  end

  // Entry j of the line (1 .. PRE_GUARD_MAX) is bit or word j-1 of these.
  logic        [PRE_GUARD_MAX-1:0] guard_valid_q;
  logic        [PRE_GUARD_MAX-1:0] guard_trig_q;
  logic        [PRE_GUARD_MAX-1:0] guard_admit_q;
  logic signed [       DATA_W-1:0] guard_data_q        [PRE_GUARD_MAX];
  logic                            guard_entry_trig_s1;
  logic                            guard_tap_valid;
  logic                            guard_tap_trig;
  logic                            guard_tap_admit;
  logic signed [       DATA_W-1:0] guard_tap_data;
  logic                            guard_s2_valid_q;
  logic                            guard_s2_trig_q;
  logic                            guard_s2_admit_q;
  logic signed [       DATA_W-1:0] guard_s2_data_q;

  // A trigger without a sample withdraws and holds, but rides on no sample to out_trig.
  assign guard_entry_trig_s1 = input_guard_slot_s1.trig & input_guard_slot_s1.valid;

  // The slot that leaves the line this clock, with this clock's withdraw applied: the s1 slot
  // itself for G = 0 (its admit mark already has it), else entry G.
  always_comb begin
    guard_tap_valid = input_guard_slot_s1.valid;
    guard_tap_trig  = guard_entry_trig_s1;
    guard_tap_admit = gate_guard_admit_s1;
    guard_tap_data  = input_guard_slot_s1.data;
    for (int entry = 0; entry < PRE_GUARD_MAX; entry++) begin
      if (settings_guard_pre_guard == G_W'(entry + 1)) begin
        guard_tap_valid = guard_valid_q[entry];
        guard_tap_trig  = guard_trig_q[entry];
        guard_tap_admit = guard_admit_q[entry] & ~gate_guard_withdraw_s1;
        guard_tap_data  = guard_data_q[entry];
      end
    end
  end

  // The line's marks advance every clock: a gap is an empty entry and counts towards the guard.
  // A withdraw clears every admit mark as it moves on; a flush empties the line, dropping its
  // samples.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_valid_q <= '0;
      guard_trig_q  <= '0;
      guard_admit_q <= '0;
    end else if (input_all_flush_s1) begin
      guard_valid_q <= '0;
      guard_trig_q  <= '0;
      guard_admit_q <= '0;
    end else begin
      guard_valid_q <= PRE_GUARD_MAX'({guard_valid_q, input_guard_slot_s1.valid});
      guard_trig_q <= PRE_GUARD_MAX'({guard_trig_q, guard_entry_trig_s1});
      guard_admit_q <= PRE_GUARD_MAX'({
        guard_admit_q & ~{PRE_GUARD_MAX{gate_guard_withdraw_s1}}, gate_guard_admit_s1
      });
    end
  end

  // The samples move only with a valid entry: an empty entry's data is meaningless and holds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < PRE_GUARD_MAX; entry++) begin
        guard_data_q[entry] <= '0;
      end
    end else begin
      if (input_guard_slot_s1.valid) begin
        guard_data_q[0] <= input_guard_slot_s1.data;
      end
      for (int entry = 1; entry < PRE_GUARD_MAX; entry++) begin
        if (guard_valid_q[entry-1]) begin
          guard_data_q[entry] <= guard_data_q[entry-1];
        end
      end
    end
  end

  // The decision slot: its admit mark is final; a flush drops it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_s2_valid_q <= 1'b0;
      guard_s2_trig_q  <= 1'b0;
      guard_s2_admit_q <= 1'b0;
    end else if (input_all_flush_s1) begin
      guard_s2_valid_q <= 1'b0;
      guard_s2_trig_q  <= 1'b0;
      guard_s2_admit_q <= 1'b0;
    end else begin
      guard_s2_valid_q <= guard_tap_valid;
      guard_s2_trig_q  <= guard_tap_trig;
      guard_s2_admit_q <= guard_tap_admit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_s2_data_q <= '0;
    end else if (guard_tap_valid) begin
      guard_s2_data_q <= guard_tap_data;
    end
  end

  always_comb begin
    guard_all_slot_s2.valid = guard_s2_valid_q;
    guard_all_slot_s2.trig  = guard_s2_trig_q;
    guard_all_slot_s2.admit = guard_s2_admit_q;
    guard_all_slot_s2.data  = guard_s2_data_q;
  end

endmodule
