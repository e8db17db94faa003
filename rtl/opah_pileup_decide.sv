// opah_pileup_decide: turns the line's record and its post flag into the decision registers. After
// a restart the next POST records are masked (they belong to the old history); the stamp count R
// follows the records' time_clear bits so that the stamp is T of the trigger's own clock.
module opah_pileup_decide #(
    parameter  int WINDOW_MAX = opah_pileup_pkg::WINDOW_MAX_DEFAULT,
    parameter  int TIME_W     = opah_pileup_pkg::TIME_W_DEFAULT,
    localparam int WINDOW_W   = opah_pileup_pkg::value_w(WINDOW_MAX)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  opah_pileup_pkg::record_t                line_decide_record_s3,
    input  logic                                    inspect_decide_post_s2,
    input  logic                                    input_decide_restart_s2,
    input  logic                     [  TIME_W-1:0] input_decide_stamp_s2,
    input  logic                     [WINDOW_W-1:0] settings_all_post,
    output logic                                    decision_valid,
    output logic                                    decision_pileup,
    output logic                                    decision_vetoed,
    output logic                     [  TIME_W-1:0] decision_stamp,
    output logic                                    decide_counters_valid_s3,
    output logic                                    decide_counters_pileup_s3,
    output logic                                    decide_counters_vetoed_s3
);

  localparam logic [WINDOW_W-1:0] BLANK_ONE = WINDOW_W'(1);
  localparam logic [TIME_W-1:0] STAMP_ONE = TIME_W'(1);

  logic                decide_post_s3;
  logic                decide_started_q;
  logic [WINDOW_W-1:0] decide_blank_q;
  logic [  TIME_W-1:0] decide_stamp_q;
  logic                decide_blank_running_s3;
  logic                decide_real_s3;
  logic                decide_valid_s3;
  logic                decide_pileup_s3;
  logic                decide_vetoed_s3;

  // The post flag is worked out in the clock of the read; the record arrives a clock later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_post_s3 <= 1'b0;
    end else begin
      decide_post_s3 <= inspect_decide_post_s2;
    end
  end

  // A record is real once a restart has set the read side up and its blank has run out; before,
  // it belongs to the old history or to no clock at all.
  assign decide_blank_running_s3 = (decide_blank_q != '0);
  assign decide_real_s3 = decide_started_q & ~decide_blank_running_s3;

  // Vetoed first; then piled up; a vetoed decision shows no pile-up.
  assign decide_valid_s3 = decide_real_s3 & line_decide_record_s3.trig;
  assign decide_vetoed_s3 = decide_valid_s3 & line_decide_record_s3.dead;
  assign decide_pileup_s3 = decide_valid_s3 & ~line_decide_record_s3.dead &
      (line_decide_record_s3.pre | decide_post_s3);

  // Restart first: R takes the restart record's stamp and holds through the blank; after each
  // real record R steps to the next clock's T, zero after a time_clear clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_started_q <= 1'b0;
      decide_blank_q   <= '0;
      decide_stamp_q   <= '0;
    end else if (input_decide_restart_s2) begin
      decide_started_q <= 1'b1;
      decide_blank_q   <= settings_all_post;
      decide_stamp_q   <= input_decide_stamp_s2;
    end else if (decide_started_q && decide_blank_running_s3) begin
      decide_blank_q <= decide_blank_q - BLANK_ONE;
    end else if (decide_real_s3) begin
      decide_stamp_q <= line_decide_record_s3.tclear ? '0 : decide_stamp_q + STAMP_ONE;
    end
  end

  // The decision registers drive the pins; flags and stamp hold between decisions.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_valid <= 1'b0;
    end else begin
      decision_valid <= decide_valid_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_pileup <= 1'b0;
      decision_vetoed <= 1'b0;
      decision_stamp  <= '0;
    end else if (decide_valid_s3) begin
      decision_pileup <= decide_pileup_s3;
      decision_vetoed <= decide_vetoed_s3;
      decision_stamp  <= decide_stamp_q;
    end
  end

  assign decide_counters_valid_s3  = decide_valid_s3;
  assign decide_counters_pileup_s3 = decide_pileup_s3;
  assign decide_counters_vetoed_s3 = decide_vetoed_s3;

endmodule
