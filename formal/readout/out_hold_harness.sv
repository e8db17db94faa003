// out_hold_harness: formal harness on opah_readout, pins only: out_valid, out_data and out_last
// hold until the word is taken; while out_valid is low, out_data and out_last keep the last word
// taken; every stream pin is 0 from a low rst_n until the first cycle after the reset
// synchronizer's release.
module out_hold_harness #(
    parameter  int DATA_W      = 2,
    parameter  int BUF_SAMPLES = 8,
    parameter  int PRE_MAX     = 1,
    parameter  int POST_MAX    = 2,
    parameter  int MAX_EVENT   = 4,
    parameter  int DESC_DEPTH  = 2,
    parameter  int COUNT_W     = 1,
    parameter  int TIME_W      = 33,
    localparam int SETTING_W   = opah_readout_pkg::setting_w(MAX_EVENT)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic signed [   DATA_W-1:0] in_data,
    input logic                        in_valid,
    input logic                        in_trig,
    input logic                        flush,
    input logic                        status_clear,
    input logic                        time_clear,
    input logic        [SETTING_W-1:0] window_pre,
    input logic        [SETTING_W-1:0] window_post,
    input logic                        out_ready
);

  logic [       31:0] out_data;
  logic               out_valid;
  logic               out_last;
  logic               overflow;
  logic               config_error;
  logic               trig_orphan;
  logic [COUNT_W-1:0] events_stored;
  logic [COUNT_W-1:0] events_dropped;

  opah_readout #(
      .DATA_W     (DATA_W),
      .BUF_SAMPLES(BUF_SAMPLES),
      .PRE_MAX    (PRE_MAX),
      .POST_MAX   (POST_MAX),
      .MAX_EVENT  (MAX_EVENT),
      .DESC_DEPTH (DESC_DEPTH),
      .COUNT_W    (COUNT_W),
      .TIME_W     (TIME_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_data       (in_data),
      .in_valid      (in_valid),
      .in_trig       (in_trig),
      .flush         (flush),
      .status_clear  (status_clear),
      .time_clear    (time_clear),
      .window_pre    (window_pre),
      .window_post   (window_post),
      .out_data      (out_data),
      .out_valid     (out_valid),
      .out_ready     (out_ready),
      .out_last      (out_last),
      .overflow      (overflow),
      .config_error  (config_error),
      .trig_orphan   (trig_orphan),
      .events_stored (events_stored),
      .events_dropped(events_dropped)
  );

  // History registers, one clock back. Their initial values hold in the first step only, which
  // is forced into reset; the design's flops start unconstrained.
  logic        started_q = 1'b0;
  logic        sync_meta_q = 1'b0;
  logic        run_q = 1'b0;
  logic        run_d1_q = 1'b0;
  logic        stalled_d1_q = 1'b0;
  logic [31:0] out_data_d1_q = '0;
  logic        out_last_d1_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q     <= 1'b1;
    // the reset synchronizer's release, two edges after rst_n is high
    sync_meta_q   <= rst_n;
    run_q         <= rst_n && sync_meta_q;
    run_d1_q      <= rst_n && run_q;
    stalled_d1_q  <= out_valid && !out_ready;
    out_data_d1_q <= out_data;
    out_last_d1_q <= out_last;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    // Only a reset takes a word away before it is taken: with rst_n high, a word on the pins
    // that was not taken at the last edge is still there, unchanged.
    if (rst_n && stalled_d1_q) begin
      a_out_hold_until_taken : assert (out_valid);
      a_out_data_hold : assert (out_data == out_data_d1_q);
      a_out_last_hold : assert (out_last == out_last_d1_q);
    end
    // While out_valid is low the data and last pins keep the last word taken (0 after reset).
    if (rst_n && !out_valid) begin
      a_out_data_idle : assert (out_data == out_data_d1_q);
      a_out_last_idle : assert (out_last == out_last_d1_q);
    end
    // Reset clears the stream pins at once; they stay 0 until the synchronizer releases and in
    // the first cycle after the release.
    if (!(rst_n && run_q && run_d1_q)) begin
      a_out_quiet_in_reset : assert (!out_valid && out_data == '0 && !out_last);
    end
  end

endmodule
