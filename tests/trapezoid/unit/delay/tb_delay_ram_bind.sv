// tb_delay_ram_bind: the delay line bench's binds. The RAM checker (never a read of the address
// written in the same clock, read data the clock after the read and held) on the RAM wrapper and
// on both of its implementations, and the bench's port probe on the wrapper.
bind opah_ram_1r1w opah_ram_1r1w_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_delay_ram_checker (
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
) u_delay_ram_checker (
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
) u_delay_ram_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
);

bind opah_ram_1r1w tb_delay_ram_probe #(
    .ADDR_W(ADDR_W),
    .WIDTH (WIDTH)
) u_delay_ram_probe (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
