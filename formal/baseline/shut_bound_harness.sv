// shut_bound_harness: formal harness on opah_baseline_gate, the shut limit. From the gate's inputs
// and outputs alone it counts the valid s1 slots refused in a row outside a trigger's hold (its own
// trigger-hold count from the slots' triggers and H): the count never exceeds SHUT_LIMIT, the
// restart comes exactly at the SHUT_LIMIT-th, and after a restart the next sample is admitted
// unless it has a trigger or a flush acts.
module shut_bound_harness #(
    parameter  int DATA_W       = 8,
    parameter  int AVG_LOG2_MAX = 3,
    parameter  int HOLD_MAX     = 15,
    parameter  int SHUT_LIMIT   = 32,
    localparam int S_W          = opah_baseline_pkg::s_w(DATA_W, AVG_LOG2_MAX),
    localparam int H_W          = opah_baseline_pkg::value_w(HOLD_MAX)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     slot_valid,
    input logic                     slot_trig,
    input logic signed [DATA_W-1:0] slot_data,
    input logic                     input_all_flush_s1,
    input logic        [DATA_W-1:0] settings_gate_threshold,
    input logic        [   H_W-1:0] settings_gate_hold,
    input logic                     window_gate_full,
    input logic signed [   S_W-1:0] window_gate_baseline
);

  // The row count saturates one above the limit, so a design that overshoots is seen to.
  localparam int ROW_W = opah_baseline_pkg::value_w(SHUT_LIMIT + 1);
  localparam logic [ROW_W-1:0] ROW_LIMIT = ROW_W'(SHUT_LIMIT);
  localparam logic [ROW_W-1:0] ROW_SATURATE = ROW_W'(SHUT_LIMIT + 1);

  typedef struct packed {
    logic                     valid;
    logic                     trig;
    logic signed [DATA_W-1:0] data;
  } slot1_t;

  slot1_t input_gate_slot_s1;
  logic   gate_guard_withdraw_s1;
  logic   gate_guard_admit_s1;
  logic   gate_window_restart_s1;

  always_comb begin
    input_gate_slot_s1.valid = slot_valid;
    input_gate_slot_s1.trig  = slot_trig;
    input_gate_slot_s1.data  = slot_data;
  end

  opah_baseline_gate #(
      .DATA_W      (DATA_W),
      .AVG_LOG2_MAX(AVG_LOG2_MAX),
      .HOLD_MAX    (HOLD_MAX),
      .SHUT_LIMIT  (SHUT_LIMIT),
      .slot1_t     (slot1_t)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .input_gate_slot_s1     (input_gate_slot_s1),
      .input_all_flush_s1     (input_all_flush_s1),
      .settings_gate_threshold(settings_gate_threshold),
      .settings_gate_hold     (settings_gate_hold),
      .window_gate_full       (window_gate_full),
      .window_gate_baseline   (window_gate_baseline),
      .gate_guard_withdraw_s1 (gate_guard_withdraw_s1),
      .gate_guard_admit_s1    (gate_guard_admit_s1),
      .gate_window_restart_s1 (gate_window_restart_s1)
  );

  // Harness state. Initial values hold in the first proof step only, which is forced into reset;
  // the gate's flops start unconstrained, so the base case shows that reset clears them.
  logic             started_q = 1'b0;
  logic [  H_W-1:0] trig_hold_q = '0;
  logic [ROW_W-1:0] row_q = '0;
  // a restart, and since then only empty slots without a trigger and no flush
  logic             after_restart_q = 1'b0;

  logic             in_trig_hold;
  logic             refused;
  logic             counted;
  logic             row_ends;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    // the settings unit clamps H to HOLD_MAX; H and T are otherwise free in every clock
    assume (int'(settings_gate_hold) <= HOLD_MAX);
    // The window's side of a restart: it empties at the restart's edge and fills only from later
    // admissions, so it is not full from then until the next valid slot at least.
    if (after_restart_q) begin
      assume (!window_gate_full);
    end
  end

  // A slot is in a trigger's hold when the harness's count of the clocks since the last trigger
  // (loaded with the trigger's H) is nonzero at the start of its clock.
  assign in_trig_hold = (trig_hold_q != '0);
  assign refused = slot_valid && !gate_guard_admit_s1;
  assign counted = refused && !slot_trig && !in_trig_hold && !input_all_flush_s1;
  // A flush, a trigger (with or without a sample) or an admitted sample ends the row.
  assign row_ends = input_all_flush_s1 || slot_trig || (slot_valid && gate_guard_admit_s1);

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n || input_all_flush_s1) begin
      trig_hold_q <= '0;
    end else if (slot_trig) begin
      trig_hold_q <= settings_gate_hold;
    end else if (in_trig_hold) begin
      trig_hold_q <= trig_hold_q - H_W'(1);
    end
    if (!rst_n || row_ends) begin
      row_q <= '0;
    end else if (counted && row_q != ROW_SATURATE) begin
      row_q <= row_q + ROW_W'(1);
    end
    if (!rst_n || input_all_flush_s1 || slot_valid || slot_trig) begin
      after_restart_q <= 1'b0;
    end
    // the restart's own valid slot does not end it
    if (rst_n && gate_window_restart_s1) begin
      after_restart_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_row_bound : assert (row_q <= ROW_LIMIT);
      a_restart_exact : assert (gate_window_restart_s1 == (counted && row_q == ROW_LIMIT - 1'b1));
      if (after_restart_q && slot_valid && !slot_trig && !input_all_flush_s1) begin
        a_admit_after_restart : assert (gate_guard_admit_s1);
      end
    end
  end

  // Cover points (cover tasks): a restart by a self-gating sample and by a held one; a restart
  // whose row has an empty slot inside; a restart after a trigger's hold of HOLD_MAX refused to its
  // last clock (those refusals not counted); a flush at the limit (no restart); the admission
  // after a restart.
  logic gap_in_row_q = 1'b0;
  logic trig_hold_max_q = 1'b0;
  logic trig_hold_refused_q = 1'b0;
  always_ff @(posedge clk) begin
    if (!rst_n || row_ends) begin
      gap_in_row_q <= 1'b0;
    end else if (!slot_valid && row_q != '0) begin
      gap_in_row_q <= 1'b1;
    end
    // the last trigger loaded HOLD_MAX, and a sample was refused in the last clock of its hold
    if (!rst_n || input_all_flush_s1) begin
      trig_hold_max_q <= 1'b0;
    end else if (slot_trig) begin
      trig_hold_max_q <= (int'(settings_gate_hold) == HOLD_MAX);
    end
    if (!rst_n || input_all_flush_s1 || slot_trig) begin
      trig_hold_refused_q <= 1'b0;
    end else if (refused && trig_hold_max_q && trig_hold_q == H_W'(1)) begin
      trig_hold_refused_q <= 1'b1;
    end
  end
  always_comb begin
    if (started_q && rst_n) begin
      c_restart_self_gated : cover (gate_window_restart_s1 && gate_guard_withdraw_s1);
      c_restart_held : cover (gate_window_restart_s1 && !gate_guard_withdraw_s1);
      c_restart_with_gap : cover (gate_window_restart_s1 && gap_in_row_q);
      c_restart_after_trig_hold : cover (gate_window_restart_s1 && trig_hold_refused_q);
      c_flush_at_limit :
      cover (input_all_flush_s1 && slot_valid && !gate_guard_admit_s1 && !slot_trig &&
             !in_trig_hold && row_q == ROW_LIMIT - 1'b1);
      c_admit_after_restart : cover (after_restart_q && gate_guard_admit_s1);
    end
  end

endmodule
