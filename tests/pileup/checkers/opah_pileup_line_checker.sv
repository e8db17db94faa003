// opah_pileup_line_checker: concurrent SVA on the record line, bound to every instance. The write
// pointer steps by one a write modulo LINE_DEPTH; the read address is POST behind it and never the
// address written in the same clock; POST 0 never reads the RAM; and the line's output the clock
// after a write is the record written POST writes before (the one just written for POST 0),
// checked against a shadow of the records written since reset.
module opah_pileup_line_checker #(
    parameter  int WINDOW_MAX  = opah_pileup_pkg::WINDOW_MAX_DEFAULT,
    localparam int WINDOW_W    = opah_pileup_pkg::value_w(WINDOW_MAX),
    localparam int LINE_DEPTH  = opah_pileup_pkg::line_depth(WINDOW_MAX),
    localparam int LINE_ADDR_W = $clog2(LINE_DEPTH)
) (
    input logic                                       clk,
    input logic                                       rst_n,
    // the unit's ports
    input logic                                       write_s2,
    input opah_pileup_pkg::record_t                   record_s2,
    input logic                     [   WINDOW_W-1:0] post,
    input opah_pileup_pkg::record_t                   record_s3,
    // the RAM's write pointer and read port
    input logic                     [LINE_ADDR_W-1:0] write_addr_q,
    input logic                                       read_en_s2,
    input logic                     [LINE_ADDR_W-1:0] read_addr_s2
);

  // The shadow keeps the last SHADOW_DEPTH records by write count, more than any POST reaches.
  localparam int SHADOW_DEPTH = 2 * LINE_DEPTH;

  // Flops start from random values, so the checks start after two clock edges in reset.
  bit [1:0] reset_edges_seen;
  bit       checks_on;
  initial reset_edges_seen = '0;
  always @(posedge clk) if (!rst_n) reset_edges_seen <= {reset_edges_seen[0], 1'b1};
  assign checks_on = reset_edges_seen[1];

  opah_pileup_pkg::record_t                   shadow_records    [SHADOW_DEPTH];
  longint unsigned                            writes_q;
  logic                                       expect_known_q;
  opah_pileup_pkg::record_t                   expect_record_q;
  logic                                       prev_write_q;
  logic                     [LINE_ADDR_W-1:0] prev_write_addr_q;
  logic                                       prev_ok_q;
  int                                         expect_read_addr;
  opah_pileup_pkg::record_t                   expect_record;

  // (wp - POST) mod LINE_DEPTH.
  assign expect_read_addr = (int'(write_addr_q) - int'(post) + LINE_DEPTH) % LINE_DEPTH;
  // The record written POST writes before this one; POST 0 the one written now.
  assign expect_record = (post == '0) ? record_s2 :
      shadow_records[int'((writes_q-longint'(post))%longint'(SHADOW_DEPTH))];

  always @(posedge clk) begin
    if (write_s2) shadow_records[int'(writes_q%longint'(SHADOW_DEPTH))] <= record_s2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q          <= 0;
      expect_known_q    <= 1'b0;
      expect_record_q   <= '0;
      prev_write_q      <= 1'b0;
      prev_write_addr_q <= '0;
      prev_ok_q         <= 1'b0;
    end else begin
      prev_ok_q         <= 1'b1;
      prev_write_q      <= write_s2;
      prev_write_addr_q <= write_addr_q;
      expect_known_q    <= write_s2 && writes_q >= longint'(post);
      expect_record_q   <= expect_record;
      if (write_s2) writes_q <= writes_q + 1;
    end
  end

  a_write_pointer :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      prev_ok_q |-> int'(write_addr_q) == (prev_write_q ?
          (int'(prev_write_addr_q) + 1) % LINE_DEPTH : int'(prev_write_addr_q)))
  else
    $error("write pointer %0d after %0d (write %b)", write_addr_q, prev_write_addr_q, prev_write_q);

  a_pointer_in_range :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      int'(write_addr_q) < LINE_DEPTH)
  else $error("write pointer %0d outside the line", write_addr_q);

  a_read_with_write :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      read_en_s2 == (write_s2 && post != '0))
  else $error("read enable %b with write %b and POST %0d", read_en_s2, write_s2, post);

  a_read_address :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      read_en_s2 |-> int'(read_addr_s2) == expect_read_addr && read_addr_s2 != write_addr_q)
  else
    $error(
        "read address %0d with write pointer %0d and POST %0d (expected %0d)",
        read_addr_s2,
        write_addr_q,
        post,
        expect_read_addr
    );

  a_record_out :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      expect_known_q |-> record_s3 == expect_record_q)
  else
    $error(
        "line output %b, the record written POST clocks before is %b", record_s3, expect_record_q
    );

  final begin
    if (!checks_on) $error("%m: never two clock edges in reset, nothing was checked");
  end

endmodule
