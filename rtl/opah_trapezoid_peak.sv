// opah_trapezoid_peak: the peak capture. A trigger on a sample with no capture pending starts one;
// the sample peak_delay valid samples later is the energy sample, whose event leaves with its own
// trapezoid output. Decides in the cycle a sample is in s3, from the state at its start.
module opah_trapezoid_peak #(
    parameter  int PEAK_MAX     = opah_trapezoid_pkg::PEAK_MAX_DEFAULT,
    localparam int PEAK_COUNT_W = opah_trapezoid_pkg::value_w(PEAK_MAX)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    input_all_flush_s1,
    input  logic [PEAK_COUNT_W-1:0] settings_peak_delay,
    input  logic                    mult_peak_valid_s3,
    input  logic                    mult_peak_trig_s3,
    // The energy sample is in s3: the energy scale loads its output register.
    output logic                    peak_scale_load_s3,
    output logic                    peak_out_valid_s4,
    output logic                    peak_out_pileup_s4
);

  typedef enum logic {
    PEAK_IDLE    = 1'b0,
    PEAK_PENDING = 1'b1
  } peak_state_e;

  peak_state_e                    peak_state_q;
  peak_state_e                    peak_state_next;
  // While pending: the valid samples still to come up to the energy sample, that one included.
  logic        [PEAK_COUNT_W-1:0] peak_remaining_q;
  logic        [PEAK_COUNT_W-1:0] peak_remaining_next;
  // A trigger came while pending.
  logic                           peak_pileup_q;
  logic                           peak_pileup_next;
  logic                           peak_take_s3;
  logic                           peak_event_s3;
  logic                           peak_event_pileup_s3;

  // A flush drops the sample in s3 and the pending capture; an empty slot changes nothing.
  assign peak_take_s3 = mult_peak_valid_s3 & ~input_all_flush_s1;

  always_comb begin
    peak_state_next      = peak_state_q;
    peak_remaining_next  = peak_remaining_q;
    peak_pileup_next     = peak_pileup_q;
    peak_event_s3        = 1'b0;
    peak_event_pileup_s3 = 1'b0;
    unique case (peak_state_q)
      PEAK_IDLE: begin
        if (mult_peak_trig_s3) begin
          if (settings_peak_delay == '0) begin
            peak_event_s3 = 1'b1;
          end else begin
            peak_state_next     = PEAK_PENDING;
            peak_remaining_next = settings_peak_delay;
            peak_pileup_next    = 1'b0;
          end
        end
      end
      PEAK_PENDING: begin
        if (peak_remaining_q == PEAK_COUNT_W'(1)) begin
          // The energy sample: a trigger on it starts nothing and marks this event.
          peak_event_s3        = 1'b1;
          peak_event_pileup_s3 = peak_pileup_q | mult_peak_trig_s3;
          peak_state_next      = PEAK_IDLE;
        end else begin
          peak_remaining_next = peak_remaining_q - PEAK_COUNT_W'(1);
          peak_pileup_next    = peak_pileup_q | mult_peak_trig_s3;
        end
      end
    endcase
  end

  assign peak_scale_load_s3 = peak_take_s3 & peak_event_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_state_q <= PEAK_IDLE;
    end else if (input_all_flush_s1) begin
      peak_state_q <= PEAK_IDLE;
    end else if (peak_take_s3) begin
      peak_state_q <= peak_state_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_remaining_q <= '0;
      peak_pileup_q    <= 1'b0;
    end else if (peak_take_s3) begin
      peak_remaining_q <= peak_remaining_next;
      peak_pileup_q    <= peak_pileup_next;
    end
  end

  // The event, every clock; its pile-up flag with the event only, holding between events.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_out_valid_s4 <= 1'b0;
    end else begin
      peak_out_valid_s4 <= peak_scale_load_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_out_pileup_s4 <= 1'b0;
    end else if (peak_scale_load_s3) begin
      peak_out_pileup_s4 <= peak_event_pileup_s3;
    end
  end

endmodule
