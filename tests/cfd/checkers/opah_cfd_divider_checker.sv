// opah_cfd_divider_checker: concurrent SVA on the pipelined divider, bound to every instance. The
// inputs are legal (a > 0 >= c(n)); every division that enters leaves exactly FINE_W + 1 edges later
// (FINE_W clocks after its input register), in order, with the integer quotient
// floor(2^FINE_W a / (a - c(n))) mod 2^FINE_W of the values that entered, computed here in 64-bit
// arithmetic from a queue of the inputs; the quotient holds between divisions.
module opah_cfd_divider_checker #(
    parameter int C_W    = opah_cfd_pkg::C_W_DEFAULT,
    parameter int FINE_W = opah_cfd_pkg::FINE_W_DEFAULT
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     start,
    input logic signed [   C_W-1:0] a,
    input logic signed [   C_W-1:0] c_now,
    input logic                     quotient_valid,
    input logic        [FINE_W-1:0] quotient
);

  // Start edge to the edge that loads the quotient register.
  localparam int LATENCY = FINE_W + 1;
  // More entries than divisions can be in flight (one a clock).
  localparam int QUEUE_DEPTH = 2 * (LATENCY + 1);
  localparam int INDEX_W = $clog2(QUEUE_DEPTH);
  localparam longint unsigned FINE_MASK = (64'd1 << FINE_W) - 1;

  if (C_W + FINE_W > 62) begin : g_width_check
    $error("opah_cfd_divider_checker: 2^FINE_W a must fit 64 bits");
  end

  bit [1:0] reset_edges_seen;
  bit       checks_on;
  initial reset_edges_seen = '0;
  always @(posedge clk) if (!rst_n) reset_edges_seen <= {reset_edges_seen[0], 1'b1};
  assign checks_on = reset_edges_seen[1];

  // Clock count, for each division's age.
  longint unsigned clock_count;
  initial clock_count = 0;
  always @(posedge clk) clock_count <= clock_count + 1;

  // The inputs of the divisions in flight, oldest at the head; a reset loses them all.
  logic signed     [    C_W-1:0] queue_a_q    [QUEUE_DEPTH];
  logic signed     [    C_W-1:0] queue_c_q    [QUEUE_DEPTH];
  longint unsigned               queue_clock_q[QUEUE_DEPTH];
  logic            [INDEX_W-1:0] head_q;
  logic            [INDEX_W-1:0] tail_q;
  int unsigned                   count_q;

  function automatic logic [INDEX_W-1:0] next_index(logic [INDEX_W-1:0] index);
    return (int'(index) == QUEUE_DEPTH - 1) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= 0;
    end else begin
      if (start) begin
        queue_a_q[tail_q]     <= a;
        queue_c_q[tail_q]     <= c_now;
        queue_clock_q[tail_q] <= clock_count;
        tail_q                <= next_index(tail_q);
      end
      if (quotient_valid && count_q != 0) head_q <= next_index(head_q);
      count_q <= count_q + int'(start) - int'(quotient_valid && count_q != 0);
    end
  end

  // The head division's quotient, from the integers that entered.
  longint          head_a;
  longint          head_c;
  longint unsigned head_divisor;
  longint unsigned head_quotient;
  assign head_a = longint'(queue_a_q[head_q]);
  assign head_c = longint'(queue_c_q[head_q]);
  assign head_divisor = unsigned'(head_a - head_c);
  assign head_quotient = (head_divisor == 0) ? 64'd0 :
      ((unsigned'(head_a) << FINE_W) / head_divisor) & FINE_MASK;

  // The inputs are legal: a > 0 >= c(n).
  a_divider_inputs_legal :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) start |-> a > 0 && c_now <= 0)
  else $error("division of a %0d, c(n) %0d: not a > 0 >= c(n)", a, c_now);

  // Every division that enters leaves FINE_W + 1 edges later.
  a_divider_latency :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      start |-> ##LATENCY quotient_valid)
  else $error("a division without its quotient %0d edges later", LATENCY);

  // A quotient leaves only for a division that entered, the oldest, at its fixed age, and equals
  // the integer quotient of the values that entered.
  a_divider_quotient :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      quotient_valid |-> count_q != 0 && clock_count - queue_clock_q[head_q] == 64'(LATENCY)
      && longint'(quotient) == head_quotient)
  else
    $error(
        "quotient %0d (%0d in flight, age %0d): floor(2^%0d x %0d / %0d) mod 2^%0d is %0d",
        quotient,
        count_q,
        clock_count - queue_clock_q[head_q],
        FINE_W,
        head_a,
        head_divisor,
        FINE_W,
        head_quotient
    );

  // No more divisions in flight than one a clock can give.
  a_divider_in_flight :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n) count_q <= LATENCY)
  else $error("%0d divisions in flight", count_q);

  // The quotient register holds between divisions.
  logic              prev_ok_q;
  logic [FINE_W-1:0] prev_quotient_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_ok_q       <= 1'b0;
      prev_quotient_q <= '0;
    end else begin
      prev_ok_q       <= 1'b1;
      prev_quotient_q <= quotient;
    end
  end

  a_divider_quotient_holds :
  assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
      prev_ok_q && !quotient_valid |-> quotient == prev_quotient_q)
  else $error("the quotient changed without a division leaving");

  final begin
    if (!checks_on) $error("%m: never two clock edges in reset, nothing was checked");
  end

endmodule
