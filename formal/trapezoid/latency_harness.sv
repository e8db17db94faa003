// latency_harness: formal harness on opah_trapezoid for the fixed latency in pin terms. The sample
// on the pins in cycle t gives trap_valid in cycle t + LATENCY exactly when in_valid is high in t,
// rst_n is high in cycles t - 2 .. t + LATENCY and flush is low in t .. t + 2; never otherwise.
// Also: every output 0 in reset, the held outputs hold, and the two sticky flags from the pins.
module latency_harness #(
    parameter int DATA_W = 8,
    parameter int RISE_MAX = 8,
    parameter int FLAT_MAX = 8,
    parameter int DECAY_W = 12,
    parameter int DECAY_FRAC = 4,
    parameter int ENERGY_W = 12,
    parameter int PEAK_MAX = 31,
    localparam int SHIFT_MAX = opah_trapezoid_pkg::shift_max(
        DATA_W, RISE_MAX, FLAT_MAX, DECAY_W, DECAY_FRAC
    ),
    localparam int RISE_PIN_W = opah_trapezoid_pkg::pin_w(RISE_MAX),
    localparam int FLAT_PIN_W = opah_trapezoid_pkg::pin_w(FLAT_MAX),
    localparam int SHIFT_PIN_W = opah_trapezoid_pkg::pin_w(SHIFT_MAX),
    localparam int PEAK_PIN_W = opah_trapezoid_pkg::pin_w(PEAK_MAX)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic signed [     DATA_W-1:0] in_data,
    input logic                          in_valid,
    input logic                          in_trig,
    input logic                          flush,
    input logic                          status_clear,
    input logic        [ RISE_PIN_W-1:0] rise,
    input logic        [ FLAT_PIN_W-1:0] flat,
    input logic        [    DECAY_W-1:0] decay,
    input logic        [SHIFT_PIN_W-1:0] trap_shift,
    input logic        [SHIFT_PIN_W-1:0] energy_shift,
    input logic        [ PEAK_PIN_W-1:0] peak_delay
);

  localparam int LATENCY = opah_trapezoid_pkg::LATENCY;
  // rst_n is looked at from t - 2 to t + LATENCY, so the history reaches LATENCY + 2 cycles back.
  localparam int RESET_SPAN = LATENCY + 2;

  logic signed [  DATA_W-1:0] trap_data;
  logic                       trap_valid;
  logic                       trap_sat;
  logic                       energy_valid;
  logic signed [ENERGY_W-1:0] energy;
  logic                       energy_sat;
  logic                       energy_pileup;
  logic                       config_error;
  logic                       trig_orphan;

  opah_trapezoid #(
      .DATA_W    (DATA_W),
      .RISE_MAX  (RISE_MAX),
      .FLAT_MAX  (FLAT_MAX),
      .DECAY_W   (DECAY_W),
      .DECAY_FRAC(DECAY_FRAC),
      .ENERGY_W  (ENERGY_W),
      .PEAK_MAX  (PEAK_MAX)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_data      (in_data),
      .in_valid     (in_valid),
      .in_trig      (in_trig),
      .flush        (flush),
      .status_clear (status_clear),
      .rise         (rise),
      .flat         (flat),
      .decay        (decay),
      .trap_shift   (trap_shift),
      .energy_shift (energy_shift),
      .peak_delay   (peak_delay),
      .trap_data    (trap_data),
      .trap_valid   (trap_valid),
      .trap_sat     (trap_sat),
      .energy_valid (energy_valid),
      .energy       (energy),
      .energy_sat   (energy_sat),
      .energy_pileup(energy_pileup),
      .config_error (config_error),
      .trig_orphan  (trig_orphan)
  );

  // Pin histories: bit i holds the pin of cycle c - 1 - i. Their initial values hold in the first
  // proof step only, which is forced into reset; the design's flops start unconstrained, so the
  // base case shows that reset clears them.
  logic                         started_q = 1'b0;
  logic        [RESET_SPAN-1:0] rst_n_hist_q = '0;
  logic        [   LATENCY-1:0] valid_hist_q = '0;
  logic        [   LATENCY-1:0] flush_hist_q = '0;
  logic signed [    DATA_W-1:0] trap_data_d1_q = '0;
  logic                         trap_sat_d1_q = 1'b0;
  logic signed [  ENERGY_W-1:0] energy_d1_q = '0;
  logic                         energy_sat_d1_q = 1'b0;
  logic                         energy_pileup_d1_q = 1'b0;
  logic                         expected_valid;

  always_ff @(posedge clk) begin
    started_q          <= 1'b1;
    rst_n_hist_q       <= {rst_n_hist_q[RESET_SPAN-2:0], rst_n};
    valid_hist_q       <= {valid_hist_q[LATENCY-2:0], in_valid};
    flush_hist_q       <= {flush_hist_q[LATENCY-2:0], flush};
    trap_data_d1_q     <= trap_data;
    trap_sat_d1_q      <= trap_sat;
    energy_d1_q        <= energy;
    energy_sat_d1_q    <= energy_sat;
    energy_pileup_d1_q <= energy_pileup;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // The status flags from the pins: the pins of cycle t are registered when rst_n was high in
  // t - 2 .. t, and the first such cycle after a reset and each such flush cycle capture the
  // settings. An orphan trigger or a clamped capture on the pins of t sets its flag from t + 2; a
  // status_clear on the pins of t clears from t + 2 what earlier pins set.
  localparam int SHIFT_LIMIT = SHIFT_MAX;
  logic       registered;
  logic       registered_d1;
  logic       capture_now;
  logic       clamp_now;
  logic       orphan_now;
  logic [1:0] registered_hist_q = '0;
  logic [1:0] clamp_hist_q = '0;
  logic [1:0] orphan_hist_q = '0;
  logic [1:0] clear_hist_q = '0;
  logic       config_error_d1_q = 1'b0;
  logic       trig_orphan_d1_q = 1'b0;

  assign registered = rst_n && rst_n_hist_q[0] && rst_n_hist_q[1];
  assign registered_d1 = rst_n_hist_q[0] && rst_n_hist_q[1] && rst_n_hist_q[2];
  assign capture_now = registered && (flush || !registered_d1);
  assign clamp_now = capture_now && (rise == '0 || int'(rise) > RISE_MAX ||
      int'(flat) > FLAT_MAX || int'(trap_shift) > SHIFT_LIMIT ||
      int'(energy_shift) > SHIFT_LIMIT || int'(peak_delay) > PEAK_MAX);
  assign orphan_now = registered && in_trig && !in_valid;

  always_ff @(posedge clk) begin
    registered_hist_q <= {registered_hist_q[0], registered};
    clamp_hist_q      <= {clamp_hist_q[0], clamp_now};
    orphan_hist_q     <= {orphan_hist_q[0], orphan_now};
    clear_hist_q      <= {clear_hist_q[0], status_clear};
    config_error_d1_q <= config_error;
    trig_orphan_d1_q  <= trig_orphan;
  end

  // In cycle c = t + LATENCY: in_valid of t, rst_n of t - 2 .. c, flush low in t, t + 1, t + 2.
  assign expected_valid = valid_hist_q[LATENCY-1] && (&rst_n_hist_q) && rst_n &&
      !flush_hist_q[LATENCY-1] && !flush_hist_q[LATENCY-2] && !flush_hist_q[LATENCY-3];

  always_comb begin
    a_trap_latency : assert (trap_valid == expected_valid);
    // an energy event leaves with its sample's trapezoid output
    if (energy_valid) begin
      a_energy_with_trap : assert (trap_valid);
    end
    // every output is 0 while rst_n is low and in the three cycles after (the synchronizer's two
    // edges and the first cycle out of reset, r+1)
    if (!rst_n || !(&rst_n_hist_q[2:0])) begin
      a_outputs_quiet_in_reset :
      assert (trap_data == '0 && !trap_valid && !trap_sat && !energy_valid &&
                                 energy == '0 && !energy_sat && !energy_pileup &&
                                 !config_error && !trig_orphan);
    end
    // the sticky flags, once the pins of c - 2 were registered and no reset came since
    if (registered_hist_q[1] && rst_n_hist_q[0] && rst_n) begin
      a_trig_orphan_sticky :
      assert (trig_orphan == (orphan_hist_q[1] || (!clear_hist_q[1] && trig_orphan_d1_q)));
      a_config_error_sticky :
      assert (config_error == (clamp_hist_q[1] || (!clear_hist_q[1] && config_error_d1_q)));
    end
    // outside reset the held outputs keep their values while their valid is low
    if (rst_n && !trap_valid) begin
      a_trap_holds : assert (trap_data == trap_data_d1_q && trap_sat == trap_sat_d1_q);
    end
    if (rst_n && !energy_valid) begin
      a_energy_holds :
      assert (energy == energy_d1_q && energy_sat == energy_sat_d1_q &&
                              energy_pileup == energy_pileup_d1_q);
    end
  end

endmodule
