// opah_trigger_disc: threshold discriminator with hysteresis and polarity on the rounded output.
// Fires a one-clock pulse on an armed crossing, registered at the same edge as its sample.
module opah_trigger_disc #(
    parameter int DATA_W = opah_pkg::DATA_W_DEFAULT
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,
    input  logic signed [DATA_W-1:0] output_disc_sample_s4,
    input  logic                     output_disc_valid_s4,
    input  logic signed [DATA_W-1:0] trig_threshold,
    input  logic        [DATA_W-1:0] trig_hysteresis,
    input  logic                     trig_negative,
    output logic                     trig_pulse
);

  // Two bits wider than a sample: threshold minus an unsigned hysteresis reaches -3 x 2^(DATA_W-1).
  localparam int REARM_W = DATA_W + 2;
  localparam logic signed [DATA_W-1:0] SAMPLE_MIN = {1'b1, {(DATA_W - 1) {1'b0}}};
  localparam logic signed [DATA_W-1:0] SAMPLE_MAX = {1'b0, {(DATA_W - 1) {1'b1}}};

  typedef enum logic {
    DISC_DISARMED = 1'b0,
    DISC_ARMED    = 1'b1
  } disc_arm_e;

  logic signed [ DATA_W-1:0] threshold_q;
  logic        [ DATA_W-1:0] hysteresis_q;
  logic                      negative_q;
  disc_arm_e                 armed_q;

  logic signed [ DATA_W-1:0] disc_level_s4;
  logic signed [REARM_W-1:0] disc_level_wide_s4;
  logic signed [REARM_W-1:0] threshold_wide_s4;
  logic signed [REARM_W-1:0] hysteresis_wide_s4;
  logic signed [REARM_W-1:0] rearm_level_s4;
  logic                      sample_take_s4;
  logic                      disc_fire_s4;
  logic                      disc_rearm_s4;
  logic                      armed_update_s4;
  disc_arm_e                 armed_next_s4;

  // Static settings, registered so the comparison sees flop outputs, not pins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_q  <= '0;
      hysteresis_q <= '0;
      negative_q   <= 1'b0;
    end else begin
      threshold_q  <= trig_threshold;
      hysteresis_q <= trig_hysteresis;
      negative_q   <= trig_negative;
    end
  end

  // Negative polarity compares the negated sample; the most negative sample negates to the largest
  // positive one instead of wrapping onto itself.
  always_comb begin
    if (!negative_q) begin
      disc_level_s4 = output_disc_sample_s4;
    end else if (output_disc_sample_s4 == SAMPLE_MIN) begin
      disc_level_s4 = SAMPLE_MAX;
    end else begin
      disc_level_s4 = -output_disc_sample_s4;
    end
  end

  assign threshold_wide_s4 = {{(REARM_W - DATA_W) {threshold_q[DATA_W-1]}}, threshold_q};
  assign hysteresis_wide_s4 = {{(REARM_W - DATA_W) {1'b0}}, hysteresis_q};
  assign rearm_level_s4 = threshold_wide_s4 - hysteresis_wide_s4;
  assign disc_level_wide_s4 = {{(REARM_W - DATA_W) {disc_level_s4[DATA_W-1]}}, disc_level_s4};

  // Empty and flushed slots neither fire nor re-arm.
  assign sample_take_s4 = output_disc_valid_s4 & ~flush;
  assign disc_fire_s4 = sample_take_s4 & (armed_q == DISC_ARMED) & (disc_level_s4 >= threshold_q);
  assign disc_rearm_s4 = sample_take_s4 & (armed_q == DISC_DISARMED) &
      (disc_level_wide_s4 < rearm_level_s4);

  // A pulse and a flush disarm; a sample below the re-arm level arms.
  assign armed_update_s4 = flush | disc_fire_s4 | disc_rearm_s4;
  assign armed_next_s4 = disc_rearm_s4 ? DISC_ARMED : DISC_DISARMED;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= DISC_DISARMED;
    end else if (armed_update_s4) begin
      armed_q <= armed_next_s4;
    end
  end

  // One clock per crossing: the firing sample disarms, so the next clock cannot fire.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_pulse <= 1'b0;
    end else begin
      trig_pulse <= disc_fire_s4;
    end
  end

endmodule
