// opah_ram_1r1w_checker: bound to the RAM wrapper and to both of its implementations. A read never
// names the address written in the same clock; read data comes the clock after the read (checked
// against a shadow of the words written since reset) and holds until the clock after the next read.
module opah_ram_1r1w_checker #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic [ WIDTH-1:0] rd_data
);

  // The shadow needs no reset: a word counts only once its known bit is set since reset.
  logic [WIDTH-1:0] shadow_words       [DEPTH];
  logic [DEPTH-1:0] shadow_known_q;
  logic             read_expect_q;
  logic [WIDTH-1:0] read_expect_data_q;
  logic             read_prev_q;
  logic [WIDTH-1:0] read_prev_data_q;
  logic             read_armed_q;
  logic             read_in_range;

  assign read_in_range = int'(rd_addr) < int'(DEPTH);

  always_ff @(posedge clk) begin
    if (wr_en && int'(wr_addr) < int'(DEPTH)) begin
      shadow_words[wr_addr] <= wr_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_known_q     <= '0;
      read_expect_q      <= 1'b0;
      read_expect_data_q <= '0;
      read_prev_q        <= 1'b0;
      read_prev_data_q   <= '0;
      read_armed_q       <= 1'b0;
    end else begin
      if (wr_en && int'(wr_addr) < int'(DEPTH)) begin
        shadow_known_q[wr_addr] <= 1'b1;
      end
      // The word as it was before this clock's write, which must be to another address.
      read_expect_q      <= rd_en && read_in_range && shadow_known_q[rd_addr];
      read_expect_data_q <= read_in_range ? shadow_words[rd_addr] : '0;
      read_prev_q        <= rd_en;
      read_prev_data_q   <= rd_data;
      read_armed_q       <= read_armed_q | read_prev_q;
    end
  end

  a_no_same_address_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_en && rd_en && (wr_addr == rd_addr)))
  else $error("RAM checker: read of the address written in the same clock (%0d)", rd_addr);

  a_read_data_next_clock :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_expect_q |-> (rd_data == read_expect_data_q))
  else $error("RAM checker: read data %h, the word holds %h", rd_data, read_expect_data_q);

  a_read_data_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_armed_q && !read_prev_q) |-> (rd_data == read_prev_data_q))
  else $error("RAM checker: read data changed without a read in the previous clock");

  c_read_after_write :
  cover property (@(posedge clk) disable iff (!rst_n) wr_en ##1 (rd_en && rd_addr == $past(
      wr_addr
  )));

  c_read_and_write :
  cover property (@(posedge clk) disable iff (!rst_n) wr_en && rd_en);

endmodule
