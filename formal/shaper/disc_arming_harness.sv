// disc_arming_harness: formal harness on opah_trigger_disc: when it fires and when it arms, from the
// specification's discriminator rules. The harness registers the settings, forms the level and the
// re-arm level in wider arithmetic and keeps its own armed flag; the unit's armed flop is read by
// name for the arming rules.
module disc_arming_harness #(
    parameter int DATA_W = 16,
    // 0: only the pins are checked (trig_pulse against the harness's armed flag), nothing read by name
    parameter bit READ_ARMED = 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     flush,
    input logic signed [DATA_W-1:0] output_disc_sample_s4,
    input logic                     output_disc_valid_s4,
    input logic signed [DATA_W-1:0] trig_threshold,
    input logic        [DATA_W-1:0] trig_hysteresis,
    input logic                     trig_negative
);

  // Four bits wider than a sample: the level, the threshold and threshold - hysteresis (down to
  // -3 x 2^(DATA_W-1) + 1) are exact here, whatever the unit's own width.
  localparam int WIDE_W = DATA_W + 4;
  localparam logic signed [WIDE_W-1:0] LEVEL_MAX = WIDE_W'((1 << (DATA_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] LEVEL_MIN = -(WIDE_W'(1) <<< (DATA_W - 1));

  logic trig_pulse;

  opah_trigger_disc #(
      .DATA_W(DATA_W)
  ) u_trigger_disc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flush                (flush),
      .output_disc_sample_s4(output_disc_sample_s4),
      .output_disc_valid_s4 (output_disc_valid_s4),
      .trig_threshold       (trig_threshold),
      .trig_hysteresis      (trig_hysteresis),
      .trig_negative        (trig_negative),
      .trig_pulse           (trig_pulse)
  );

  // Harness history registers. Their initial values hold in the first proof step only; the first
  // step is forced into reset, so the unit's own state starts unconstrained and reset must clear it.
  logic                     started_q = 1'b0;
  logic                     rst_n_d1_q = 1'b0;
  // The settings as the specification registers them: every clock, reset value 0.
  logic signed [WIDE_W-1:0] threshold_set_q = '0;
  logic signed [WIDE_W-1:0] hysteresis_set_q = '0;
  logic                     negative_set_q = 1'b0;
  logic                     armed_model_q = 1'b0;
  logic                     fire_d1_q = 1'b0;
  logic                     flush_d1_q = 1'b0;
  logic                     below_rearm_d1_q = 1'b0;

  // This clock's sample as the specification judges it.
  logic signed [WIDE_W-1:0] sample_wide;
  logic signed [WIDE_W-1:0] level;
  logic signed [WIDE_W-1:0] rearm_level;
  logic                     sample_taken;
  logic                     reaches_threshold;
  logic                     below_rearm;
  logic                     fire_expected;
  logic                     rearm_expected;

  assign sample_wide = WIDE_W'(output_disc_sample_s4);
  // With negative polarity the negated sample, saturated: -(-2^(DATA_W-1)) is 2^(DATA_W-1) - 1.
  always_comb begin
    if (!negative_set_q) begin
      level = sample_wide;
    end else if (-sample_wide > LEVEL_MAX) begin
      level = LEVEL_MAX;
    end else begin
      level = -sample_wide;
    end
  end
  assign rearm_level = threshold_set_q - hysteresis_set_q;
  // A valid sample that is not flushed, out of reset; empty and flushed slots change nothing.
  assign sample_taken = rst_n && output_disc_valid_s4 && !flush;
  assign reaches_threshold = level >= threshold_set_q;
  assign below_rearm = level < rearm_level;
  assign fire_expected = sample_taken && armed_model_q && reaches_threshold;
  assign rearm_expected = sample_taken && !armed_model_q && below_rearm;

  always_ff @(posedge clk) begin
    started_q        <= 1'b1;
    rst_n_d1_q       <= rst_n;
    fire_d1_q        <= fire_expected;
    flush_d1_q       <= flush;
    below_rearm_d1_q <= sample_taken && below_rearm;
    if (!rst_n) begin
      threshold_set_q  <= '0;
      hysteresis_set_q <= '0;
      negative_set_q   <= 1'b0;
      armed_model_q    <= 1'b0;
    end else begin
      threshold_set_q  <= WIDE_W'(trig_threshold);
      hysteresis_set_q <= WIDE_W'({1'b0, trig_hysteresis});
      negative_set_q   <= trig_negative;
      // a pulse and a flush disarm; a taken sample below the re-arm level arms
      if (flush || fire_expected) begin
        armed_model_q <= 1'b0;
      end else if (rearm_expected) begin
        armed_model_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    // a pulse exactly when armed and a taken sample's level reaches the threshold; none in reset
    a_pulse_exact : assert (trig_pulse == (rst_n && fire_d1_q));
  end

  if (READ_ARMED) begin : g_armed
    logic armed_seen;
    logic armed_seen_d1_q = 1'b0;
    assign armed_seen = u_trigger_disc.armed_q;

    always_ff @(posedge clk) begin
      armed_seen_d1_q <= armed_seen;
    end

    always_comb begin
      // the unit is armed exactly when the specification's rules say so
      a_armed_exact : assert (armed_seen == (rst_n && armed_model_q));
      // disarmed while in reset and in the first clock after it
      if (!rst_n || !rst_n_d1_q) begin
        a_disarmed_reset : assert (!armed_seen);
      end
      // disarmed after a pulse
      if (trig_pulse) begin
        a_disarmed_after_pulse : assert (!armed_seen);
      end
      // disarmed after a flush
      if (flush_d1_q) begin
        a_disarmed_after_flush : assert (!armed_seen);
      end
      // armed again exactly on a taken sample below threshold - hysteresis
      if (rst_n && !armed_seen_d1_q) begin
        a_rearm_exact : assert (armed_seen == below_rearm_d1_q);
      end
      // once armed, it stays armed until a pulse or a flush
      if (rst_n && armed_seen_d1_q && !flush_d1_q && !trig_pulse) begin
        a_armed_holds : assert (armed_seen);
      end
    end
  end

  // Reachability (cover task): a pulse, a re-arm, a re-arm level below the sample range (it cannot
  // wrap onto a reachable level), and the saturated negation firing.
  always_comb begin
    if (rst_n) begin
      c_fire : cover (fire_expected);
      c_rearm : cover (rearm_expected);
      c_rearm_level_below_range :
      cover (sample_taken && !armed_model_q && (rearm_level < LEVEL_MIN));
      c_negated_min_fires : cover (fire_expected && negative_set_q && (sample_wide == LEVEL_MIN));
    end
  end

endmodule
