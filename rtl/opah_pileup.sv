// opah_pileup: pile-up rejector, the block top. Input stage and settings; in slot s2 the
// inspection (age of the last trigger, veto hold-off) writing one record a clock into the record
// line; the decision POST + 4 clocks after each trigger; time base, counters and config_error.
module opah_pileup #(
    parameter  int WINDOW_MAX    = opah_pileup_pkg::WINDOW_MAX_DEFAULT,
    parameter  int HOLDOFF_MAX   = opah_pileup_pkg::HOLDOFF_MAX_DEFAULT,
    parameter  int COUNT_W       = opah_pileup_pkg::COUNT_W_DEFAULT,
    parameter  int TIME_W        = opah_pileup_pkg::TIME_W_DEFAULT,
    localparam int WINDOW_PIN_W  = opah_pileup_pkg::pin_w(WINDOW_MAX),
    localparam int HOLDOFF_PIN_W = opah_pileup_pkg::pin_w(HOLDOFF_MAX)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // trigger and veto
    input  logic                     in_trig,
    input  logic                     veto,
    // control and settings
    input  logic                     flush,
    input  logic                     status_clear,
    input  logic                     counters_clear,
    input  logic                     time_clear,
    input  logic [ WINDOW_PIN_W-1:0] pre_window,
    input  logic [ WINDOW_PIN_W-1:0] post_window,
    input  logic [HOLDOFF_PIN_W-1:0] veto_holdoff,
    // decision
    output logic                     decision_valid,
    output logic                     decision_pileup,
    output logic                     decision_vetoed,
    output logic [       TIME_W-1:0] decision_stamp,
    // counters and status
    output logic [      COUNT_W-1:0] real_time,
    output logic [      COUNT_W-1:0] live_time,
    output logic [      COUNT_W-1:0] trig_count,
    output logic [      COUNT_W-1:0] accepted_count,
    output logic [      COUNT_W-1:0] pileup_count,
    output logic [      COUNT_W-1:0] vetoed_count,
    output logic                     config_error
);

  localparam int WINDOW_W = opah_pileup_pkg::value_w(WINDOW_MAX);
  localparam int HOLDOFF_W = opah_pileup_pkg::value_w(HOLDOFF_MAX);

  if ((WINDOW_MAX < 1) || (WINDOW_MAX > 1023)) begin : g_window_check
    $error("opah_pileup: WINDOW_MAX must be 1 to 1023");
  end
  if ((HOLDOFF_MAX < 1) || (HOLDOFF_MAX > 1023)) begin : g_holdoff_check
    $error("opah_pileup: HOLDOFF_MAX must be 1 to 1023");
  end
  if ((COUNT_W < 1) || (COUNT_W > 32)) begin : g_count_check
    $error("opah_pileup: COUNT_W must be 1 to 32");
  end
  if ((TIME_W < 2) || (TIME_W > 64)) begin : g_time_check
    $error("opah_pileup: TIME_W must be 2 to 64");
  end

  typedef struct packed {
    logic              live;
    logic              restart;
    logic              trig;
    logic              veto;
    logic              tclear;
    logic              status_clear;
    logic              counters_clear;
    logic [TIME_W-1:0] stamp;
  } slot_t;

  logic                                     reset_all_rst_n;
  logic                     [   TIME_W-1:0] time_input_stamp_s0;
  slot_t                                    input_all_slot_s1;
  slot_t                                    input_all_slot_s2;
  logic                     [ WINDOW_W-1:0] settings_inspect_pre;
  logic                     [ WINDOW_W-1:0] settings_all_post;
  logic                     [HOLDOFF_W-1:0] settings_inspect_holdoff;
  logic                                     settings_status_error_s1;
  logic                                     inspect_line_write_s2;
  opah_pileup_pkg::record_t                 inspect_line_record_s2;
  logic                                     inspect_decide_post_s2;
  logic                                     inspect_counters_alive_s2;
  opah_pileup_pkg::record_t                 line_decide_record_s3;
  logic                                     decide_counters_valid_s3;
  logic                                     decide_counters_pileup_s3;
  logic                                     decide_counters_vetoed_s3;

  opah_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(reset_all_rst_n)
  );

  // time_clear acts on the time base directly, so channels cleared by one pulse agree.
  opah_timebase #(
      .TIME_W(TIME_W)
  ) u_timebase (
      .clk       (clk),
      .rst_n     (reset_all_rst_n),
      .time_clear(time_clear),
      .time_now  (time_input_stamp_s0)
  );

  opah_pileup_input_stage #(
      .TIME_W(TIME_W),
      .slot_t(slot_t)
  ) u_input_stage (
      .clk                (clk),
      .rst_n              (reset_all_rst_n),
      .in_trig            (in_trig),
      .veto               (veto),
      .flush              (flush),
      .status_clear       (status_clear),
      .counters_clear     (counters_clear),
      .time_clear         (time_clear),
      .time_input_stamp_s0(time_input_stamp_s0),
      .input_all_slot_s1  (input_all_slot_s1),
      .input_all_slot_s2  (input_all_slot_s2)
  );

  opah_pileup_settings #(
      .WINDOW_MAX (WINDOW_MAX),
      .HOLDOFF_MAX(HOLDOFF_MAX)
  ) u_settings (
      .clk                      (clk),
      .rst_n                    (reset_all_rst_n),
      .input_settings_capture_s1(input_all_slot_s1.restart),
      .pre_window               (pre_window),
      .post_window              (post_window),
      .veto_holdoff             (veto_holdoff),
      .settings_inspect_pre     (settings_inspect_pre),
      .settings_all_post        (settings_all_post),
      .settings_inspect_holdoff (settings_inspect_holdoff),
      .settings_status_error_s1 (settings_status_error_s1)
  );

  opah_pileup_inspect #(
      .WINDOW_MAX (WINDOW_MAX),
      .HOLDOFF_MAX(HOLDOFF_MAX)
  ) u_inspect (
      .clk                      (clk),
      .rst_n                    (reset_all_rst_n),
      .input_inspect_live_s2    (input_all_slot_s2.live),
      .input_inspect_restart_s2 (input_all_slot_s2.restart),
      .input_inspect_trig_s2    (input_all_slot_s2.trig),
      .input_inspect_veto_s2    (input_all_slot_s2.veto),
      .input_inspect_tclear_s2  (input_all_slot_s2.tclear),
      .settings_inspect_pre     (settings_inspect_pre),
      .settings_all_post        (settings_all_post),
      .settings_inspect_holdoff (settings_inspect_holdoff),
      .inspect_line_write_s2    (inspect_line_write_s2),
      .inspect_line_record_s2   (inspect_line_record_s2),
      .inspect_decide_post_s2   (inspect_decide_post_s2),
      .inspect_counters_alive_s2(inspect_counters_alive_s2)
  );

  opah_pileup_line #(
      .WINDOW_MAX(WINDOW_MAX)
  ) u_line (
      .clk                   (clk),
      .rst_n                 (reset_all_rst_n),
      .inspect_line_write_s2 (inspect_line_write_s2),
      .inspect_line_record_s2(inspect_line_record_s2),
      .settings_all_post     (settings_all_post),
      .line_decide_record_s3 (line_decide_record_s3)
  );

  opah_pileup_decide #(
      .WINDOW_MAX(WINDOW_MAX),
      .TIME_W    (TIME_W)
  ) u_decide (
      .clk                      (clk),
      .rst_n                    (reset_all_rst_n),
      .line_decide_record_s3    (line_decide_record_s3),
      .inspect_decide_post_s2   (inspect_decide_post_s2),
      .input_decide_restart_s2  (input_all_slot_s2.restart),
      .input_decide_stamp_s2    (input_all_slot_s2.stamp),
      .settings_all_post        (settings_all_post),
      .decision_valid           (decision_valid),
      .decision_pileup          (decision_pileup),
      .decision_vetoed          (decision_vetoed),
      .decision_stamp           (decision_stamp),
      .decide_counters_valid_s3 (decide_counters_valid_s3),
      .decide_counters_pileup_s3(decide_counters_pileup_s3),
      .decide_counters_vetoed_s3(decide_counters_vetoed_s3)
  );

  opah_pileup_counters #(
      .COUNT_W(COUNT_W)
  ) u_counters (
      .clk                      (clk),
      .rst_n                    (reset_all_rst_n),
      .input_counters_clear_s2  (input_all_slot_s2.counters_clear),
      .input_counters_live_s2   (input_all_slot_s2.live),
      .inspect_counters_alive_s2(inspect_counters_alive_s2),
      .decide_counters_valid_s3 (decide_counters_valid_s3),
      .decide_counters_pileup_s3(decide_counters_pileup_s3),
      .decide_counters_vetoed_s3(decide_counters_vetoed_s3),
      .real_time                (real_time),
      .live_time                (live_time),
      .trig_count               (trig_count),
      .accepted_count           (accepted_count),
      .pileup_count             (pileup_count),
      .vetoed_count             (vetoed_count)
  );

  // config_error clears with the clear of the s1 slot, where captures clamp; a clamp in the
  // clearing clock wins.
  opah_sticky #(
      .WIDTH(1)
  ) u_config_sticky (
      .clk         (clk),
      .rst_n       (reset_all_rst_n),
      .sticky_set  (settings_status_error_s1),
      .sticky_clear(input_all_slot_s1.status_clear),
      .sticky_flags(config_error)
  );

  // Slot s1's trigger pins only pass on to s2, and s2's status_clear is not used: config_error
  // clears in s1.
  logic unused_top_bits;
  assign unused_top_bits = ^{
    input_all_slot_s1.live,
    input_all_slot_s1.trig,
    input_all_slot_s1.veto,
    input_all_slot_s1.tclear,
    input_all_slot_s1.counters_clear,
    input_all_slot_s1.stamp,
    input_all_slot_s2.status_clear
  };

endmodule
