// opah_cfd_arming: arming state (WAIT, READY, ARMED), window count and c(n-1). Per valid s2 sample
// it re-arms below L, arms at thr, and while armed takes the crossing, c(n-1) > 0 >= c(n), which
// starts a division and registers cfd_trig, or ends the window as a missed pulse.
module opah_cfd_arming #(
    parameter  int DATA_W     = opah_cfd_pkg::DATA_W_DEFAULT,
    parameter  int FRACTION_W = opah_cfd_pkg::FRACTION_W_DEFAULT,
    parameter  int WINDOW_MAX = opah_cfd_pkg::WINDOW_MAX_DEFAULT,
    localparam int C_W        = opah_cfd_pkg::c_w(DATA_W, FRACTION_W),
    localparam int LEVEL_W    = opah_cfd_pkg::level_w(DATA_W),
    localparam int WINDOW_W   = opah_cfd_pkg::value_w(WINDOW_MAX)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       input_arming_valid_s2,
    input  logic                       input_arming_flush_s2,
    input  logic signed [  DATA_W-1:0] signal_all_sample_s2,
    input  logic signed [     C_W-1:0] signal_arming_c_s2,
    input  logic signed [  DATA_W-1:0] settings_arming_threshold,
    input  logic signed [ LEVEL_W-1:0] settings_arming_level,
    input  logic        [WINDOW_W-1:0] settings_arming_window,
    output logic                       arming_all_crossing_s2,
    output logic signed [     C_W-1:0] arming_divider_a_s2,
    output logic                       arming_event_exact_s2,
    output logic                       arming_status_missed_s2,
    output logic                       cfd_trig
);

  localparam logic [WINDOW_W-1:0] WINDOW_STEP = WINDOW_W'(1);

  opah_cfd_pkg::arm_state_e                arming_state_q;
  opah_cfd_pkg::arm_state_e                arming_state_next_s2;
  // Valid samples evaluated since the arming sample, 0 .. W-1 while ARMED.
  logic                     [WINDOW_W-1:0] arming_count_q;
  logic                     [WINDOW_W-1:0] arming_count_step_s2;
  logic signed              [     C_W-1:0] arming_c_prev_q;

  logic                                    arming_take_s2;
  logic                                    arming_update_s2;
  logic                                    arming_below_level_s2;
  logic                                    arming_at_threshold_s2;
  logic                                    arming_prev_positive_s2;
  logic                                    arming_c_zero_s2;
  logic                                    arming_c_nonpositive_s2;
  logic                                    arming_window_end_s2;
  logic                                    arming_arm_s2;
  logic                                    arming_count_on_s2;
  logic                                    arming_count_update_s2;

  // A flush slot carries no sample; it wins over a sample if a driver gives both.
  assign arming_take_s2 = input_arming_valid_s2 & ~input_arming_flush_s2;
  assign arming_update_s2 = input_arming_valid_s2 | input_arming_flush_s2;

  assign arming_below_level_s2 = (LEVEL_W'(signal_all_sample_s2) < settings_arming_level);
  assign arming_at_threshold_s2 = (signal_all_sample_s2 >= settings_arming_threshold);

  assign arming_prev_positive_s2 = ~arming_c_prev_q[C_W-1] & (arming_c_prev_q != '0);
  assign arming_c_zero_s2 = (signal_arming_c_s2 == '0);
  assign arming_c_nonpositive_s2 = signal_arming_c_s2[C_W-1] | arming_c_zero_s2;

  // m + 1 <= W <= WINDOW_MAX, so the step never wraps.
  assign arming_count_step_s2 = arming_count_q + WINDOW_STEP;
  assign arming_window_end_s2 = (arming_count_step_s2 == settings_arming_window);

  // The crossing is looked for from the sample after the arming sample: n-1 is then armed too.
  always_comb begin
    arming_state_next_s2    = arming_state_q;
    arming_arm_s2           = 1'b0;
    arming_all_crossing_s2  = 1'b0;
    arming_status_missed_s2 = 1'b0;
    arming_count_on_s2      = 1'b0;
    if (input_arming_flush_s2) begin
      arming_state_next_s2 = opah_cfd_pkg::ARM_WAIT;
    end else if (arming_take_s2) begin
      if (arming_state_q == opah_cfd_pkg::ARM_ARMED) begin
        if (arming_prev_positive_s2 && arming_c_nonpositive_s2) begin
          arming_all_crossing_s2 = 1'b1;
          arming_state_next_s2   = opah_cfd_pkg::ARM_WAIT;
        end else if (arming_window_end_s2) begin
          arming_status_missed_s2 = 1'b1;
          arming_state_next_s2    = opah_cfd_pkg::ARM_WAIT;
        end else begin
          arming_count_on_s2 = 1'b1;
        end
      end else if (arming_state_q == opah_cfd_pkg::ARM_READY) begin
        if (arming_at_threshold_s2) begin
          arming_arm_s2        = 1'b1;
          arming_state_next_s2 = opah_cfd_pkg::ARM_ARMED;
        end
      end else if (arming_below_level_s2) begin
        // WAIT: the crossing or missed sample itself never re-arms, a later one below L does.
        arming_state_next_s2 = opah_cfd_pkg::ARM_READY;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arming_state_q  <= opah_cfd_pkg::ARM_WAIT;
      arming_c_prev_q <= '0;
    end else if (arming_update_s2) begin
      arming_state_q  <= arming_state_next_s2;
      // After a capture c(n-1) = 0, so the first sample cannot be a crossing.
      arming_c_prev_q <= input_arming_flush_s2 ? C_W'(0) : signal_arming_c_s2;
    end
  end

  assign arming_count_update_s2 = input_arming_flush_s2 | arming_arm_s2 | arming_count_on_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arming_count_q <= '0;
    end else if (arming_count_update_s2) begin
      arming_count_q <= arming_count_on_s2 ? arming_count_step_s2 : WINDOW_W'(0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfd_trig <= 1'b0;
    end else begin
      cfd_trig <= arming_all_crossing_s2;
    end
  end

  assign arming_divider_a_s2   = arming_c_prev_q;
  assign arming_event_exact_s2 = arming_c_zero_s2;

endmodule
