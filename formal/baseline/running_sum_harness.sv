// running_sum_harness: formal harness on opah_baseline_window. With its own copy of the last 2^A
// samples admitted since the restart (a flush or the gate's shut limit) and their count K: in every
// clock S is the plain sum of the last min(K, 2^N), b = S 2^(A-N), full = K >= 2^N; the RAM never
// reads the address it writes. Inputs free but for the block's rule: N in 0 .. A, changed only in
// the clock after a restart or while nothing has been admitted since the reset or restart.
module running_sum_harness #(
    parameter  int DATA_W       = 8,
    parameter  int AVG_LOG2_MAX = 3,
    // helper invariants for k-induction, read by name from the window and its flop array; abc pdr
    // needs none
    parameter  bit LEMMAS       = 1'b0,
    localparam int S_W          = opah_baseline_pkg::s_w(DATA_W, AVG_LOG2_MAX),
    localparam int N_W          = opah_baseline_pkg::value_w(AVG_LOG2_MAX)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     input_all_flush_s1,
    input logic                     gate_window_restart_s1,
    input logic        [   N_W-1:0] settings_window_avg_log2,
    input logic                     guard_window_admit_s2,
    input logic signed [DATA_W-1:0] guard_window_data_s2
);

  localparam int A = AVG_LOG2_MAX;
  localparam int RING = 1 << A;
  localparam int COUNT_W = A + 1;
  // wide enough for any sum of up to 2^A samples and its shift, with a guard bit
  localparam int WIDE_W = S_W + 2;

  logic                  window_all_full;
  logic signed [S_W-1:0] window_all_sum;
  logic signed [S_W-1:0] window_all_baseline;

  opah_baseline_window #(
      .DATA_W      (DATA_W),
      .AVG_LOG2_MAX(AVG_LOG2_MAX)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .input_all_flush_s1      (input_all_flush_s1),
      .gate_window_restart_s1  (gate_window_restart_s1),
      .settings_window_avg_log2(settings_window_avg_log2),
      .guard_window_admit_s2   (guard_window_admit_s2),
      .guard_window_data_s2    (guard_window_data_s2),
      .window_all_full         (window_all_full),
      .window_all_sum          (window_all_sum),
      .window_all_baseline     (window_all_baseline)
  );

  // The RAM's ports, read by name.
  logic ram_wr_en;
  logic ram_rd_en;
  logic ram_same_address;
  assign ram_wr_en = u_dut.u_ram.wr_en;
  assign ram_rd_en = u_dut.u_ram.rd_en;
  assign ram_same_address = (u_dut.u_ram.wr_addr == u_dut.u_ram.rd_addr);

  // Harness state. Initial values hold in the first proof step only, which is forced into reset.
  logic                           started_q = 1'b0;
  logic [COUNT_W-1:0]             count_q = '0;
  // the ring index of the next admission, k mod 2^A
  logic [      A-1:0]             pointer_q = '0;
  logic [    N_W-1:0]             avg_d1_q = '0;
  logic                           restart_d1_q = 1'b0;
  logic [   RING-1:0][DATA_W-1:0] history_q = '0;
  logic                           restart_now;
  logic                           admit_now;

  // Either input restarts the window; an admission: a valid admitted decision slot with no
  // restart acting.
  assign restart_now = input_all_flush_s1 || gate_window_restart_s1;
  assign admit_now   = guard_window_admit_s2 && !restart_now;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume (int'(settings_window_avg_log2) <= A);
    if (started_q && !restart_d1_q && count_q != '0) begin
      assume (settings_window_avg_log2 == avg_d1_q);
    end
  end

  always_ff @(posedge clk) begin
    started_q    <= 1'b1;
    avg_d1_q     <= settings_window_avg_log2;
    restart_d1_q <= restart_now;
    if (!rst_n || restart_now) begin
      count_q   <= '0;
      pointer_q <= '0;
    end else if (admit_now) begin
      pointer_q <= pointer_q + A'(1);
      if (count_q != COUNT_W'(RING)) begin
        count_q <= count_q + COUNT_W'(1);
      end
    end
    if (rst_n && admit_now) begin
      for (int entry = RING - 1; entry > 0; entry--) begin
        history_q[entry] <= history_q[entry-1];
      end
      history_q[0] <= guard_window_data_s2;
    end
  end

  // The plain sum over the window: the last min(K, 2^N) admitted samples.
  logic signed [WIDE_W-1:0] window_size;
  logic signed [WIDE_W-1:0] plain_sum;
  logic signed [WIDE_W-1:0] plain_baseline;
  logic                     plain_full;

  assign window_size = WIDE_W'(1) <<< settings_window_avg_log2;

  always_comb begin
    plain_sum = '0;
    for (int entry = 0; entry < RING; entry++) begin
      if (WIDE_W'(entry) < WIDE_W'(count_q) && WIDE_W'(entry) < window_size) begin
        plain_sum = plain_sum + WIDE_W'($signed(history_q[entry]));
      end
    end
  end

  assign plain_baseline = plain_sum <<< (A - int'(settings_window_avg_log2));
  assign plain_full = WIDE_W'(count_q) >= window_size;

  always_comb begin
    if (rst_n) begin
      a_sum_exact : assert (WIDE_W'(window_all_sum) == plain_sum);
      a_baseline_exact : assert (WIDE_W'(window_all_baseline) == plain_baseline);
      a_full_exact : assert (window_all_full == plain_full);
      a_read_not_written : assert (!(ram_wr_en && ram_rd_en && ram_same_address));
    end
  end

  // Helper invariants, proven with the properties, that make them inductive: the window's pointer
  // is the harness's, the history and combining registers hold the last admitted samples, every
  // complete word of the ring holds its two samples, and (N >= 2) the read data, the read register
  // and the odd register hold the leaving samples of the next admissions.
  if (LEMMAS) begin : g_lemmas
    localparam int RAM_WIDTH = 2 * DATA_W;
    localparam int WORD_ADDR_W = (A > 1) ? A - 1 : 1;
    logic        [        A-1:0] window_pointer;
    logic                        window_full_flag;
    logic signed [   DATA_W-1:0] window_hist1;
    logic signed [   DATA_W-1:0] window_hist2;
    logic signed [   DATA_W-1:0] window_comb;
    logic signed [   DATA_W-1:0] window_odd;
    logic                        window_pending;
    logic        [RAM_WIDTH-1:0] window_read_word;
    logic        [RAM_WIDTH-1:0] ram_read_data;
    logic                        from_ram;
    int                          size;
    assign window_pointer   = u_dut.window_wr_ptr_q;
    assign window_full_flag = u_dut.window_full_q;
    assign window_hist1     = u_dut.window_hist1_q;
    assign window_hist2     = u_dut.window_hist2_q;
    assign window_comb      = u_dut.window_comb_q;
    assign window_odd       = u_dut.window_odd_q;
    assign window_pending   = u_dut.window_rd_pending_q;
    assign window_read_word = u_dut.window_rd_word_q;
    assign ram_read_data    = u_dut.u_ram.rd_data;
    assign from_ram         = int'(settings_window_avg_log2) >= 2;
    assign size             = 1 << settings_window_avg_log2;

    always_comb begin
      if (rst_n) begin
        h_count : assert (count_q <= COUNT_W'(RING));
        h_count_pointer : assert (count_q == COUNT_W'(RING) || pointer_q == A'(count_q));
        h_pointer : assert (window_pointer == pointer_q);
        if (count_q != '0) begin
          h_n_held : assert (started_q && int'(avg_d1_q) <= A);
          h_hist1 : assert (window_hist1 == history_q[0]);
        end
        if (int'(count_q) >= 2) begin
          h_hist2 : assert (window_hist2 == history_q[1]);
        end
        if (pointer_q[0]) begin
          h_comb : assert (count_q != '0 && window_comb == history_q[0]);
        end
        if (from_ram && window_pending) begin
          h_pending_odd : assert (pointer_q[0]);
        end
        if (from_ram && pointer_q[0] && int'(count_q) >= size - 1) begin
          if (window_pending) begin
            h_read_data : assert (ram_read_data == {history_q[size-3], history_q[size-2]});
          end else begin
            h_read_word_odd : assert (window_read_word == {history_q[size-3], history_q[size-2]});
          end
        end
        if (from_ram && !pointer_q[0] && int'(count_q) >= size) begin
          h_read_word_even :
          assert (!window_pending && window_read_word == {history_q[size-2], history_q[size-1]});
        end
        if (from_ram && pointer_q[0] && int'(count_q) >= size) begin
          h_odd : assert (window_odd == history_q[size-1]);
        end
      end
    end

    for (genvar entry = 0; entry < RING; entry++) begin : g_entry
      logic [          A-1:0] ring_index;
      logic [WORD_ADDR_W-1:0] word_address;
      logic [  RAM_WIDTH-1:0] word;
      assign ring_index = pointer_q - A'(entry + 1);
      if (A > 1) begin : g_address
        assign word_address = ring_index[A-1:1];
      end else begin : g_one_word
        assign word_address = '0;
      end
      assign word = u_dut.u_ram.g_flops.u_flop_array.ram_read_words[word_address];
      always_comb begin
        // a sample is in the RAM once the odd sample of its word is admitted
        if (rst_n && COUNT_W'(entry) < count_q && (ring_index[0] || entry >= 1)) begin
          h_word :
          assert ((ring_index[0] ? word[RAM_WIDTH-1:DATA_W] : word[DATA_W-1:0]) ==
                          history_q[entry]);
        end
      end
    end
  end

endmodule
