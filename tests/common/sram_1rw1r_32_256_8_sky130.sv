// sram_1rw1r_32_256_8_sky130: the project's simulation model of the kit's 32 x 256 SRAM macro
// (port 0 read-write with a byte mask, port 1 read-only), written from the macro's documented
// behaviour: inputs registered at the port clock's rising edge, the access at its falling edge.
// Lint, elaboration and simulation read it; the layout flow takes the kit's views instead.
module sram_1rw1r_32_256_8_sky130 (
    input  logic        clk0,
    input  logic        csb0,
    input  logic        web0,
    input  logic [ 3:0] wmask0,
    input  logic [ 7:0] addr0,
    input  logic [31:0] din0,
    output logic [31:0] dout0,
    input  logic        clk1,
    input  logic        csb1,
    input  logic [ 7:0] addr1,
    output logic [31:0] dout1
);

  localparam int unsigned WORDS = 256;
  localparam int unsigned BYTES = 4;
  localparam int unsigned BYTE_LOG2 = 3;
  localparam int unsigned BYTE_W = 1 << BYTE_LOG2;

  // The macro has no reset pin: its input registers and its words power up unknown, and a
  // simulation from random initial state shows that.
  logic        port0_select_q;
  logic        port0_write_q;
  logic [ 3:0] port0_mask_q;
  logic [ 7:0] port0_addr_q;
  logic [31:0] port0_data_q;
  logic        port1_select_q;
  logic [ 7:0] port1_addr_q;
  logic [31:0] sram_words     [WORDS];
  logic        port1_collides;

  always_ff @(posedge clk0) begin
    port0_select_q <= ~csb0;
    port0_write_q  <= ~web0;
    port0_mask_q   <= wmask0;
    port0_addr_q   <= addr0;
    port0_data_q   <= din0;
  end

  always_ff @(posedge clk1) begin
    port1_select_q <= ~csb1;
    port1_addr_q   <= addr1;
  end

  // Port 0 writes the enabled bytes, or reads, at the falling edge of its clock; dout0 holds until
  // the next read on port 0.
  always_ff @(negedge clk0) begin
    if (port0_select_q && port0_write_q) begin
      for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
        if (port0_mask_q[byte_index]) begin
          sram_words[port0_addr_q][(byte_index<<BYTE_LOG2)+:BYTE_W] <=
              port0_data_q[(byte_index<<BYTE_LOG2)+:BYTE_W];
        end
      end
    end
  end

  always_ff @(negedge clk0) begin
    if (port0_select_q && !port0_write_q) begin
      dout0 <= sram_words[port0_addr_q];
    end
  end

  // A port 1 read of the word port 0 writes in the same clock is undefined in the macro: the model
  // gives unknown data (a random value under Verilator's --x-assign unique), so a bench that
  // relies on it sees a mismatch. Both ports are meant to share one clock.
  assign port1_collides = port0_select_q && port0_write_q && (|port0_mask_q) &&
      (port0_addr_q == port1_addr_q);

  always_ff @(negedge clk1) begin
    if (port1_select_q) begin
      if (port1_collides) begin
        dout1 <= 'x;
      end else begin
        dout1 <= sram_words[port1_addr_q];
      end
    end
  end

endmodule
