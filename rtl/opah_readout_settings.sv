// opah_readout_settings: registers the window_pre and window_post pins into s1 every clock and
// captures them, clamped to PRE_MAX and POST_MAX, in the clock the first pins after reset or a
// flush's pins are in s1; a clamp sets config_error. Holds the free-space limit the writer uses.
module opah_readout_settings #(
    parameter  int BUF_SAMPLES = opah_readout_pkg::BUF_SAMPLES_DEFAULT,
    parameter  int PRE_MAX     = opah_readout_pkg::PRE_MAX_DEFAULT,
    parameter  int POST_MAX    = opah_readout_pkg::POST_MAX_DEFAULT,
    parameter  int MAX_EVENT   = opah_readout_pkg::MAX_EVENT_DEFAULT,
    localparam int SETTING_W   = opah_readout_pkg::setting_w(MAX_EVENT),
    localparam int PRE_W       = opah_readout_pkg::value_w(PRE_MAX),
    localparam int POST_W      = opah_readout_pkg::value_w(POST_MAX),
    localparam int ADDR_W      = $clog2(BUF_SAMPLES)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 input_all_flush_s1,
    input  logic [SETTING_W-1:0] window_pre,
    input  logic [SETTING_W-1:0] window_post,
    output logic [    PRE_W-1:0] settings_all_pre,
    output logic [   POST_W-1:0] settings_all_post,
    output logic [   ADDR_W-1:0] settings_writer_space_limit,
    output logic                 settings_status_error_s1
);

  localparam logic [SETTING_W-1:0] PRE_LIMIT = SETTING_W'(PRE_MAX);
  localparam logic [SETTING_W-1:0] POST_LIMIT = SETTING_W'(POST_MAX);
  // A trigger has room when the samples in use, less one, are at most BUF_SAMPLES - 2 - POST
  // (see the writer): free space at least POST + 1.
  localparam logic [ADDR_W-1:0] SPACE_LIMIT_BASE = ADDR_W'(BUF_SAMPLES - 2);

  if (PRE_MAX >= MAX_EVENT || POST_MAX >= MAX_EVENT) begin : g_setting_range_check
    $error("opah_readout_settings: PRE_MAX and POST_MAX must be below MAX_EVENT");
  end

  logic                 settings_first_q;
  logic                 settings_init_s1;
  logic [SETTING_W-1:0] settings_pre_pins_s1;
  logic [SETTING_W-1:0] settings_post_pins_s1;
  logic [    PRE_W-1:0] settings_pre_q;
  logic [   POST_W-1:0] settings_post_q;
  logic                 settings_capture_s1;
  logic                 settings_pre_over_s1;
  logic                 settings_post_over_s1;
  logic [    PRE_W-1:0] settings_pre_clamped_s1;
  logic [   POST_W-1:0] settings_post_clamped_s1;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_pre_pins_s1  <= '0;
      settings_post_pins_s1 <= '0;
    end else begin
      settings_pre_pins_s1  <= window_pre;
      settings_post_pins_s1 <= window_post;
    end
  end

  assign settings_capture_s1 = settings_init_s1 | input_all_flush_s1;

  assign settings_pre_over_s1 = (settings_pre_pins_s1 > PRE_LIMIT);
  assign settings_post_over_s1 = (settings_post_pins_s1 > POST_LIMIT);
  assign settings_pre_clamped_s1 = settings_pre_over_s1 ? PRE_W'(PRE_MAX) :
      settings_pre_pins_s1[PRE_W-1:0];
  assign settings_post_clamped_s1 = settings_post_over_s1 ? POST_W'(POST_MAX) :
      settings_post_pins_s1[POST_W-1:0];
  assign settings_status_error_s1 = settings_capture_s1 &
      (settings_pre_over_s1 | settings_post_over_s1);

  // Between captures the pins have no effect.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_pre_q              <= '0;
      settings_post_q             <= '0;
      settings_writer_space_limit <= SPACE_LIMIT_BASE;
    end else if (settings_capture_s1) begin
      settings_pre_q              <= settings_pre_clamped_s1;
      settings_post_q             <= settings_post_clamped_s1;
      settings_writer_space_limit <= SPACE_LIMIT_BASE - ADDR_W'(settings_post_clamped_s1);
    end
  end

  // In the capture clock the new values already judge the sample in s1 (after reset, the first
  // sample). The space limit needs no such path: after reset no event is unread, so the writer
  // ignores it, and a flush clock has no sample.
  assign settings_all_pre  = settings_capture_s1 ? settings_pre_clamped_s1 : settings_pre_q;
  assign settings_all_post = settings_capture_s1 ? settings_post_clamped_s1 : settings_post_q;

endmodule
