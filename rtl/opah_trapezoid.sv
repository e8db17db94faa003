// opah_trapezoid: trapezoidal energy filter with pole-zero correction, the block top. Input stage
// and settings; two delay lines and the comb; the pole-zero multiply and the accumulators; the two
// output scales and the peak capture; the sticky status flags. Wiring only.
module opah_trapezoid #(
    parameter int DATA_W = opah_trapezoid_pkg::DATA_W_DEFAULT,
    parameter int RISE_MAX = opah_trapezoid_pkg::RISE_MAX_DEFAULT,
    parameter int FLAT_MAX = opah_trapezoid_pkg::FLAT_MAX_DEFAULT,
    parameter int DECAY_W = opah_trapezoid_pkg::DECAY_W_DEFAULT,
    parameter int DECAY_FRAC = opah_trapezoid_pkg::DECAY_FRAC_DEFAULT,
    parameter int ENERGY_W = opah_trapezoid_pkg::ENERGY_W_DEFAULT,
    parameter int PEAK_MAX = opah_trapezoid_pkg::PEAK_MAX_DEFAULT,
    localparam int SHIFT_MAX = opah_trapezoid_pkg::shift_max(
        DATA_W, RISE_MAX, FLAT_MAX, DECAY_W, DECAY_FRAC
    ),
    localparam int RISE_PIN_W = opah_trapezoid_pkg::pin_w(RISE_MAX),
    localparam int FLAT_PIN_W = opah_trapezoid_pkg::pin_w(FLAT_MAX),
    localparam int SHIFT_PIN_W = opah_trapezoid_pkg::pin_w(SHIFT_MAX),
    localparam int PEAK_PIN_W = opah_trapezoid_pkg::pin_w(PEAK_MAX)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // sample input, never refused
    input  logic signed [     DATA_W-1:0] in_data,
    input  logic                          in_valid,
    input  logic                          in_trig,
    // control and settings
    input  logic                          flush,
    input  logic                          status_clear,
    input  logic        [ RISE_PIN_W-1:0] rise,
    input  logic        [ FLAT_PIN_W-1:0] flat,
    input  logic        [    DECAY_W-1:0] decay,
    input  logic        [SHIFT_PIN_W-1:0] trap_shift,
    input  logic        [SHIFT_PIN_W-1:0] energy_shift,
    input  logic        [ PEAK_PIN_W-1:0] peak_delay,
    // trapezoid stream
    output logic signed [     DATA_W-1:0] trap_data,
    output logic                          trap_valid,
    output logic                          trap_sat,
    // energy events
    output logic                          energy_valid,
    output logic signed [   ENERGY_W-1:0] energy,
    output logic                          energy_sat,
    output logic                          energy_pileup,
    // status
    output logic                          config_error,
    output logic                          trig_orphan
);

  localparam int A_W = opah_trapezoid_pkg::a_w(DATA_W);
  localparam int D_W = opah_trapezoid_pkg::d_w(DATA_W);
  localparam int MD_W = opah_trapezoid_pkg::md_w(DECAY_W, DATA_W);
  localparam int S_W = opah_trapezoid_pkg::s_w(DATA_W, RISE_MAX, FLAT_MAX, DECAY_W, DECAY_FRAC);
  localparam int LINE1_DELAY_MAX = RISE_MAX;
  localparam int LINE2_DELAY_MAX = RISE_MAX + FLAT_MAX;
  localparam int K_W = opah_trapezoid_pkg::value_w(LINE1_DELAY_MAX);
  localparam int L_W = opah_trapezoid_pkg::value_w(LINE2_DELAY_MAX);
  localparam int SHIFT_W = opah_trapezoid_pkg::value_w(SHIFT_MAX);
  localparam int PEAK_COUNT_W = opah_trapezoid_pkg::value_w(PEAK_MAX);
  // Status flags in the sticky bank.
  localparam int STICKY_CONFIG = 0;
  localparam int STICKY_ORPHAN = 1;
  localparam int STICKY_W = 2;

  if ((DATA_W < 4) || (DATA_W > 24)) begin : g_data_check
    $error("opah_trapezoid: DATA_W must be 4 to 24");
  end
  if ((RISE_MAX < 1) || (FLAT_MAX < 0) || (PEAK_MAX < 0)) begin : g_range_check
    $error("opah_trapezoid: RISE_MAX must be at least 1, FLAT_MAX and PEAK_MAX at least 0");
  end
  if ((DECAY_W < 1) || (DECAY_W > 32) || (DECAY_FRAC < 0) || (DECAY_FRAC > DECAY_W))
  begin : g_decay_check
    $error("opah_trapezoid: DECAY_W must be 1 to 32 and DECAY_FRAC 0 to DECAY_W");
  end
  if (S_W > opah_trapezoid_pkg::S_W_LIMIT) begin : g_sum_check
    $error("opah_trapezoid: the parameters make S_W wider than 53 bits");
  end
  if ((ENERGY_W < 2) || (ENERGY_W > S_W - DECAY_FRAC)) begin : g_energy_check
    $error("opah_trapezoid: ENERGY_W must be 2 to S_W - DECAY_FRAC");
  end

  typedef struct packed {
    logic                     valid;
    logic                     trig;
    logic signed [DATA_W-1:0] data;
  } slot1_t;

  typedef struct packed {
    logic                  valid;
    logic                  trig;
    logic signed [D_W-1:0] data;
  } slot2_t;

  typedef struct packed {
    logic                   valid;
    logic                   trig;
    logic signed [MD_W-1:0] data;
  } slot3_t;

  logic                           reset_all_rst_n;
  slot1_t                         input_all_slot_s1;
  logic                           input_all_flush_s1;
  logic                           input_status_clear_s1;
  logic                           input_status_orphan_s1;
  logic        [         K_W-1:0] settings_line1_delay;
  logic        [         L_W-1:0] settings_line2_delay;
  logic        [     DECAY_W-1:0] settings_mult_decay;
  logic        [     SHIFT_W-1:0] settings_trap_shift;
  logic        [     SHIFT_W-1:0] settings_energy_shift;
  logic        [PEAK_COUNT_W-1:0] settings_peak_delay;
  logic                           settings_status_error_s1;
  logic        [      DATA_W-1:0] line1_comb_partner_s1;
  logic        [         A_W-1:0] line2_comb_partner_s1;
  logic                           comb_line_write_s1;
  logic signed [      DATA_W-1:0] comb_line1_data_s1;
  logic signed [         A_W-1:0] comb_line2_data_s1;
  slot2_t                         comb_all_slot_s2;
  slot3_t                         mult_all_slot_s3;
  logic signed [         S_W-1:0] accum_scale_sum_s3;
  logic                           accum_scale_load_s3;
  logic                           peak_scale_load_s3;
  logic        [    STICKY_W-1:0] status_sticky_set;
  logic        [    STICKY_W-1:0] status_sticky_flags;

  opah_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(reset_all_rst_n)
  );

  opah_trapezoid_input_stage #(
      .DATA_W (DATA_W),
      .slot1_t(slot1_t)
  ) u_input_stage (
      .clk                   (clk),
      .rst_n                 (reset_all_rst_n),
      .in_data               (in_data),
      .in_valid              (in_valid),
      .in_trig               (in_trig),
      .flush                 (flush),
      .status_clear          (status_clear),
      .input_all_slot_s1     (input_all_slot_s1),
      .input_all_flush_s1    (input_all_flush_s1),
      .input_status_clear_s1 (input_status_clear_s1),
      .input_status_orphan_s1(input_status_orphan_s1)
  );

  opah_trapezoid_settings #(
      .DATA_W    (DATA_W),
      .RISE_MAX  (RISE_MAX),
      .FLAT_MAX  (FLAT_MAX),
      .DECAY_W   (DECAY_W),
      .DECAY_FRAC(DECAY_FRAC),
      .PEAK_MAX  (PEAK_MAX)
  ) u_settings (
      .clk                     (clk),
      .rst_n                   (reset_all_rst_n),
      .input_all_flush_s1      (input_all_flush_s1),
      .rise                    (rise),
      .flat                    (flat),
      .decay                   (decay),
      .trap_shift              (trap_shift),
      .energy_shift            (energy_shift),
      .peak_delay              (peak_delay),
      .settings_line1_delay    (settings_line1_delay),
      .settings_line2_delay    (settings_line2_delay),
      .settings_mult_decay     (settings_mult_decay),
      .settings_trap_shift     (settings_trap_shift),
      .settings_energy_shift   (settings_energy_shift),
      .settings_peak_delay     (settings_peak_delay),
      .settings_status_error_s1(settings_status_error_s1)
  );

  // Line 1 delays x by k, line 2 delays a by l; both restart empty at a flush (the reset has
  // already emptied them for the capture after reset).
  opah_trapezoid_delay_line #(
      .DELAY_MAX(LINE1_DELAY_MAX),
      .WIDTH    (DATA_W)
  ) u_line1 (
      .clk         (clk),
      .rst_n       (reset_all_rst_n),
      .line_restart(input_all_flush_s1),
      .line_write  (comb_line_write_s1),
      .line_wr_data(comb_line1_data_s1),
      .line_delay  (settings_line1_delay),
      .line_partner(line1_comb_partner_s1)
  );

  opah_trapezoid_delay_line #(
      .DELAY_MAX(LINE2_DELAY_MAX),
      .WIDTH    (A_W)
  ) u_line2 (
      .clk         (clk),
      .rst_n       (reset_all_rst_n),
      .line_restart(input_all_flush_s1),
      .line_write  (comb_line_write_s1),
      .line_wr_data(comb_line2_data_s1),
      .line_delay  (settings_line2_delay),
      .line_partner(line2_comb_partner_s1)
  );

  opah_trapezoid_comb #(
      .DATA_W (DATA_W),
      .slot1_t(slot1_t),
      .slot2_t(slot2_t)
  ) u_comb (
      .clk                  (clk),
      .rst_n                (reset_all_rst_n),
      .input_comb_slot_s1   (input_all_slot_s1),
      .line1_comb_partner_s1(line1_comb_partner_s1),
      .line2_comb_partner_s1(line2_comb_partner_s1),
      .comb_line_write_s1   (comb_line_write_s1),
      .comb_line1_data_s1   (comb_line1_data_s1),
      .comb_line2_data_s1   (comb_line2_data_s1),
      .comb_all_slot_s2     (comb_all_slot_s2)
  );

  opah_trapezoid_pz_mult #(
      .DATA_W (DATA_W),
      .DECAY_W(DECAY_W),
      .slot2_t(slot2_t),
      .slot3_t(slot3_t)
  ) u_pz_mult (
      .clk                (clk),
      .rst_n              (reset_all_rst_n),
      .input_all_flush_s1 (input_all_flush_s1),
      .settings_mult_decay(settings_mult_decay),
      .comb_mult_slot_s2  (comb_all_slot_s2),
      .mult_all_slot_s3   (mult_all_slot_s3)
  );

  opah_trapezoid_accum #(
      .DATA_W    (DATA_W),
      .RISE_MAX  (RISE_MAX),
      .FLAT_MAX  (FLAT_MAX),
      .DECAY_W   (DECAY_W),
      .DECAY_FRAC(DECAY_FRAC),
      .slot2_t   (slot2_t),
      .slot3_t   (slot3_t)
  ) u_accum (
      .clk                (clk),
      .rst_n              (reset_all_rst_n),
      .input_all_flush_s1 (input_all_flush_s1),
      .comb_accum_slot_s2 (comb_all_slot_s2),
      .mult_accum_slot_s3 (mult_all_slot_s3),
      .accum_scale_sum_s3 (accum_scale_sum_s3),
      .accum_scale_load_s3(accum_scale_load_s3),
      .accum_out_valid_s4 (trap_valid)
  );

  opah_trapezoid_scale #(
      .WORD_W (S_W),
      .OUT_W  (DATA_W),
      .FRAC   (DECAY_FRAC),
      .SHIFT_W(SHIFT_W)
  ) u_trap_scale (
      .clk           (clk),
      .rst_n         (reset_all_rst_n),
      .scale_load    (accum_scale_load_s3),
      .scale_word    (accum_scale_sum_s3),
      .scale_shift   (settings_trap_shift),
      .scale_out_data(trap_data),
      .scale_out_sat (trap_sat)
  );

  opah_trapezoid_peak #(
      .PEAK_MAX(PEAK_MAX)
  ) u_peak (
      .clk                (clk),
      .rst_n              (reset_all_rst_n),
      .input_all_flush_s1 (input_all_flush_s1),
      .settings_peak_delay(settings_peak_delay),
      .mult_peak_valid_s3 (mult_all_slot_s3.valid),
      .mult_peak_trig_s3  (mult_all_slot_s3.trig),
      .peak_scale_load_s3 (peak_scale_load_s3),
      .peak_out_valid_s4  (energy_valid),
      .peak_out_pileup_s4 (energy_pileup)
  );

  opah_trapezoid_scale #(
      .WORD_W (S_W),
      .OUT_W  (ENERGY_W),
      .FRAC   (DECAY_FRAC),
      .SHIFT_W(SHIFT_W)
  ) u_energy_scale (
      .clk           (clk),
      .rst_n         (reset_all_rst_n),
      .scale_load    (peak_scale_load_s3),
      .scale_word    (accum_scale_sum_s3),
      .scale_shift   (settings_energy_shift),
      .scale_out_data(energy),
      .scale_out_sat (energy_sat)
  );

  always_comb begin
    status_sticky_set                = '0;
    status_sticky_set[STICKY_CONFIG] = settings_status_error_s1;
    status_sticky_set[STICKY_ORPHAN] = input_status_orphan_s1;
  end

  opah_sticky #(
      .WIDTH(STICKY_W)
  ) u_status_sticky (
      .clk         (clk),
      .rst_n       (reset_all_rst_n),
      .sticky_set  (status_sticky_set),
      .sticky_clear(input_status_clear_s1),
      .sticky_flags(status_sticky_flags)
  );

  assign config_error = status_sticky_flags[STICKY_CONFIG];
  assign trig_orphan  = status_sticky_flags[STICKY_ORPHAN];

endmodule
