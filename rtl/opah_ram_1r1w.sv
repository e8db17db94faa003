// opah_ram_1r1w: one-write one-read RAM wrapper, DEPTH words of WIDTH bits, read data the clock
// after the read. Up to FLOP_MAX_BITS it is a flop array; above, tiles of the kit's SRAM macro.
module opah_ram_1r1w #(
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

  // At about this size a flop array with its read mux takes the area of one macro (376 x 446 um
  // plus halo and power grid); smaller memories stay in flops.
  localparam int unsigned FLOP_MAX_BITS = 4096;
  // DEPTH x WIDTH <= FLOP_MAX_BITS, as a division: the product of large parameters could wrap.
  localparam bit USE_FLOPS = (WIDTH > 0) && (DEPTH <= FLOP_MAX_BITS / WIDTH);

  if (DEPTH < 1) begin : g_bad_depth
    $error("opah_ram_1r1w: DEPTH must be at least 1");
  end
  if (WIDTH < 1) begin : g_bad_width
    $error("opah_ram_1r1w: WIDTH must be at least 1");
  end

  if (USE_FLOPS) begin : g_flops
    opah_ram_flop_array #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_flop_array (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end else begin : g_tiles
    opah_ram_sky130_tiles #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_sky130_tiles (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end

endmodule
