// opah_trapezoid_delay_line: one circular buffer on opah_ram_1r1w. For the sample being written it
// gives its partner, the value written line_delay samples earlier, or 0 while fewer samples than
// that were written since the restart. The partner of the next sample is read ahead, in the clock
// that writes the current one; a delay of 1 is served by the bypass register.
module opah_trapezoid_delay_line #(
    parameter  int DELAY_MAX = opah_trapezoid_pkg::RISE_MAX_DEFAULT,
    parameter  int WIDTH     = opah_trapezoid_pkg::DATA_W_DEFAULT,
    localparam int DEPTH     = opah_trapezoid_pkg::line_depth(DELAY_MAX),
    localparam int ADDR_W    = $clog2(DEPTH),
    localparam int DELAY_W   = opah_trapezoid_pkg::value_w(DELAY_MAX)
) (
    input  logic               clk,
    input  logic               rst_n,
    // Empties the line: write pointer and fill counter to 0; the RAM keeps its words.
    input  logic               line_restart,
    input  logic               line_write,
    input  logic [  WIDTH-1:0] line_wr_data,
    // 1 .. DELAY_MAX, changed only together with line_restart.
    input  logic [DELAY_W-1:0] line_delay,
    output logic [  WIDTH-1:0] line_partner
);

  localparam logic [DELAY_W-1:0] FILL_LIMIT = DELAY_W'(DELAY_MAX);

  if (DELAY_MAX < 1) begin : g_delay_check
    $error("opah_trapezoid_delay_line: DELAY_MAX must be at least 1");
  end

  logic [ ADDR_W-1:0] line_wr_addr_q;
  logic [DELAY_W-1:0] line_fill_q;
  logic [  WIDTH-1:0] line_bypass_q;
  logic [ ADDR_W-1:0] line_rd_addr;
  logic               line_rd_en;
  logic [  WIDTH-1:0] ram_line_rd_data;
  logic               line_delay_one;
  logic               line_partner_real;
  logic               line_next_partner_real;

  assign line_delay_one = (line_delay == DELAY_W'(1));
  // Sample n's partner is a sample of this sequence once n >= delay; the fill counter is n,
  // saturated at the largest delay.
  assign line_partner_real = (line_fill_q >= line_delay);
  // The next sample's partner, index n + 1 - delay, is a sample once n + 1 >= delay.
  assign line_next_partner_real = (line_fill_q >= line_delay - DELAY_W'(1));

  // Read ahead only when the RAM holds the next partner: never for a delay of 1 (the bypass
  // register has it, and the RAM address would be the one written in this clock), never while
  // the partner would still be 0.
  assign line_rd_en = line_write & ~line_delay_one & line_next_partner_real;
  // Delay - 1 behind the write of this clock: exactly the delay behind the pointer after the edge.
  assign line_rd_addr = line_wr_addr_q + ADDR_W'(1) - line_delay[ADDR_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_wr_addr_q <= '0;
      line_fill_q    <= '0;
    end else if (line_restart) begin
      line_wr_addr_q <= '0;
      line_fill_q    <= '0;
    end else if (line_write) begin
      line_wr_addr_q <= line_wr_addr_q + ADDR_W'(1);
      if (line_fill_q != FILL_LIMIT) begin
        line_fill_q <= line_fill_q + DELAY_W'(1);
      end
    end
  end

  // Takes every written value: with a delay of 1 it is the next sample's partner.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_bypass_q <= '0;
    end else if (line_write) begin
      line_bypass_q <= line_wr_data;
    end
  end

  opah_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (line_write),
      .wr_addr(line_wr_addr_q),
      .wr_data(line_wr_data),
      .rd_en  (line_rd_en),
      .rd_addr(line_rd_addr),
      .rd_data(ram_line_rd_data)
  );

  // The RAM's read data holds from the read until the next one, so through any gap.
  always_comb begin
    if (!line_partner_real) begin
      line_partner = '0;
    end else if (line_delay_one) begin
      line_partner = line_bypass_q;
    end else begin
      line_partner = ram_line_rd_data;
    end
  end

endmodule
