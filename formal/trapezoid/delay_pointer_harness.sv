// delay_pointer_harness: formal harness on opah_trapezoid_delay_line. The harness counts the
// samples written since the restart (its own write pointer, modulo DEPTH, and its own fill count)
// and keeps the last DELAY_MAX values written. Every RAM write is at the pointer; every RAM read is
// at pointer + 1 - delay (mod DEPTH), delay - 1 behind the write of its clock and never at its
// address, and happens exactly when the next sample's partner is a sample and not the bypass's;
// with PARTNER set, the partner of each written sample is the value written delay samples
// earlier, or 0 while fewer than delay samples were written since the restart. The inputs are
// free but for the block's rules: delay 1 .. DELAY_MAX, changed only with a restart or before the
// first write since the reset or restart, and no write in a restart clock.
module delay_pointer_harness #(
    parameter  int DELAY_MAX = 4,
    parameter  int WIDTH     = 2,
    parameter  bit PARTNER   = 1'b1,
    // helper invariants for k-induction, read by name from the line and its flop array; abc pdr
    // needs none
    parameter  bit LEMMAS    = 1'b0,
    localparam int DEPTH     = opah_trapezoid_pkg::line_depth(DELAY_MAX),
    localparam int ADDR_W    = $clog2(DEPTH),
    localparam int DELAY_W   = opah_trapezoid_pkg::value_w(DELAY_MAX)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               line_restart,
    input logic               line_write,
    input logic [  WIDTH-1:0] line_wr_data,
    input logic [DELAY_W-1:0] line_delay
);

  // One bit above DELAY_MAX, so the count saturates at DELAY_MAX without wrapping.
  localparam int COUNT_W = DELAY_W + 1;
  localparam logic [COUNT_W-1:0] COUNT_LIMIT = COUNT_W'(DELAY_MAX);

  logic [WIDTH-1:0] line_partner;

  opah_trapezoid_delay_line #(
      .DELAY_MAX(DELAY_MAX),
      .WIDTH    (WIDTH)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .line_restart(line_restart),
      .line_write  (line_write),
      .line_wr_data(line_wr_data),
      .line_delay  (line_delay),
      .line_partner(line_partner)
  );

  // The RAM ports, read by name.
  logic              ram_wr_en;
  logic [ADDR_W-1:0] ram_wr_addr;
  logic              ram_rd_en;
  logic [ADDR_W-1:0] ram_rd_addr;

  assign ram_wr_en   = u_dut.u_ram.wr_en;
  assign ram_wr_addr = u_dut.u_ram.wr_addr;
  assign ram_rd_en   = u_dut.u_ram.rd_en;
  assign ram_rd_addr = u_dut.u_ram.rd_addr;

  // Harness state: initial values hold in the first proof step only, which is forced into reset.
  logic                            started_q = 1'b0;
  logic [   ADDR_W-1:0]            pointer_q = '0;
  logic [  COUNT_W-1:0]            count_q = '0;
  logic [  DELAY_W-1:0]            delay_d1_q = '0;
  logic [DELAY_MAX-1:0][WIDTH-1:0] history_q = '0;

  logic                            write_now;
  logic [   ADDR_W-1:0]            read_rule_addr;
  logic                            read_rule;
  logic [    WIDTH-1:0]            partner_rule;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    // The delay is 1 .. DELAY_MAX and changes only with a restart, or while nothing has been
    // written since the reset or restart (the block's capture after reset).
    assume (line_delay >= DELAY_W'(1) && line_delay <= DELAY_W'(DELAY_MAX));
    // A restart carries no sample: the block's input stage empties the slot of a flush clock.
    assume (!(line_restart && line_write));
    if (started_q && !line_restart && count_q != '0) begin
      assume (line_delay == delay_d1_q);
    end
  end

  // A sample of the sequence is written in a clock with line_write and no restart.
  assign write_now = line_write && !line_restart;

  always_ff @(posedge clk) begin
    started_q  <= 1'b1;
    delay_d1_q <= line_delay;
    if (!rst_n || line_restart) begin
      pointer_q <= '0;
      count_q   <= '0;
    end else if (line_write) begin
      pointer_q <= pointer_q + ADDR_W'(1);
      if (count_q != COUNT_LIMIT) begin
        count_q <= count_q + COUNT_W'(1);
      end
    end
    if (write_now) begin
      for (int entry = DELAY_MAX - 1; entry > 0; entry--) begin
        history_q[entry] <= history_q[entry-1];
      end
      history_q[0] <= line_wr_data;
    end
  end

  // The read of the next sample's partner, index n + 1 - delay with n = the count: from the RAM
  // only for delay >= 2 and once n + 1 >= delay.
  assign read_rule_addr = pointer_q + ADDR_W'(1) - ADDR_W'(line_delay);
  assign read_rule = write_now && (line_delay != DELAY_W'(1)) &&
      (count_q + COUNT_W'(1) >= COUNT_W'(line_delay));
  // The partner of sample n: the value written delay samples earlier, 0 while n < delay.
  assign partner_rule = (count_q >= COUNT_W'(line_delay)) ? history_q[line_delay-DELAY_W'(1)] : '0;

  // Cover points (cover tasks): the cases the proof speaks of occur.
  logic written_q = 1'b0;
  logic restarted_q = 1'b0;
  logic gap_q = 1'b0;

  always_ff @(posedge clk) begin
    if (write_now) begin
      written_q <= 1'b1;
    end
    if (line_restart && written_q) begin
      restarted_q <= 1'b1;
    end
    gap_q <= !line_write;
  end

  always_comb begin
    if (started_q && rst_n) begin
      c_partner_at_depth :
      cover (write_now && line_delay == DELAY_W'(DELAY_MAX) && count_q >= COUNT_W'(line_delay));
      c_partner_bypass : cover (write_now && line_delay == DELAY_W'(1) && count_q != '0);
      c_partner_after_gap :
      cover (write_now && line_delay != DELAY_W'(1) && gap_q && count_q >= COUNT_W'(line_delay));
      c_zero_after_restart :
      cover (write_now && restarted_q && count_q != '0 && count_q < COUNT_W'(line_delay));
      c_pointer_wraps :
      cover (write_now && pointer_q == '1 && count_q >= COUNT_W'(line_delay) &&
                               line_delay != DELAY_W'(1));
    end
  end

  always_comb begin
    if (rst_n) begin
      a_write_address : assert (ram_wr_addr == pointer_q && ram_wr_en == line_write);
    end
    if (rst_n) begin
      a_read_exact : assert (ram_rd_en == read_rule);
    end
    if (rst_n && ram_rd_en) begin
      a_delay_pointer : assert (ram_rd_addr == read_rule_addr);
      a_read_not_written : assert (!ram_wr_en || ram_rd_addr != ram_wr_addr);
    end
    if (PARTNER && rst_n && write_now) begin
      a_partner_value : assert (line_partner == partner_rule);
    end
  end

  // Helper invariants, proven with the properties, that make them 1-inductive: the line's fill
  // counter is the harness's count, the bypass register the last value written, each of the last
  // count words at its address behind the pointer, and the read data the next sample's partner.
  if (LEMMAS) begin : g_lemmas
    always_comb begin
      if (rst_n) begin
        h_fill : assert (COUNT_W'(u_dut.line_fill_q) == count_q && count_q <= COUNT_LIMIT);
        if (count_q != '0) begin
          h_bypass : assert (u_dut.line_bypass_q == history_q[0]);
        end
        // Once a sample is written, the delay of the previous clock is the line's: it changes
        // only with a restart or before the first write.
        if (count_q != '0) begin
          h_delay :
          assert (started_q && delay_d1_q >= DELAY_W'(1) && delay_d1_q <= DELAY_W'(DELAY_MAX));
        end
        if (count_q != '0 && delay_d1_q != DELAY_W'(1) && count_q >= COUNT_W'(delay_d1_q)) begin
          h_read_data : assert (u_dut.ram_line_rd_data == history_q[delay_d1_q-DELAY_W'(1)]);
        end
      end
    end

    for (genvar entry = 0; entry < DELAY_MAX; entry++) begin : g_word
      logic [ADDR_W-1:0] address;
      assign address = pointer_q - ADDR_W'(entry + 1);
      always_comb begin
        if (rst_n && COUNT_W'(entry) < count_q) begin
          h_word :
          assert (u_dut.u_ram.g_flops.u_flop_array.ram_read_words[address] == history_q[entry]);
        end
      end
    end
  end

endmodule
