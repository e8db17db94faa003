// opah_ram_sky130_tiles: macro implementation of opah_ram_1r1w, a grid of the kit's
// sram_1rw1r_32_256_8_sky130 (32 bits x 256 words): columns for the width, rows for the depth.
// Port 0 of every tile only writes, port 1 only reads. Address and chip selects come straight from
// the pins, since the macro registers them itself, so a read still takes one clock.
module opah_ram_sky130_tiles #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int unsigned TILE_DATA_LOG2 = 5;
  localparam int unsigned TILE_DATA_W = 1 << TILE_DATA_LOG2;
  localparam int unsigned TILE_ADDR_W = 8;
  localparam int unsigned TILE_WORDS = 1 << TILE_ADDR_W;
  localparam int unsigned COLS = (WIDTH + TILE_DATA_W - 1) / TILE_DATA_W;
  localparam int unsigned ROWS = (DEPTH + TILE_WORDS - 1) / TILE_WORDS;
  // The upper address bits pick the tile row; with one row there are none.
  localparam int unsigned ROW_W = (ADDR_W > TILE_ADDR_W) ? ADDR_W - TILE_ADDR_W : 1;
  // Every address names a stored word only when DEPTH is a power of two (above one).
  localparam bit FULL_SPAN = (DEPTH > 1) && ((DEPTH & (DEPTH - 1)) == 0);

  if (DEPTH < 1) begin : g_bad_depth
    $error("opah_ram_sky130_tiles: DEPTH must be at least 1");
  end
  if (WIDTH < 1) begin : g_bad_width
    $error("opah_ram_sky130_tiles: WIDTH must be at least 1");
  end

  logic                   ram_write_in_range;
  logic                   ram_read_in_range;
  logic [TILE_ADDR_W-1:0] ram_tile_write_addr;
  logic [TILE_ADDR_W-1:0] ram_tile_read_addr;
  logic [      ROW_W-1:0] ram_write_row;
  logic [      ROW_W-1:0] ram_read_row;
  logic [       ROWS-1:0] ram_write_row_select;
  logic [       ROWS-1:0] ram_read_row_select;
  logic [       ROWS-1:0] ram_read_row_select_q;
  logic                   ram_read_pending_q;
  logic [      WIDTH-1:0] ram_read_word;
  logic [      WIDTH-1:0] ram_read_hold_q;
  logic [      WIDTH-1:0] ram_row_read_data     [ROWS];

  // The addresses at and above DEPTH write nothing and read zero, even where a tile has words.
  if (FULL_SPAN) begin : g_full_span
    assign ram_write_in_range = 1'b1;
    assign ram_read_in_range  = 1'b1;
  end else begin : g_partial_span
    assign ram_write_in_range = wr_addr < ADDR_W'(DEPTH);
    assign ram_read_in_range  = rd_addr < ADDR_W'(DEPTH);
  end

  if (ADDR_W >= TILE_ADDR_W) begin : g_word_addr
    assign ram_tile_write_addr = wr_addr[TILE_ADDR_W-1:0];
    assign ram_tile_read_addr  = rd_addr[TILE_ADDR_W-1:0];
  end else begin : g_short_addr
    assign ram_tile_write_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
    assign ram_tile_read_addr  = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
  end

  if (ADDR_W > TILE_ADDR_W) begin : g_row_addr
    assign ram_write_row = wr_addr[ADDR_W-1:TILE_ADDR_W];
    assign ram_read_row  = rd_addr[ADDR_W-1:TILE_ADDR_W];
  end else begin : g_one_row
    assign ram_write_row = '0;
    assign ram_read_row  = '0;
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row_select
    assign ram_write_row_select[row] = wr_en & ram_write_in_range & (ram_write_row == ROW_W'(row));
    assign ram_read_row_select[row]  = rd_en & ram_read_in_range & (ram_read_row == ROW_W'(row));
  end

  // The tile row of a read, one-hot, kept for the clock in which its data leaves the macro; all
  // zero after reset and after a read outside DEPTH, so the read gives zero then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_row_select_q <= '0;
    end else if (rd_en) begin
      ram_read_row_select_q <= ram_read_row_select;
    end
  end

  // The macro's read data is promised only in the clock after the read, so the word is kept in a
  // hold register from then on: rd_data holds until the next read, as in the flop array.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_pending_q <= 1'b0;
    end else begin
      ram_read_pending_q <= rd_en;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_hold_q <= '0;
    end else if (ram_read_pending_q) begin
      ram_read_hold_q <= ram_read_word;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      // The last column holds what is left of the width; its upper macro bits are written with
      // zero and not read.
      localparam int unsigned LSB = col << TILE_DATA_LOG2;
      localparam int unsigned COL_W = (WIDTH - LSB < TILE_DATA_W) ? WIDTH - LSB : TILE_DATA_W;

      logic [TILE_DATA_W-1:0] ram_tile_write_data;
      logic [TILE_DATA_W-1:0] ram_tile_read_data;
      // Port 0 drives its read data even though it never reads; nothing uses it.
      logic [TILE_DATA_W-1:0] ram_tile_port0_data_unused;

      sram_1rw1r_32_256_8_sky130 u_sram (
          .clk0  (clk),
          .csb0  (~ram_write_row_select[row]),
          .web0  (1'b0),
          .wmask0(4'b1111),
          .addr0 (ram_tile_write_addr),
          .din0  (ram_tile_write_data),
          .dout0 (ram_tile_port0_data_unused),
          .clk1  (clk),
          .csb1  (~ram_read_row_select[row]),
          .addr1 (ram_tile_read_addr),
          .dout1 (ram_tile_read_data)
      );

      if (COL_W < TILE_DATA_W) begin : g_partial
        logic [TILE_DATA_W-COL_W-1:0] ram_tile_pad_unused;
        assign ram_tile_write_data = {{(TILE_DATA_W - COL_W) {1'b0}}, wr_data[LSB+:COL_W]};
        assign {ram_tile_pad_unused, ram_row_read_data[row][LSB+:COL_W]} = ram_tile_read_data;
      end else begin : g_full
        assign ram_tile_write_data = wr_data[LSB+:COL_W];
        assign ram_row_read_data[row][LSB+:COL_W] = ram_tile_read_data;
      end
    end
  end

  // AND-OR select of the row read in the previous clock.
  always_comb begin
    ram_read_word = '0;
    for (int row = 0; row < ROWS; row++) begin
      ram_read_word |= {WIDTH{ram_read_row_select_q[row]}} & ram_row_read_data[row];
    end
  end

  assign rd_data = ram_read_pending_q ? ram_read_word : ram_read_hold_q;

endmodule
