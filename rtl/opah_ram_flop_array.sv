// opah_ram_flop_array: flop implementation of opah_ram_1r1w. Every word and the read register
// reset to zero; a write outside DEPTH changes nothing and a read outside DEPTH gives zero.
module opah_ram_flop_array #(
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

  // Every value of the address, so the read mux has one input per address and the words above
  // DEPTH read as constant zero.
  localparam int unsigned ADDR_SPAN = 1 << ADDR_W;

  if (DEPTH < 1) begin : g_bad_depth
    $error("opah_ram_flop_array: DEPTH must be at least 1");
  end
  if (WIDTH < 1) begin : g_bad_width
    $error("opah_ram_flop_array: WIDTH must be at least 1");
  end

  logic [WIDTH-1:0] ram_read_words[ADDR_SPAN];
  logic [WIDTH-1:0] ram_read_word;

  for (genvar word = 0; word < ADDR_SPAN; word++) begin : g_word
    if (word < DEPTH) begin : g_stored
      logic             ram_word_write;
      logic [WIDTH-1:0] ram_word_q;

      assign ram_word_write = wr_en & (wr_addr == ADDR_W'(word));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ram_word_q <= '0;
        end else if (ram_word_write) begin
          ram_word_q <= wr_data;
        end
      end

      assign ram_read_words[word] = ram_word_q;
    end else begin : g_absent
      assign ram_read_words[word] = '0;
    end
  end

  assign ram_read_word = ram_read_words[rd_addr];

  // The read register samples the array before a write in the same clock lands, and holds the
  // word until the next read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data <= '0;
    end else if (rd_en) begin
      rd_data <= ram_read_word;
    end
  end

endmodule
