// desc_fifo_harness: formal harness on opah_readout: the descriptor FIFO never overflows or
// underflows. No push while full, no pop while empty, none in a flush clock, the count within
// 0 .. DESC_DEPTH and equal to the harness's own count of the pushes and pops requested since the
// last reset or flush (so a request the FIFO would refuse shows), and the head the oldest.
module desc_fifo_harness #(
    parameter  int DATA_W      = 2,
    parameter  int BUF_SAMPLES = 8,
    parameter  int PRE_MAX     = 1,
    parameter  int POST_MAX    = 2,
    parameter  int MAX_EVENT   = 4,
    parameter  int DESC_DEPTH  = 2,
    parameter  int COUNT_W     = 1,
    parameter  int TIME_W      = 33,
    // the lemmas below, for k-induction; abc pdr needs none
    parameter  bit LEMMAS      = 1'b1,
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

  localparam int FIFO_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam logic [FIFO_COUNT_W-1:0] DEPTH = FIFO_COUNT_W'(DESC_DEPTH);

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

  // The FIFO's ports inside the block, read by name: the window tracker's push, the sequencer's
  // pop, the registered flush that clears it, and the FIFO's full, empty and count.
  logic                    fifo_push;
  logic                    fifo_pop;
  logic                    fifo_flush;
  logic                    fifo_full;
  logic                    fifo_empty;
  logic [FIFO_COUNT_W-1:0] fifo_count;

  assign fifo_push  = u_dut.window_fifo_push_s1;
  assign fifo_pop   = u_dut.seq_fifo_pop;
  assign fifo_flush = u_dut.input_all_flush_s1;
  assign fifo_full  = u_dut.fifo_full;
  assign fifo_empty = u_dut.fifo_empty;
  assign fifo_count = u_dut.fifo_count;

  // Reset, as the specification times it: the block's flops leave reset at the second edge with
  // rst_n high. The first step is forced into reset; the design's flops start unconstrained.
  logic started_q = 1'b0;
  logic sync_meta_q;
  logic run_q;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_q <= 1'b0;
      run_q       <= 1'b0;
    end else begin
      sync_meta_q <= 1'b1;
      run_q       <= sync_meta_q;
    end
  end

  // The descriptor as the FIFO holds it: start, length, stamp, trigger count and two flags.
  localparam int DESC_W = $clog2(
      BUF_SAMPLES
  ) + opah_readout_pkg::LEN_W + TIME_W + opah_readout_pkg::TRIG_COUNT_W + 2;
  logic [DESC_W-1:0] fifo_push_desc;
  logic [DESC_W-1:0] fifo_head_desc;

  assign fifo_push_desc = u_dut.window_fifo_desc_s1;
  assign fifo_head_desc = u_dut.fifo_head_desc;

  // The flush acts in the clock after its pin: harness's own copy from the pin.
  logic                  flush_s1_q;
  // Descriptors pushed and not popped since the last reset or flush, counted from the requests
  // (wide enough to show a count past DESC_DEPTH, or below zero as a large value).
  logic [FIFO_COUNT_W:0] requested_count_q;
  // The descriptors pushed and not popped, oldest first, as the requests say.
  logic [    DESC_W-1:0] shadow_q          [DESC_DEPTH];

  always_ff @(posedge clk or negedge run_q) begin
    if (!run_q) begin
      flush_s1_q        <= 1'b0;
      requested_count_q <= '0;
    end else begin
      flush_s1_q <= flush;
      if (flush_s1_q) begin
        requested_count_q <= '0;
      end else begin
        requested_count_q <= requested_count_q + (FIFO_COUNT_W + 1)'(fifo_push) -
            (FIFO_COUNT_W + 1)'(fifo_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    automatic logic [DESC_W-1:0] entries[DESC_DEPTH] = shadow_q;
    automatic logic [FIFO_COUNT_W:0] entry_count = requested_count_q;
    if (fifo_pop && entry_count != '0) begin
      for (int entry = 0; entry < DESC_DEPTH - 1; entry++) entries[entry] = entries[entry+1];
      entry_count = entry_count - (FIFO_COUNT_W + 1)'(1);
    end
    if (fifo_push && entry_count < (FIFO_COUNT_W + 1)'(DESC_DEPTH)) begin
      entries[entry_count[FIFO_COUNT_W-1:0]] = fifo_push_desc;
    end
    shadow_q <= entries;
  end

  always_comb begin
    if (run_q) begin
      // Never overflows: no push while the FIFO is full (a pop in the same clock does not make
      // room: the accept rule takes the count at the start of the clock).
      a_fifo_no_overflow : assert (!(fifo_push && fifo_full));
      // Never underflows: no pop while it is empty.
      a_fifo_no_underflow : assert (!(fifo_pop && fifo_empty));
      // The count stays within 0 .. DESC_DEPTH and agrees with full and empty.
      a_fifo_count_range : assert (fifo_count <= DEPTH);
      a_fifo_full_flag : assert (fifo_full == (fifo_count == DEPTH));
      a_fifo_empty_flag : assert (fifo_empty == (fifo_count == '0));
      // The count is the pushes less the pops requested since the last reset or flush.
      a_fifo_count_tracks : assert ({1'b0, fifo_count} == requested_count_q);
      // The flush the FIFO sees is the flush pin of the clock before; in its clock the FIFO's
      // descriptors are discarded, so none is pushed or popped (no header issues).
      a_fifo_flush_timing : assert (fifo_flush == flush_s1_q);
      a_fifo_no_push_in_flush : assert (!(fifo_push && fifo_flush));
      a_fifo_no_pop_in_flush : assert (!(fifo_pop && fifo_flush));
      // First in, first out: the head is the oldest descriptor pushed and not yet popped.
      if (!fifo_empty) begin
        a_fifo_head_order : assert (fifo_head_desc == shadow_q[0]);
      end
    end
  end

  // Lemmas, proven with the properties, that make them inductive for k-induction.
  // They read the block's state by name: the reset synchronizer, slot s1 (a flush clock has no
  // sample and a trigger comes with one), the open event (never with a full FIFO: it was accepted
  // with room and nothing else pushes until it closes), and each FIFO entry against the shadow.
  if (LEMMAS) begin : g_lemmas
    localparam int PTR_W = $clog2(DESC_DEPTH);

    always_comb begin
      l_sync :
      assert (sync_meta_q == u_dut.u_reset_sync.reset_sync_meta_q &&
                       run_q == u_dut.u_reset_sync.rst_sync_n);
      if (run_q) begin
        l_slot :
        assert (!(flush_s1_q && u_dut.u_input_stage.in_input_valid_s1) &&
                         (!u_dut.u_input_stage.in_input_trig_s1 ||
                          u_dut.u_input_stage.in_input_valid_s1));
        l_open : assert (!(u_dut.u_window.window_open_q && fifo_full));
        l_count : assert (requested_count_q <= (FIFO_COUNT_W + 1)'(DESC_DEPTH));
      end
    end

    for (genvar entry = 0; entry < DESC_DEPTH; entry++) begin : g_entry
      // the design's array slot that holds this entry
      logic [PTR_W-1:0] slot;
      assign slot = u_dut.u_desc_fifo.read_ptr_q[PTR_W-1:0] + PTR_W'(entry);

      always_comb begin
        if (run_q && (FIFO_COUNT_W + 1)'(entry) < requested_count_q) begin
          l_entry : assert (DESC_W'(u_dut.u_desc_fifo.entries_q[slot]) == shadow_q[entry]);
        end
      end
    end
  end

endmodule
