// opah_pileup_inspect: the inspection in slot s2. One register, the age of the latest trigger,
// gives a new trigger's pre flag and the post flag of the record read POST clocks behind; the veto
// hold-off count gives dead. Writes every clock's record into the line.
module opah_pileup_inspect #(
    parameter  int WINDOW_MAX  = opah_pileup_pkg::WINDOW_MAX_DEFAULT,
    parameter  int HOLDOFF_MAX = opah_pileup_pkg::HOLDOFF_MAX_DEFAULT,
    localparam int WINDOW_W    = opah_pileup_pkg::value_w(WINDOW_MAX),
    localparam int HOLDOFF_W   = opah_pileup_pkg::value_w(HOLDOFF_MAX)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     input_inspect_live_s2,
    input  logic                                     input_inspect_restart_s2,
    input  logic                                     input_inspect_trig_s2,
    input  logic                                     input_inspect_veto_s2,
    input  logic                                     input_inspect_tclear_s2,
    input  logic                     [ WINDOW_W-1:0] settings_inspect_pre,
    input  logic                     [ WINDOW_W-1:0] settings_all_post,
    input  logic                     [HOLDOFF_W-1:0] settings_inspect_holdoff,
    output logic                                     inspect_line_write_s2,
    output opah_pileup_pkg::record_t                 inspect_line_record_s2,
    output logic                                     inspect_decide_post_s2,
    output logic                                     inspect_counters_alive_s2
);

  // A capped age lies outside every window, since PRE and POST are at most WINDOW_MAX.
  localparam logic [WINDOW_W-1:0] AGE_NONE = WINDOW_W'(WINDOW_MAX);
  localparam logic [WINDOW_W-1:0] AGE_ONE = WINDOW_W'(1);
  localparam logic [HOLDOFF_W-1:0] HOLDOFF_ONE = HOLDOFF_W'(1);

  logic [ WINDOW_W-1:0] inspect_age_q;
  logic [ WINDOW_W-1:0] inspect_age_before_s2;
  logic [ WINDOW_W-1:0] inspect_age_next_s2;
  logic                 inspect_pre_s2;
  logic [HOLDOFF_W-1:0] inspect_holdoff_q;
  logic                 inspect_holdoff_running_s2;
  logic                 inspect_holdoff_update_s2;
  logic [HOLDOFF_W-1:0] inspect_holdoff_next_s2;
  logic                 inspect_dead_s2;

  // A restart empties the history before its own record is inspected.
  assign inspect_age_before_s2 = input_inspect_restart_s2 ? AGE_NONE : inspect_age_q;

  // pre: the latest earlier trigger lies 1 .. PRE clocks back, that is age before this clock < PRE.
  assign inspect_pre_s2 = input_inspect_trig_s2 & (inspect_age_before_s2 < settings_inspect_pre);

  always_comb begin
    if (input_inspect_trig_s2) begin
      inspect_age_next_s2 = '0;
    end else if (inspect_age_before_s2 == AGE_NONE) begin
      inspect_age_next_s2 = AGE_NONE;
    end else begin
      inspect_age_next_s2 = inspect_age_before_s2 + AGE_ONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inspect_age_q <= AGE_NONE;
    end else if (input_inspect_live_s2) begin
      inspect_age_q <= inspect_age_next_s2;
    end
  end

  // The record read in this clock is POST clocks old; a trigger in the POST clocks since, this
  // clock included, has an age below POST. The record's own trigger has age POST.
  assign inspect_decide_post_s2 = (inspect_age_next_s2 < settings_all_post);

  // Hold-off: restarts at every veto clock with the HOLDOFF in force and runs out one a clock; a
  // restart of the history does not touch it, the veto being a physical signal.
  assign inspect_holdoff_running_s2 = (inspect_holdoff_q != '0);
  assign inspect_dead_s2 = input_inspect_veto_s2 | inspect_holdoff_running_s2;
  assign inspect_holdoff_update_s2 = input_inspect_live_s2 &
      (input_inspect_veto_s2 | inspect_holdoff_running_s2);
  assign inspect_holdoff_next_s2 = input_inspect_veto_s2 ? settings_inspect_holdoff :
      inspect_holdoff_q - HOLDOFF_ONE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inspect_holdoff_q <= '0;
    end else if (inspect_holdoff_update_s2) begin
      inspect_holdoff_q <= inspect_holdoff_next_s2;
    end
  end

  assign inspect_line_write_s2 = input_inspect_live_s2;
  assign inspect_counters_alive_s2 = input_inspect_live_s2 & ~inspect_dead_s2;

  always_comb begin
    inspect_line_record_s2.trig   = input_inspect_trig_s2;
    inspect_line_record_s2.pre    = inspect_pre_s2;
    inspect_line_record_s2.dead   = inspect_dead_s2;
    inspect_line_record_s2.tclear = input_inspect_tclear_s2;
  end

endmodule
