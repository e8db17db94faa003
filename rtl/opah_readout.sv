// opah_readout: zero-suppressing readout buffer, the block top. Input stage, settings, ring writer
// and window tracker on the write side; descriptor FIFO and sequencer on the read side; the ring
// RAM between them. Wiring only.
module opah_readout #(
    parameter  int DATA_W      = opah_readout_pkg::DATA_W_DEFAULT,
    parameter  int BUF_SAMPLES = opah_readout_pkg::BUF_SAMPLES_DEFAULT,
    parameter  int PRE_MAX     = opah_readout_pkg::PRE_MAX_DEFAULT,
    parameter  int POST_MAX    = opah_readout_pkg::POST_MAX_DEFAULT,
    parameter  int MAX_EVENT   = opah_readout_pkg::MAX_EVENT_DEFAULT,
    parameter  int DESC_DEPTH  = opah_readout_pkg::DESC_DEPTH_DEFAULT,
    parameter  int COUNT_W     = opah_readout_pkg::COUNT_W_DEFAULT,
    parameter  int TIME_W      = opah_readout_pkg::TIME_W_DEFAULT,
    localparam int SETTING_W   = opah_readout_pkg::setting_w(MAX_EVENT)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // sample input, never refused
    input  logic signed [   DATA_W-1:0] in_data,
    input  logic                        in_valid,
    input  logic                        in_trig,
    // control and settings
    input  logic                        flush,
    input  logic                        status_clear,
    input  logic                        time_clear,
    input  logic        [SETTING_W-1:0] window_pre,
    input  logic        [SETTING_W-1:0] window_post,
    // event stream
    output logic        [         31:0] out_data,
    output logic                        out_valid,
    input  logic                        out_ready,
    output logic                        out_last,
    // status
    output logic                        overflow,
    output logic                        config_error,
    output logic                        trig_orphan,
    output logic        [  COUNT_W-1:0] events_stored,
    output logic        [  COUNT_W-1:0] events_dropped
);

  localparam int ADDR_W = $clog2(BUF_SAMPLES);
  localparam int WORD_ADDR_W = ADDR_W - 1;
  localparam int RAM_DEPTH = BUF_SAMPLES / 2;
  localparam int RAM_WIDTH = 2 * DATA_W;
  localparam int PRE_W = opah_readout_pkg::value_w(PRE_MAX);
  localparam int POST_W = opah_readout_pkg::value_w(POST_MAX);
  localparam int LEN_W = opah_readout_pkg::LEN_W;
  localparam int TRIG_W = opah_readout_pkg::TRIG_COUNT_W;
  localparam int FIFO_COUNT_W = $clog2(DESC_DEPTH + 1);
  // Status flags in the sticky bank.
  localparam int STICKY_OVERFLOW = 0;
  localparam int STICKY_CONFIG = 1;
  localparam int STICKY_ORPHAN = 2;
  localparam int STICKY_W = 3;

  if ((DATA_W < 2) || (DATA_W > opah_readout_pkg::HALF_W)) begin : g_data_check
    $error("opah_readout: DATA_W must be 2 to 16");
  end
  if ((TIME_W <= opah_readout_pkg::STREAM_W) || (TIME_W > 2 * opah_readout_pkg::STREAM_W))
  begin : g_time_check
    $error("opah_readout: TIME_W must be 33 to 64");
  end
  if ((DESC_DEPTH < 2) || ((DESC_DEPTH & (DESC_DEPTH - 1)) != 0)) begin : g_depth_check
    $error("opah_readout: DESC_DEPTH must be a power of two, at least 2");
  end

  typedef struct packed {
    logic [ADDR_W-1:0] start;
    logic [LEN_W-1:0]  length;
    logic [TIME_W-1:0] stamp;
    logic [TRIG_W-1:0] trig_count;
    logic              truncated;
    logic              short_history;
  } desc_t;

  typedef struct packed {
    logic                     valid;
    logic                     trig;
    logic signed [DATA_W-1:0] data;
    logic [TIME_W-1:0]        stamp;
  } slot_t;

  logic                           reset_all_rst_n;
  logic        [      TIME_W-1:0] time_input_stamp_s0;
  slot_t                          input_all_slot_s1;
  logic                           input_all_flush_s1;
  logic                           input_status_clear_s1;
  logic                           input_status_orphan_s1;
  logic        [       PRE_W-1:0] settings_all_pre;
  logic        [      POST_W-1:0] settings_all_post;
  logic        [      ADDR_W-1:0] settings_writer_space_limit;
  logic                           settings_status_error_s1;
  logic                           writer_ram_wr_en;
  logic        [ WORD_ADDR_W-1:0] writer_ram_wr_addr;
  logic        [   RAM_WIDTH-1:0] writer_ram_wr_data;
  logic        [      ADDR_W-1:0] writer_seq_wr_ptr;
  logic signed [      DATA_W-1:0] writer_seq_comb_data;
  logic                           writer_window_write_s1;
  logic                           writer_window_space_ok_s1;
  logic                           writer_window_fills_ring_s1;
  logic        [      ADDR_W-1:0] writer_window_pre_start;
  logic        [       PRE_W-1:0] writer_window_pre_len;
  logic                           window_fifo_push_s1;
  desc_t                          window_fifo_desc_s1;
  logic                           window_status_drop_s1;
  desc_t                          fifo_head_desc;
  logic                           fifo_empty;
  logic                           fifo_full;
  logic        [FIFO_COUNT_W-1:0] fifo_count;
  logic                           seq_fifo_pop;
  logic                           seq_ram_rd_en;
  logic        [ WORD_ADDR_W-1:0] seq_ram_rd_addr;
  logic        [   RAM_WIDTH-1:0] ram_seq_rd_data;
  logic                           seq_writer_protect_valid;
  logic        [      ADDR_W-1:0] seq_writer_protect_start;
  logic        [    STICKY_W-1:0] status_sticky_set;
  logic        [    STICKY_W-1:0] status_sticky_flags;

  opah_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(reset_all_rst_n)
  );

  opah_timebase #(
      .TIME_W(TIME_W)
  ) u_timebase (
      .clk       (clk),
      .rst_n     (reset_all_rst_n),
      .time_clear(time_clear),
      .time_now  (time_input_stamp_s0)
  );

  opah_readout_input_stage #(
      .DATA_W(DATA_W),
      .TIME_W(TIME_W),
      .slot_t(slot_t)
  ) u_input_stage (
      .clk                   (clk),
      .rst_n                 (reset_all_rst_n),
      .in_data               (in_data),
      .in_valid              (in_valid),
      .in_trig               (in_trig),
      .flush                 (flush),
      .status_clear          (status_clear),
      .time_input_stamp_s0   (time_input_stamp_s0),
      .input_all_slot_s1     (input_all_slot_s1),
      .input_all_flush_s1    (input_all_flush_s1),
      .input_status_clear_s1 (input_status_clear_s1),
      .input_status_orphan_s1(input_status_orphan_s1)
  );

  opah_readout_settings #(
      .BUF_SAMPLES(BUF_SAMPLES),
      .PRE_MAX    (PRE_MAX),
      .POST_MAX   (POST_MAX),
      .MAX_EVENT  (MAX_EVENT)
  ) u_settings (
      .clk                        (clk),
      .rst_n                      (reset_all_rst_n),
      .input_all_flush_s1         (input_all_flush_s1),
      .window_pre                 (window_pre),
      .window_post                (window_post),
      .settings_all_pre           (settings_all_pre),
      .settings_all_post          (settings_all_post),
      .settings_writer_space_limit(settings_writer_space_limit),
      .settings_status_error_s1   (settings_status_error_s1)
  );

  opah_readout_writer #(
      .DATA_W     (DATA_W),
      .BUF_SAMPLES(BUF_SAMPLES),
      .PRE_MAX    (PRE_MAX),
      .slot_t     (slot_t)
  ) u_writer (
      .clk                        (clk),
      .rst_n                      (reset_all_rst_n),
      .input_all_slot_s1          (input_all_slot_s1),
      .input_all_flush_s1         (input_all_flush_s1),
      .settings_all_pre           (settings_all_pre),
      .settings_writer_space_limit(settings_writer_space_limit),
      .seq_writer_protect_valid   (seq_writer_protect_valid),
      .seq_writer_protect_start   (seq_writer_protect_start),
      .fifo_empty                 (fifo_empty),
      .fifo_writer_head_start     (fifo_head_desc.start),
      .writer_ram_wr_en           (writer_ram_wr_en),
      .writer_ram_wr_addr         (writer_ram_wr_addr),
      .writer_ram_wr_data         (writer_ram_wr_data),
      .writer_seq_wr_ptr          (writer_seq_wr_ptr),
      .writer_seq_comb_data       (writer_seq_comb_data),
      .writer_window_write_s1     (writer_window_write_s1),
      .writer_window_space_ok_s1  (writer_window_space_ok_s1),
      .writer_window_fills_ring_s1(writer_window_fills_ring_s1),
      .writer_window_pre_start    (writer_window_pre_start),
      .writer_window_pre_len      (writer_window_pre_len)
  );

  opah_readout_window #(
      .BUF_SAMPLES(BUF_SAMPLES),
      .PRE_MAX    (PRE_MAX),
      .POST_MAX   (POST_MAX),
      .MAX_EVENT  (MAX_EVENT),
      .TIME_W     (TIME_W),
      .slot_t     (slot_t),
      .desc_t     (desc_t)
  ) u_window (
      .clk                        (clk),
      .rst_n                      (reset_all_rst_n),
      .input_all_slot_s1          (input_all_slot_s1),
      .input_all_flush_s1         (input_all_flush_s1),
      .settings_all_pre           (settings_all_pre),
      .settings_all_post          (settings_all_post),
      .writer_window_write_s1     (writer_window_write_s1),
      .writer_window_space_ok_s1  (writer_window_space_ok_s1),
      .writer_window_fills_ring_s1(writer_window_fills_ring_s1),
      .writer_window_pre_start    (writer_window_pre_start),
      .writer_window_pre_len      (writer_window_pre_len),
      .fifo_full                  (fifo_full),
      .window_fifo_push_s1        (window_fifo_push_s1),
      .window_fifo_desc_s1        (window_fifo_desc_s1),
      .window_status_drop_s1      (window_status_drop_s1)
  );

  opah_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_ring_ram (
      .clk    (clk),
      .rst_n  (reset_all_rst_n),
      .wr_en  (writer_ram_wr_en),
      .wr_addr(writer_ram_wr_addr),
      .wr_data(writer_ram_wr_data),
      .rd_en  (seq_ram_rd_en),
      .rd_addr(seq_ram_rd_addr),
      .rd_data(ram_seq_rd_data)
  );

  opah_readout_desc_fifo #(
      .DESC_DEPTH(DESC_DEPTH),
      .desc_t    (desc_t)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (reset_all_rst_n),
      .flush    (input_all_flush_s1),
      .push     (window_fifo_push_s1),
      .push_desc(window_fifo_desc_s1),
      .pop      (seq_fifo_pop),
      .head_desc(fifo_head_desc),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count)
  );

  opah_readout_sequencer #(
      .DATA_W     (DATA_W),
      .BUF_SAMPLES(BUF_SAMPLES),
      .TIME_W     (TIME_W),
      .desc_t     (desc_t)
  ) u_sequencer (
      .clk                     (clk),
      .rst_n                   (reset_all_rst_n),
      .input_seq_flush_s1      (input_all_flush_s1),
      .fifo_empty              (fifo_empty),
      .fifo_head_desc          (fifo_head_desc),
      .seq_fifo_pop            (seq_fifo_pop),
      .writer_seq_wr_ptr       (writer_seq_wr_ptr),
      .writer_seq_comb_data    (writer_seq_comb_data),
      .seq_ram_rd_en           (seq_ram_rd_en),
      .seq_ram_rd_addr         (seq_ram_rd_addr),
      .ram_seq_rd_data         (ram_seq_rd_data),
      .seq_writer_protect_valid(seq_writer_protect_valid),
      .seq_writer_protect_start(seq_writer_protect_start),
      .out_data                (out_data),
      .out_valid               (out_valid),
      .out_last                (out_last),
      .out_ready               (out_ready)
  );

  opah_sat_counter #(
      .WIDTH(COUNT_W)
  ) u_stored_counter (
      .clk        (clk),
      .rst_n      (reset_all_rst_n),
      .count_clear(input_status_clear_s1),
      .count_incr (window_fifo_push_s1),
      .count_value(events_stored)
  );

  opah_sat_counter #(
      .WIDTH(COUNT_W)
  ) u_dropped_counter (
      .clk        (clk),
      .rst_n      (reset_all_rst_n),
      .count_clear(input_status_clear_s1),
      .count_incr (window_status_drop_s1),
      .count_value(events_dropped)
  );

  always_comb begin
    status_sticky_set                  = '0;
    status_sticky_set[STICKY_OVERFLOW] = window_status_drop_s1;
    status_sticky_set[STICKY_CONFIG]   = settings_status_error_s1;
    status_sticky_set[STICKY_ORPHAN]   = input_status_orphan_s1;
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

  // The FIFO's fill level leaves only for the bound checkers.
  logic unused_fifo_count;
  assign unused_fifo_count = ^fifo_count;

  assign overflow = status_sticky_flags[STICKY_OVERFLOW];
  assign config_error = status_sticky_flags[STICKY_CONFIG];
  assign trig_orphan = status_sticky_flags[STICKY_ORPHAN];

endmodule
