// opah_pileup_line: the record line. One record written every clock into opah_ram_1r1w and the one
// written POST clocks earlier read back; POST = 0 would read the address being written, so a
// bypass register holding the record just written stands in for the read.
module opah_pileup_line #(
    parameter  int WINDOW_MAX  = opah_pileup_pkg::WINDOW_MAX_DEFAULT,
    localparam int WINDOW_W    = opah_pileup_pkg::value_w(WINDOW_MAX),
    localparam int LINE_DEPTH  = opah_pileup_pkg::line_depth(WINDOW_MAX),
    localparam int LINE_ADDR_W = $clog2(LINE_DEPTH)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    inspect_line_write_s2,
    input  opah_pileup_pkg::record_t                inspect_line_record_s2,
    input  logic                     [WINDOW_W-1:0] settings_all_post,
    output opah_pileup_pkg::record_t                line_decide_record_s3
);

  localparam int RECORD_W = opah_pileup_pkg::RECORD_W;
  localparam logic [LINE_ADDR_W-1:0] ADDR_ONE = LINE_ADDR_W'(1);
  localparam logic [LINE_ADDR_W-1:0] ADDR_LAST = LINE_ADDR_W'(LINE_DEPTH - 1);
  // LINE_DEPTH modulo 2^LINE_ADDR_W: zero when the depth is a power of two.
  localparam logic [LINE_ADDR_W-1:0] DEPTH_LOW = LINE_ADDR_W'(LINE_DEPTH);

  if (LINE_ADDR_W != WINDOW_W) begin : g_width_check
    $error("opah_pileup_line: the line address and POST must have the same width");
  end

  logic [LINE_ADDR_W-1:0] line_write_addr_q;
  logic [  LINE_ADDR_W:0] line_read_diff_s2;
  logic [LINE_ADDR_W-1:0] line_read_wrapped_s2;
  logic [LINE_ADDR_W-1:0] line_read_addr_s2;
  logic                   line_post_zero_s2;
  logic                   line_read_en_s2;
  logic [   RECORD_W-1:0] line_ram_data_s3;
  logic [   RECORD_W-1:0] line_bypass_q;
  logic                   line_use_bypass_q;

  // The write pointer runs modulo LINE_DEPTH, which need not be a power of two.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_write_addr_q <= '0;
    end else if (inspect_line_write_s2) begin
      line_write_addr_q <= (line_write_addr_q == ADDR_LAST) ? '0 : line_write_addr_q + ADDR_ONE;
    end
  end

  // Read address (write pointer - POST) mod LINE_DEPTH: one subtract, and LINE_DEPTH added back
  // on a borrow. POST <= WINDOW_MAX < LINE_DEPTH, so with POST >= 1 it is never the write address.
  assign line_read_diff_s2 = {1'b0, line_write_addr_q} - {1'b0, settings_all_post};
  assign line_read_wrapped_s2 = line_read_diff_s2[LINE_ADDR_W-1:0] + DEPTH_LOW;
  assign line_read_addr_s2 = line_read_diff_s2[LINE_ADDR_W] ?
      line_read_wrapped_s2 : line_read_diff_s2[LINE_ADDR_W-1:0];

  assign line_post_zero_s2 = (settings_all_post == '0);
  assign line_read_en_s2 = inspect_line_write_s2 & ~line_post_zero_s2;

  opah_ram_1r1w #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(RECORD_W)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (inspect_line_write_s2),
      .wr_addr(line_write_addr_q),
      .wr_data(inspect_line_record_s2),
      .rd_en  (line_read_en_s2),
      .rd_addr(line_read_addr_s2),
      .rd_data(line_ram_data_s3)
  );

  // The source of the read data is registered with the read, so a capture that changes POST
  // between a read and its data does not switch the source under it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_bypass_q     <= '0;
      line_use_bypass_q <= 1'b0;
    end else if (inspect_line_write_s2) begin
      line_bypass_q     <= inspect_line_record_s2;
      line_use_bypass_q <= line_post_zero_s2;
    end
  end

  assign line_decide_record_s3 = line_use_bypass_q ? line_bypass_q : line_ram_data_s3;

endmodule
