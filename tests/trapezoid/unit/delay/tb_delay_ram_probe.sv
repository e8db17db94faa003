// tb_delay_ram_probe: bound to the RAM wrapper of the delay line under test; publishes the
// wrapper's port values of each cycle at the falling edge of the clock for the bench.
module tb_delay_ram_probe #(
    parameter int unsigned ADDR_W = 8,
    parameter int unsigned WIDTH  = 16
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  initial tb_delay_ram_probe_pkg::probes++;

  always @(negedge clk) begin
    tb_delay_ram_probe_pkg::probe_wr_en   = wr_en;
    tb_delay_ram_probe_pkg::probe_wr_addr = 64'(wr_addr);
    tb_delay_ram_probe_pkg::probe_wr_data = 64'(wr_data);
    tb_delay_ram_probe_pkg::probe_rd_en   = rd_en;
    tb_delay_ram_probe_pkg::probe_rd_addr = 64'(rd_addr);
  end

endmodule
