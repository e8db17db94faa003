// opah_trapezoid_settings: registers the setting pins into s1 every clock and captures them,
// clamped, into the working set in the clock the first pins after reset or a flush's pins are in
// s1; a clamp sets config_error. Forms l = k + m at the capture.
module opah_trapezoid_settings #(
    parameter int DATA_W = opah_trapezoid_pkg::DATA_W_DEFAULT,
    parameter int RISE_MAX = opah_trapezoid_pkg::RISE_MAX_DEFAULT,
    parameter int FLAT_MAX = opah_trapezoid_pkg::FLAT_MAX_DEFAULT,
    parameter int DECAY_W = opah_trapezoid_pkg::DECAY_W_DEFAULT,
    parameter int DECAY_FRAC = opah_trapezoid_pkg::DECAY_FRAC_DEFAULT,
    parameter int PEAK_MAX = opah_trapezoid_pkg::PEAK_MAX_DEFAULT,
    localparam int SHIFT_MAX = opah_trapezoid_pkg::shift_max(
        DATA_W, RISE_MAX, FLAT_MAX, DECAY_W, DECAY_FRAC
    ),
    localparam int RISE_PIN_W = opah_trapezoid_pkg::pin_w(RISE_MAX),
    localparam int FLAT_PIN_W = opah_trapezoid_pkg::pin_w(FLAT_MAX),
    localparam int SHIFT_PIN_W = opah_trapezoid_pkg::pin_w(SHIFT_MAX),
    localparam int PEAK_PIN_W = opah_trapezoid_pkg::pin_w(PEAK_MAX),
    localparam int K_W = opah_trapezoid_pkg::value_w(RISE_MAX),
    localparam int L_W = opah_trapezoid_pkg::value_w(RISE_MAX + FLAT_MAX),
    localparam int SHIFT_W = opah_trapezoid_pkg::value_w(SHIFT_MAX),
    localparam int PEAK_COUNT_W = opah_trapezoid_pkg::value_w(PEAK_MAX)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    input_all_flush_s1,
    input  logic [  RISE_PIN_W-1:0] rise,
    input  logic [  FLAT_PIN_W-1:0] flat,
    input  logic [     DECAY_W-1:0] decay,
    input  logic [ SHIFT_PIN_W-1:0] trap_shift,
    input  logic [ SHIFT_PIN_W-1:0] energy_shift,
    input  logic [  PEAK_PIN_W-1:0] peak_delay,
    output logic [         K_W-1:0] settings_line1_delay,
    output logic [         L_W-1:0] settings_line2_delay,
    output logic [     DECAY_W-1:0] settings_mult_decay,
    output logic [     SHIFT_W-1:0] settings_trap_shift,
    output logic [     SHIFT_W-1:0] settings_energy_shift,
    output logic [PEAK_COUNT_W-1:0] settings_peak_delay,
    output logic                    settings_status_error_s1
);

  localparam logic [RISE_PIN_W-1:0] RISE_LIMIT = RISE_PIN_W'(RISE_MAX);
  localparam logic [FLAT_PIN_W-1:0] FLAT_LIMIT = FLAT_PIN_W'(FLAT_MAX);
  localparam logic [SHIFT_PIN_W-1:0] SHIFT_LIMIT = SHIFT_PIN_W'(SHIFT_MAX);
  localparam logic [PEAK_PIN_W-1:0] PEAK_LIMIT = PEAK_PIN_W'(PEAK_MAX);
  localparam int FLAT_W = opah_trapezoid_pkg::value_w(FLAT_MAX);
  localparam int L_SUM_W = L_W + 1;

  if (RISE_MAX < 1 || FLAT_MAX < 0 || PEAK_MAX < 0) begin : g_range_check
    $error(
        "opah_trapezoid_settings: RISE_MAX must be at least 1, FLAT_MAX and PEAK_MAX at least 0"
    );
  end

  logic                    settings_first_q;
  logic                    settings_init_s1;
  logic                    settings_capture_s1;

  logic [  RISE_PIN_W-1:0] settings_rise_pins_s1;
  logic [  FLAT_PIN_W-1:0] settings_flat_pins_s1;
  logic [     DECAY_W-1:0] settings_decay_pins_s1;
  logic [ SHIFT_PIN_W-1:0] settings_trap_shift_pins_s1;
  logic [ SHIFT_PIN_W-1:0] settings_energy_shift_pins_s1;
  logic [  PEAK_PIN_W-1:0] settings_peak_pins_s1;

  logic                    settings_rise_zero_s1;
  logic                    settings_rise_over_s1;
  logic                    settings_flat_over_s1;
  logic                    settings_trap_shift_over_s1;
  logic                    settings_energy_shift_over_s1;
  logic                    settings_peak_over_s1;

  logic [         K_W-1:0] settings_k_clamped_s1;
  logic [      FLAT_W-1:0] settings_m_clamped_s1;
  logic [     L_SUM_W-1:0] settings_l_sum_s1;
  logic [         L_W-1:0] settings_l_clamped_s1;
  logic [     SHIFT_W-1:0] settings_trap_shift_clamped_s1;
  logic [     SHIFT_W-1:0] settings_energy_shift_clamped_s1;
  logic [PEAK_COUNT_W-1:0] settings_peak_clamped_s1;

  logic [         K_W-1:0] settings_k_q;
  logic [         L_W-1:0] settings_l_q;

  // settings_first_q marks the first clock out of reset, the first whose pins are registered;
  // settings_init_s1 marks the next clock, when those pins are in s1: the reset capture.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_first_q <= 1'b1;
      settings_init_s1 <= 1'b0;
    end else begin
      settings_first_q <= 1'b0;
      settings_init_s1 <= settings_first_q;
    end
  end

  // The pins with the sample of their clock, every clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_rise_pins_s1         <= '0;
      settings_flat_pins_s1         <= '0;
      settings_decay_pins_s1        <= '0;
      settings_trap_shift_pins_s1   <= '0;
      settings_energy_shift_pins_s1 <= '0;
      settings_peak_pins_s1         <= '0;
    end else begin
      settings_rise_pins_s1         <= rise;
      settings_flat_pins_s1         <= flat;
      settings_decay_pins_s1        <= decay;
      settings_trap_shift_pins_s1   <= trap_shift;
      settings_energy_shift_pins_s1 <= energy_shift;
      settings_peak_pins_s1         <= peak_delay;
    end
  end

  assign settings_capture_s1 = settings_init_s1 | input_all_flush_s1;

  // Clamps: rise to 1 .. RISE_MAX, the others to their maximum; decay is legal at every value.
  assign settings_rise_zero_s1 = (settings_rise_pins_s1 == '0);
  assign settings_rise_over_s1 = (settings_rise_pins_s1 > RISE_LIMIT);
  assign settings_flat_over_s1 = (settings_flat_pins_s1 > FLAT_LIMIT);
  assign settings_trap_shift_over_s1 = (settings_trap_shift_pins_s1 > SHIFT_LIMIT);
  assign settings_energy_shift_over_s1 = (settings_energy_shift_pins_s1 > SHIFT_LIMIT);
  assign settings_peak_over_s1 = (settings_peak_pins_s1 > PEAK_LIMIT);

  always_comb begin
    if (settings_rise_zero_s1) begin
      settings_k_clamped_s1 = K_W'(1);
    end else if (settings_rise_over_s1) begin
      settings_k_clamped_s1 = K_W'(RISE_MAX);
    end else begin
      settings_k_clamped_s1 = settings_rise_pins_s1[K_W-1:0];
    end
  end

  assign settings_m_clamped_s1 = settings_flat_over_s1 ? FLAT_W'(FLAT_MAX) :
      settings_flat_pins_s1[FLAT_W-1:0];
  // One bit wider than l, so that both operands widen whatever the maxima; the top bit is 0 as
  // l <= RISE_MAX + FLAT_MAX.
  assign settings_l_sum_s1 = L_SUM_W'(settings_k_clamped_s1) + L_SUM_W'(settings_m_clamped_s1);
  assign settings_l_clamped_s1 = settings_l_sum_s1[L_W-1:0];

  logic unused_settings_l_top;
  assign unused_settings_l_top = settings_l_sum_s1[L_SUM_W-1];
  assign settings_trap_shift_clamped_s1 = settings_trap_shift_over_s1 ? SHIFT_W'(SHIFT_MAX) :
      settings_trap_shift_pins_s1[SHIFT_W-1:0];
  assign settings_energy_shift_clamped_s1 = settings_energy_shift_over_s1 ? SHIFT_W'(SHIFT_MAX) :
      settings_energy_shift_pins_s1[SHIFT_W-1:0];
  assign settings_peak_clamped_s1 = settings_peak_over_s1 ? PEAK_COUNT_W'(PEAK_MAX) :
      settings_peak_pins_s1[PEAK_COUNT_W-1:0];

  assign settings_status_error_s1 = settings_capture_s1 & (settings_rise_zero_s1 |
      settings_rise_over_s1 | settings_flat_over_s1 | settings_trap_shift_over_s1 |
      settings_energy_shift_over_s1 | settings_peak_over_s1);

  // The working set; between captures the pins have no effect. The reset values are legal ones,
  // though the capture after reset replaces them before any sample uses them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_k_q          <= K_W'(1);
      settings_l_q          <= L_W'(1);
      settings_mult_decay   <= '0;
      settings_trap_shift   <= '0;
      settings_energy_shift <= '0;
      settings_peak_delay   <= '0;
    end else if (settings_capture_s1) begin
      settings_k_q          <= settings_k_clamped_s1;
      settings_l_q          <= settings_l_clamped_s1;
      settings_mult_decay   <= settings_decay_pins_s1;
      settings_trap_shift   <= settings_trap_shift_clamped_s1;
      settings_energy_shift <= settings_energy_shift_clamped_s1;
      settings_peak_delay   <= settings_peak_clamped_s1;
    end
  end

  // In the capture clock the delay lines take the new delays straight away, as they write the s1
  // sample in that clock (after reset, x(0)). The units of s2 and later read the working
  // registers: in a capture clock their slots are empty (after reset) or being dropped (flush).
  assign settings_line1_delay = settings_capture_s1 ? settings_k_clamped_s1 : settings_k_q;
  assign settings_line2_delay = settings_capture_s1 ? settings_l_clamped_s1 : settings_l_q;

endmodule
