// shut_bound_harness: formal harness on opah_baseline_gate, the shut limit. From the gate's ports
// alone it counts the self-gating s1 slots (its own exact comparison) outside a trigger's hold (its
// own trigger-hold count) since the last admission: the count never exceeds SHUT_LIMIT, the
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

  // The count saturates one above the limit, so a design that overshoots is seen to.
  localparam int COUNT_W = opah_baseline_pkg::value_w(SHUT_LIMIT + 1);
  localparam logic [COUNT_W:0] COUNT_LIMIT = (COUNT_W + 1)'(SHUT_LIMIT);
  localparam logic [COUNT_W-1:0] COUNT_LAST = COUNT_W'(SHUT_LIMIT - 1);
  localparam logic [COUNT_W-1:0] COUNT_SATURATE = COUNT_W'(SHUT_LIMIT + 1);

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
  logic               started_q = 1'b0;
  logic [    H_W-1:0] trig_hold_q = '0;
  logic [COUNT_W-1:0] count_q = '0;
  // a restart, and since then only empty slots without a trigger and no flush
  logic               after_restart_q = 1'b0;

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

  // The specification's comparison abs(x 2^A - b) > T 2^A in the harness's own 64-bit arithmetic,
  // independent of the gate's narrower one and of its withdraw.
  longint sample_scaled;
  longint deviation;
  longint deviation_abs;
  longint threshold_scaled;
  logic   self_gating;

  always_comb begin
    sample_scaled = longint'(slot_data) <<< AVG_LOG2_MAX;
    deviation = sample_scaled - longint'(window_gate_baseline);
    deviation_abs = (deviation < 0) ? -deviation : deviation;
    threshold_scaled = longint'(settings_gate_threshold) <<< AVG_LOG2_MAX;
  end
  assign self_gating = slot_valid && window_gate_full && (deviation_abs > threshold_scaled);

  // A slot is in a trigger's hold when the harness's count of the clocks since the last trigger
  // (loaded with the trigger's H) is nonzero at the start of its clock.
  logic             in_trig_hold;
  logic             counted;
  logic             admitted;
  logic             count_clear;
  logic [COUNT_W:0] count_with_slot;

  assign in_trig_hold = (trig_hold_q != '0);
  assign counted = self_gating && !slot_trig && !in_trig_hold && !input_all_flush_s1;
  assign admitted = slot_valid && gate_guard_admit_s1;
  // An admission (the gate's verdict), a flush or the restart clears the count; a trigger, a slot
  // in a trigger's hold, an empty slot and a held sample within T leave it.
  assign count_clear = input_all_flush_s1 || admitted || gate_window_restart_s1;
  assign count_with_slot = (COUNT_W + 1)'(count_q) + (COUNT_W + 1)'(counted);

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n || input_all_flush_s1) begin
      trig_hold_q <= '0;
    end else if (slot_trig) begin
      trig_hold_q <= settings_gate_hold;
    end else if (in_trig_hold) begin
      trig_hold_q <= trig_hold_q - H_W'(1);
    end
    if (!rst_n || count_clear) begin
      count_q <= '0;
    end else if (counted && count_q != COUNT_SATURATE) begin
      count_q <= count_q + COUNT_W'(1);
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
      a_count_bound : assert (count_with_slot <= COUNT_LIMIT);
      a_restart_exact : assert (gate_window_restart_s1 == (counted && count_q == COUNT_LAST));
      if (after_restart_q && slot_valid && !slot_trig && !input_all_flush_s1) begin
        a_admit_after_restart : assert (gate_guard_admit_s1);
      end
    end
  end

  // Cover points (cover tasks), each a restart whose count spans: an empty slot; a held sample
  // within T; a trigger with H = HOLD_MAX whose hold ends in a self-gating sample (not counted);
  // two triggers with H >= 1, the second after the first one's hold (a trigger train). Also a flush
  // at the limit (no restart) and the admission after a restart.
  logic       gap_in_count_q = 1'b0;
  logic       held_in_count_q = 1'b0;
  logic       hold_max_q = 1'b0;
  logic       hold_max_in_count_q = 1'b0;
  logic [1:0] triggers_in_count_q = '0;
  logic       held_within_t;

  assign held_within_t = slot_valid && !self_gating && !slot_trig && !in_trig_hold &&
      !gate_guard_admit_s1 && !input_all_flush_s1;

  always_ff @(posedge clk) begin
    if (!rst_n || count_clear) begin
      gap_in_count_q <= 1'b0;
      held_in_count_q <= 1'b0;
      hold_max_in_count_q <= 1'b0;
      triggers_in_count_q <= '0;
    end else begin
      if (!slot_valid && count_q != '0) begin
        gap_in_count_q <= 1'b1;
      end
      if (held_within_t && count_q != '0) begin
        held_in_count_q <= 1'b1;
      end
      // the last clock of a hold of HOLD_MAX from a trigger that paused a nonzero count
      if (hold_max_q && trig_hold_q == H_W'(1) && self_gating && !slot_trig) begin
        hold_max_in_count_q <= 1'b1;
      end
      // a trigger that pauses a nonzero count, the second one after the first one's hold ended
      if (slot_trig && count_q != '0 && settings_gate_hold != '0 &&
          (triggers_in_count_q == 2'd0 || (triggers_in_count_q == 2'd1 && !in_trig_hold))) begin
        triggers_in_count_q <= triggers_in_count_q + 2'd1;
      end
    end
    if (!rst_n || count_clear) begin
      hold_max_q <= 1'b0;
    end else if (slot_trig) begin
      hold_max_q <= (int'(settings_gate_hold) == HOLD_MAX) && (count_q != '0);
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      c_restart_with_gap : cover (gate_window_restart_s1 && gap_in_count_q);
      c_restart_with_held_in_t : cover (gate_window_restart_s1 && held_in_count_q);
      c_restart_across_trig_hold : cover (gate_window_restart_s1 && hold_max_in_count_q);
      c_restart_across_train : cover (gate_window_restart_s1 && triggers_in_count_q == 2'd2);
      c_flush_at_limit :
      cover (input_all_flush_s1 && self_gating && !slot_trig && !in_trig_hold &&
             count_q == COUNT_LAST);
      c_admit_after_restart : cover (after_restart_q && gate_guard_admit_s1);
    end
  end

  logic unused_outputs;
  assign unused_outputs = gate_guard_withdraw_s1;

endmodule
