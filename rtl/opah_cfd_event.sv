// opah_cfd_event: the time event of a crossing. Keeps the stamp of the last valid s2 sample and
// whether the previous clock's s2 slot carried one; at a crossing takes the coarse stamp (of n-1,
// or of n when c(n) = 0) and the gap flag into a line of registers aligned with the divider's.
module opah_cfd_event #(
    parameter int FINE_W = opah_cfd_pkg::FINE_W_DEFAULT,
    parameter int TIME_W = opah_cfd_pkg::TIME_W_DEFAULT
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              input_event_valid_s2,
    input  logic [TIME_W-1:0] input_event_stamp_s2,
    input  logic              arming_all_crossing_s2,
    input  logic              arming_event_exact_s2,
    output logic              time_valid,
    output logic [TIME_W-1:0] time_coarse,
    output logic              time_gap
);

  // The stamp of n-1 in the s2 clock of sample n, and whether n-1 was in s2 one clock before n.
  logic [TIME_W-1:0]             event_prev_stamp_q;
  logic                          event_prev_valid_q;
  logic [TIME_W-1:0]             event_coarse_s2;
  logic                          event_gap_s2;

  // Register j of the line is loaded at the edge that loads divider register j: 0 at the crossing
  // edge, FINE_W with the quotient.
  logic [  FINE_W:0]             event_valid_d;
  logic [  FINE_W:0][TIME_W-1:0] event_coarse_d;
  logic [  FINE_W:0]             event_gap_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_prev_valid_q <= 1'b0;
    end else begin
      event_prev_valid_q <= input_event_valid_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_prev_stamp_q <= '0;
    end else if (input_event_valid_s2) begin
      event_prev_stamp_q <= input_event_stamp_s2;
    end
  end

  // c(n) = 0 puts the crossing on sample n: the full fraction is carried into the coarse part.
  assign event_coarse_s2 = arming_event_exact_s2 ? input_event_stamp_s2 : event_prev_stamp_q;
  assign event_gap_s2 = ~event_prev_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_d <= '0;
    end else begin
      event_valid_d <= {event_valid_d[FINE_W-1:0], arming_all_crossing_s2};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_coarse_d[0] <= '0;
      event_gap_d[0]    <= 1'b0;
    end else if (arming_all_crossing_s2) begin
      event_coarse_d[0] <= event_coarse_s2;
      event_gap_d[0]    <= event_gap_s2;
    end
  end

  // Each register loads only with an event; the last holds the last event's values on the pins.
  for (genvar stage = 1; stage <= FINE_W; stage++) begin : g_line
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_coarse_d[stage] <= '0;
        event_gap_d[stage]    <= 1'b0;
      end else if (event_valid_d[stage-1]) begin
        event_coarse_d[stage] <= event_coarse_d[stage-1];
        event_gap_d[stage]    <= event_gap_d[stage-1];
      end
    end
  end

  assign time_valid  = event_valid_d[FINE_W];
  assign time_coarse = event_coarse_d[FINE_W];
  assign time_gap    = event_gap_d[FINE_W];

endmodule
