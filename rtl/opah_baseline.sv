// opah_baseline: baseline restorer, the block top. Input stage and settings; the admission gate
// and line; the averaging window with its running sum; the restore stage with the output
// registers; the sticky status flags. Wiring only.
module opah_baseline #(
    parameter  int DATA_W        = opah_baseline_pkg::DATA_W_DEFAULT,
    parameter  int AVG_LOG2_MAX  = opah_baseline_pkg::AVG_LOG2_MAX_DEFAULT,
    parameter  int PRE_GUARD_MAX = opah_baseline_pkg::PRE_GUARD_MAX_DEFAULT,
    parameter  int HOLD_MAX      = opah_baseline_pkg::HOLD_MAX_DEFAULT,
    parameter  int SHUT_LIMIT    = opah_baseline_pkg::SHUT_LIMIT_DEFAULT,
    localparam int S_W           = opah_baseline_pkg::s_w(DATA_W, AVG_LOG2_MAX),
    localparam int AVG_PIN_W     = opah_baseline_pkg::pin_w(AVG_LOG2_MAX),
    localparam int GUARD_PIN_W   = opah_baseline_pkg::pin_w(PRE_GUARD_MAX),
    localparam int HOLD_PIN_W    = opah_baseline_pkg::pin_w(HOLD_MAX)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // sample input, never refused
    input  logic signed [     DATA_W-1:0] in_data,
    input  logic                          in_valid,
    input  logic                          in_trig,
    // control and settings
    input  logic                          flush,
    input  logic                          status_clear,
    input  logic        [  AVG_PIN_W-1:0] avg_log2,
    input  logic        [     DATA_W-1:0] gate_threshold,
    input  logic        [ HOLD_PIN_W-1:0] gate_hold,
    input  logic        [GUARD_PIN_W-1:0] pre_guard,
    // restored stream
    output logic signed [     DATA_W-1:0] out_data,
    output logic                          out_valid,
    output logic                          out_sat,
    output logic                          out_trig,
    output logic                          out_admitted,
    output logic                          restored_ok,
    // the baseline the stream is restored with
    output logic                          baseline_valid,
    output logic signed [        S_W-1:0] baseline_value,
    // status
    output logic                          sat_sticky,
    output logic                          config_error
);

  localparam int N_W = opah_baseline_pkg::value_w(AVG_LOG2_MAX);
  localparam int G_W = opah_baseline_pkg::value_w(PRE_GUARD_MAX);
  localparam int H_W = opah_baseline_pkg::value_w(HOLD_MAX);
  // Status flags in the sticky bank.
  localparam int STICKY_SAT = 0;
  localparam int STICKY_CONFIG = 1;
  localparam int STICKY_W = 2;

  if ((DATA_W < 4) || (DATA_W > 16)) begin : g_data_check
    $error("opah_baseline: DATA_W must be 4 to 16");
  end
  if ((AVG_LOG2_MAX < 1) || (AVG_LOG2_MAX > 12)) begin : g_avg_check
    $error("opah_baseline: AVG_LOG2_MAX must be 1 to 12");
  end
  if ((PRE_GUARD_MAX < 1) || (PRE_GUARD_MAX > 63)) begin : g_guard_check
    $error("opah_baseline: PRE_GUARD_MAX must be 1 to 63");
  end
  if ((HOLD_MAX < 1) || (HOLD_MAX > 65535)) begin : g_hold_check
    $error("opah_baseline: HOLD_MAX must be 1 to 65535");
  end
  // Above the admission line, so that the decision slot of a restart clock is never an admitted
  // one.
  if ((SHUT_LIMIT < PRE_GUARD_MAX + 1) ||
      (SHUT_LIMIT > opah_baseline_pkg::SHUT_LIMIT_MAX)) begin : g_shut_check
    $error("opah_baseline: SHUT_LIMIT must be PRE_GUARD_MAX + 1 to 2^20");
  end

  typedef struct packed {
    logic                     valid;
    logic                     trig;
    logic signed [DATA_W-1:0] data;
  } slot1_t;

  typedef struct packed {
    logic                     valid;
    logic                     trig;
    logic                     admit;
    logic signed [DATA_W-1:0] data;
  } slot2_t;

  logic                       reset_all_rst_n;
  slot1_t                     input_all_slot_s1;
  logic                       input_all_flush_s1;
  logic                       input_status_clear_s1;
  logic        [     N_W-1:0] settings_window_avg_log2;
  logic        [  DATA_W-1:0] settings_gate_threshold;
  logic        [     H_W-1:0] settings_gate_hold;
  logic        [     G_W-1:0] settings_guard_pre_guard;
  logic                       settings_status_error_s1;
  logic                       gate_guard_withdraw_s1;
  logic                       gate_guard_admit_s1;
  logic                       gate_window_restart_s1;
  slot2_t                     guard_all_slot_s2;
  logic                       window_all_full;
  logic signed [     S_W-1:0] window_all_sum;
  logic signed [     S_W-1:0] window_all_baseline;
  logic                       restore_status_sat_s2;
  logic        [STICKY_W-1:0] status_sticky_set;
  logic        [STICKY_W-1:0] status_sticky_flags;

  opah_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(reset_all_rst_n)
  );

  opah_baseline_input_stage #(
      .DATA_W (DATA_W),
      .slot1_t(slot1_t)
  ) u_input_stage (
      .clk                  (clk),
      .rst_n                (reset_all_rst_n),
      .in_data              (in_data),
      .in_valid             (in_valid),
      .in_trig              (in_trig),
      .flush                (flush),
      .status_clear         (status_clear),
      .input_all_slot_s1    (input_all_slot_s1),
      .input_all_flush_s1   (input_all_flush_s1),
      .input_status_clear_s1(input_status_clear_s1)
  );

  opah_baseline_settings #(
      .DATA_W       (DATA_W),
      .AVG_LOG2_MAX (AVG_LOG2_MAX),
      .PRE_GUARD_MAX(PRE_GUARD_MAX),
      .HOLD_MAX     (HOLD_MAX)
  ) u_settings (
      .clk                     (clk),
      .rst_n                   (reset_all_rst_n),
      .input_all_flush_s1      (input_all_flush_s1),
      .avg_log2                (avg_log2),
      .gate_threshold          (gate_threshold),
      .gate_hold               (gate_hold),
      .pre_guard               (pre_guard),
      .settings_window_avg_log2(settings_window_avg_log2),
      .settings_gate_threshold (settings_gate_threshold),
      .settings_gate_hold      (settings_gate_hold),
      .settings_guard_pre_guard(settings_guard_pre_guard),
      .settings_status_error_s1(settings_status_error_s1)
  );

  opah_baseline_gate #(
      .DATA_W      (DATA_W),
      .AVG_LOG2_MAX(AVG_LOG2_MAX),
      .HOLD_MAX    (HOLD_MAX),
      .SHUT_LIMIT  (SHUT_LIMIT),
      .slot1_t     (slot1_t)
  ) u_gate (
      .clk                    (clk),
      .rst_n                  (reset_all_rst_n),
      .input_gate_slot_s1     (input_all_slot_s1),
      .input_all_flush_s1     (input_all_flush_s1),
      .settings_gate_threshold(settings_gate_threshold),
      .settings_gate_hold     (settings_gate_hold),
      .window_gate_full       (window_all_full),
      .window_gate_baseline   (window_all_baseline),
      .gate_guard_withdraw_s1 (gate_guard_withdraw_s1),
      .gate_guard_admit_s1    (gate_guard_admit_s1),
      .gate_window_restart_s1 (gate_window_restart_s1)
  );

  opah_baseline_guard #(
      .DATA_W       (DATA_W),
      .PRE_GUARD_MAX(PRE_GUARD_MAX),
      .slot1_t      (slot1_t),
      .slot2_t      (slot2_t)
  ) u_guard (
      .clk                     (clk),
      .rst_n                   (reset_all_rst_n),
      .input_guard_slot_s1     (input_all_slot_s1),
      .input_all_flush_s1      (input_all_flush_s1),
      .gate_guard_withdraw_s1  (gate_guard_withdraw_s1),
      .gate_guard_admit_s1     (gate_guard_admit_s1),
      .settings_guard_pre_guard(settings_guard_pre_guard),
      .guard_all_slot_s2       (guard_all_slot_s2)
  );

  opah_baseline_window #(
      .DATA_W      (DATA_W),
      .AVG_LOG2_MAX(AVG_LOG2_MAX)
  ) u_window (
      .clk                     (clk),
      .rst_n                   (reset_all_rst_n),
      .input_all_flush_s1      (input_all_flush_s1),
      .gate_window_restart_s1  (gate_window_restart_s1),
      .settings_window_avg_log2(settings_window_avg_log2),
      .guard_window_admit_s2   (guard_all_slot_s2.valid & guard_all_slot_s2.admit),
      .guard_window_data_s2    (guard_all_slot_s2.data),
      .window_all_full         (window_all_full),
      .window_all_sum          (window_all_sum),
      .window_all_baseline     (window_all_baseline)
  );

  // The running sum leaves the window for the checkers and proofs; the stream uses b.
  logic unused_window_sum;
  assign unused_window_sum = ^window_all_sum;

  opah_baseline_restore #(
      .DATA_W      (DATA_W),
      .AVG_LOG2_MAX(AVG_LOG2_MAX),
      .slot2_t     (slot2_t)
  ) u_restore (
      .clk                    (clk),
      .rst_n                  (reset_all_rst_n),
      .input_all_flush_s1     (input_all_flush_s1),
      .guard_restore_slot_s2  (guard_all_slot_s2),
      .window_restore_full    (window_all_full),
      .window_restore_baseline(window_all_baseline),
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

  always_comb begin
    status_sticky_set                = '0;
    status_sticky_set[STICKY_SAT]    = restore_status_sat_s2;
    status_sticky_set[STICKY_CONFIG] = settings_status_error_s1;
  end

  opah_sticky #(
      .WIDTH(STICKY_W)
  ) u_status_sticky (
      .clk         (clk),
      .rst_n       (reset_all_rst_n),
      .sticky_set  (status_sticky_set),
      .sticky_clear(input_status_clear_s1),
      .sticky_flags(status_sticky_flags)
  );

  assign sat_sticky   = status_sticky_flags[STICKY_SAT];
  assign config_error = status_sticky_flags[STICKY_CONFIG];

endmodule
