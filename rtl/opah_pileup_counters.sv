// opah_pileup_counters: the six saturating counters on pins. Real and live time count pins clocks
// in s2; the trigger counters count decisions in the clock they are registered, so they partition
// at every clock. counters_clear of the s2 slot clears all six at one edge; a same-edge count wins.
module opah_pileup_counters #(
    parameter int COUNT_W = opah_pileup_pkg::COUNT_W_DEFAULT
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               input_counters_clear_s2,
    input  logic               input_counters_live_s2,
    input  logic               inspect_counters_alive_s2,
    input  logic               decide_counters_valid_s3,
    input  logic               decide_counters_pileup_s3,
    input  logic               decide_counters_vetoed_s3,
    output logic [COUNT_W-1:0] real_time,
    output logic [COUNT_W-1:0] live_time,
    output logic [COUNT_W-1:0] trig_count,
    output logic [COUNT_W-1:0] accepted_count,
    output logic [COUNT_W-1:0] pileup_count,
    output logic [COUNT_W-1:0] vetoed_count
);

  logic counters_accepted_s3;

  assign counters_accepted_s3 = decide_counters_valid_s3 & ~decide_counters_pileup_s3 &
      ~decide_counters_vetoed_s3;

  opah_sat_counter #(
      .WIDTH(COUNT_W)
  ) u_real_time (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_clear(input_counters_clear_s2),
      .count_incr (input_counters_live_s2),
      .count_value(real_time)
  );

  opah_sat_counter #(
      .WIDTH(COUNT_W)
  ) u_live_time (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_clear(input_counters_clear_s2),
      .count_incr (inspect_counters_alive_s2),
      .count_value(live_time)
  );

  opah_sat_counter #(
      .WIDTH(COUNT_W)
  ) u_trig_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_clear(input_counters_clear_s2),
      .count_incr (decide_counters_valid_s3),
      .count_value(trig_count)
  );

  opah_sat_counter #(
      .WIDTH(COUNT_W)
  ) u_accepted_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_clear(input_counters_clear_s2),
      .count_incr (counters_accepted_s3),
      .count_value(accepted_count)
  );

  opah_sat_counter #(
      .WIDTH(COUNT_W)
  ) u_pileup_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_clear(input_counters_clear_s2),
      .count_incr (decide_counters_pileup_s3),
      .count_value(pileup_count)
  );

  opah_sat_counter #(
      .WIDTH(COUNT_W)
  ) u_vetoed_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_clear(input_counters_clear_s2),
      .count_incr (decide_counters_vetoed_s3),
      .count_value(vetoed_count)
  );

endmodule
