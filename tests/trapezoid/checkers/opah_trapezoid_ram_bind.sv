// opah_trapezoid_ram_bind: binds the RAM wrapper's checker (tests/readout/checkers) to every
// instance of the wrapper and of both of its implementations in the trapezoidal filter's builds:
// never a read of the address written in the same clock, read data the clock after and held.
bind opah_ram_1r1w opah_ram_1r1w_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_1r1w_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
);

bind opah_ram_flop_array opah_ram_1r1w_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_1r1w_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
);

bind opah_ram_sky130_tiles opah_ram_1r1w_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ram_1r1w_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
);
