// opah_baseline_window: the averaging window, a ring of 2^A admitted samples in opah_ram_1r1w (two
// samples a word, combined before the write), and the running sum S with the baseline
// b = S 2^(A-N). The sample leaving the window is read ahead and registered before the adder.
module opah_baseline_window #(
    parameter  int DATA_W       = opah_baseline_pkg::DATA_W_DEFAULT,
    parameter  int AVG_LOG2_MAX = opah_baseline_pkg::AVG_LOG2_MAX_DEFAULT,
    localparam int S_W          = opah_baseline_pkg::s_w(DATA_W, AVG_LOG2_MAX),
    localparam int N_W          = opah_baseline_pkg::value_w(AVG_LOG2_MAX)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // A flush, or the gate's shut limit, restarts the window empty; the RAM keeps its words.
    input  logic                     input_all_flush_s1,
    input  logic                     gate_window_restart_s1,
    // 0 .. AVG_LOG2_MAX, changed only together with a restart or a reset
    input  logic        [   N_W-1:0] settings_window_avg_log2,
    input  logic                     guard_window_admit_s2,
    input  logic signed [DATA_W-1:0] guard_window_data_s2,
    output logic                     window_all_full,
    output logic signed [   S_W-1:0] window_all_sum,
    output logic signed [   S_W-1:0] window_all_baseline
);

  localparam int A = AVG_LOG2_MAX;
  localparam int RAM_DEPTH = 1 << (A - 1);
  localparam int RAM_ADDR_W = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;
  localparam int RAM_WIDTH = 2 * DATA_W;

  if (A < 1) begin : g_avg_check
    $error("opah_baseline_window: AVG_LOG2_MAX must be at least 1");
  end

  logic        [         A-1:0] window_wr_ptr_q;
  logic                         window_full_q;
  logic signed [    DATA_W-1:0] window_comb_q;
  logic signed [    DATA_W-1:0] window_hist1_q;
  logic signed [    DATA_W-1:0] window_hist2_q;
  logic                         window_rd_pending_q;
  logic        [ RAM_WIDTH-1:0] window_rd_word_q;
  logic signed [    DATA_W-1:0] window_odd_q;
  logic signed [       S_W-1:0] window_sum_q;
  logic signed [       S_W-1:0] window_baseline_q;

  logic                         window_restart_s1;
  logic                         window_admit;
  logic                         window_ptr_even;
  logic        [           A:0] window_size;
  logic        [         A-1:0] window_fill_last;
  logic        [         A-1:0] window_read_start;
  logic        [         A-1:0] window_read_offset;
  logic        [         A-1:0] window_read_index;
  logic                         window_from_ram;
  logic                         window_from_hist1;
  logic                         window_rd_en;
  logic                         window_wr_en;
  logic        [RAM_ADDR_W-1:0] window_rd_addr;
  logic        [RAM_ADDR_W-1:0] window_wr_addr;
  logic        [ RAM_WIDTH-1:0] window_wr_data;
  logic        [ RAM_WIDTH-1:0] ram_window_rd_data;
  logic signed [    DATA_W-1:0] window_leave;
  logic signed [       S_W-1:0] window_sum_next;
  logic        [       N_W-1:0] window_frac_shift;
  logic signed [       S_W-1:0] window_baseline_next;

  // A restart wins over an admission in the same clock.
  assign window_restart_s1 = input_all_flush_s1 | gate_window_restart_s1;
  assign window_admit = guard_window_admit_s2 & ~window_restart_s1;
  assign window_ptr_even = ~window_wr_ptr_q[0];

  // 2^N and the pointer values it sets; the pointer is the admission index k modulo 2^A.
  assign window_size = (A + 1)'(1) << settings_window_avg_log2;
  assign window_fill_last = A'(window_size - (A + 1)'(1));
  assign window_read_start = window_fill_last - A'(1);
  assign window_read_offset = A'(2) - A'(window_size);

  // N >= 2: the leaving sample is in the RAM; N = 0 and 1: in the history registers. Compared one
  // bit wider, as N_W is a single bit at AVG_LOG2_MAX = 1.
  assign window_from_ram = ({1'b0, settings_window_avg_log2} >= (N_W + 1)'(2));
  assign window_from_hist1 = (settings_window_avg_log2 == '0);

  // Odd admissions write their word, even ones may read: never both in one clock. An even
  // admission k reads the word of the leaving samples of k + 2 and k + 3, from the clock before
  // the window is full (k = 2^N - 2) on.
  assign window_wr_en = window_admit & window_wr_ptr_q[0];
  assign window_rd_en = window_admit & window_ptr_even & window_from_ram &
      (window_full_q | (window_wr_ptr_q == window_read_start));
  assign window_read_index = window_wr_ptr_q + window_read_offset;
  assign window_wr_data = {guard_window_data_s2, window_comb_q};

  // Reads come only at even admissions with an even offset: the index is always even.
  logic unused_window_index_bit;
  assign unused_window_index_bit = window_read_index[0];

  if (A > 1) begin : g_word_addr
    assign window_wr_addr = window_wr_ptr_q[A-1:1];
    assign window_rd_addr = window_read_index[A-1:1];
  end else begin : g_one_word
    assign window_wr_addr = '0;
    assign window_rd_addr = '0;
  end

  opah_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (window_wr_en),
      .wr_addr(window_wr_addr),
      .wr_data(window_wr_data),
      .rd_en  (window_rd_en),
      .rd_addr(window_rd_addr),
      .rd_data(ram_window_rd_data)
  );

  // The macro's read data comes after the falling edge of the clock after the read: registered
  // here, so the adder starts from a flop. The word stays until the next read's data arrives.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_rd_pending_q <= 1'b0;
    end else begin
      window_rd_pending_q <= window_rd_en;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_rd_word_q <= '0;
    end else if (window_rd_pending_q) begin
      window_rd_word_q <= ram_window_rd_data;
    end
  end

  // The leaving sample of admission k is k - 2^N, or 0 while the window is not full. For N >= 2 an
  // even k takes the low half of the read register; its odd half is kept for k + 1, since the read
  // of this clock may replace the word before then.
  always_comb begin
    if (!window_full_q) begin
      window_leave = '0;
    end else if (window_from_ram) begin
      window_leave = window_ptr_even ? window_rd_word_q[DATA_W-1:0] : window_odd_q;
    end else if (window_from_hist1) begin
      window_leave = window_hist1_q;
    end else begin
      window_leave = window_hist2_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_odd_q <= '0;
    end else if (window_admit && window_full_q && window_from_ram && window_ptr_even) begin
      window_odd_q <= window_rd_word_q[RAM_WIDTH-1:DATA_W];
    end
  end

  // The even sample waits for its odd partner; the history holds the last two admitted samples.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_comb_q  <= '0;
      window_hist1_q <= '0;
      window_hist2_q <= '0;
    end else if (window_admit) begin
      if (window_ptr_even) begin
        window_comb_q <= guard_window_data_s2;
      end
      window_hist1_q <= guard_window_data_s2;
      window_hist2_q <= window_hist1_q;
    end
  end

  // S + x - x' modulo 2^S_W: the true sum of at most 2^A samples fits S_W bits, so the word is
  // exact. b = S 2^(A-N), a left shift by a static amount.
  assign window_sum_next = window_sum_q + S_W'(guard_window_data_s2) - S_W'(window_leave);
  assign window_frac_shift = N_W'(A) - settings_window_avg_log2;
  assign window_baseline_next = window_sum_next <<< window_frac_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_wr_ptr_q   <= '0;
      window_full_q     <= 1'b0;
      window_sum_q      <= '0;
      window_baseline_q <= '0;
    end else if (window_restart_s1) begin
      window_wr_ptr_q   <= '0;
      window_full_q     <= 1'b0;
      window_sum_q      <= '0;
      window_baseline_q <= '0;
    end else if (window_admit) begin
      window_wr_ptr_q   <= window_wr_ptr_q + A'(1);
      window_full_q     <= window_full_q | (window_wr_ptr_q == window_fill_last);
      window_sum_q      <= window_sum_next;
      window_baseline_q <= window_baseline_next;
    end
  end

  assign window_all_full = window_full_q;
  assign window_all_sum = window_sum_q;
  assign window_all_baseline = window_baseline_q;

endmodule
