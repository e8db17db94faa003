// tb_delay_ram_probe_pkg: what the RAM probe saw on the delay line's RAM ports in the current
// cycle (sampled at the falling edge, when the bench's inputs have settled), and how many probes
// are bound, so the bench can compare the line's RAM traffic with its own pointers.
package tb_delay_ram_probe_pkg;

  int unsigned probes = 0;
  bit probe_wr_en;
  longint unsigned probe_wr_addr;
  longint unsigned probe_wr_data;
  bit probe_rd_en;
  longint unsigned probe_rd_addr;

endpackage
