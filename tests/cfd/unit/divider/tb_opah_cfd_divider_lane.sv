// tb_opah_cfd_divider_lane: one lane of the divider bench's exhaustive sweep. Its own
// opah_cfd_divider takes every pair a > 0 >= c(n) with a from a_first to a_last and c(n) from 0
// down to the smallest of C_W bits, a new pair in every clock with no gap, and both outputs are
// compared in every cycle against integer division (FINE_W + 1 clocks after the start, the
// quotient held between). The range comes on ports, so every lane is the same module.
module tb_opah_cfd_divider_lane #(
    parameter int C_W    = opah_cfd_pkg::C_W_DEFAULT,
    parameter int FINE_W = opah_cfd_pkg::FINE_W_DEFAULT
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   sweep_on,
    input  int     lane,
    input  longint a_first,
    input  longint a_last,
    output logic   finished,
    output longint pairs
);

  // One C++ class for every lane, not a copy inlined per instance: the build stays small.
  /*verilator no_inline_module*/

  import tb_verdict_pkg::*;

  localparam int LATENCY = FINE_W + 1;
  localparam int RING = 64;
  localparam longint WORD_MIN = -(64'sd1 <<< (C_W - 1));

  logic                     start;
  logic signed [   C_W-1:0] a_in;
  logic signed [   C_W-1:0] c_in;
  logic                     quotient_valid;
  logic        [FINE_W-1:0] quotient;

  opah_cfd_divider #(
      .C_W   (C_W),
      .FINE_W(FINE_W)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .arming_divider_start_s2(start),
      .arming_divider_a_s2    (a_in),
      .signal_divider_c_s2    (c_in),
      .divider_quotient_valid (quotient_valid),
      .divider_quotient       (quotient)
  );

  bench_verdict              verdict = new("tb_opah_cfd_divider");
  bit                        begun = 1'b0;
  bit                        all_entered = 1'b0;
  longint                    next_a;
  longint                    next_c;
  longint                    lane_cycle = 0;
  longint                    last_due = 0;
  longint                    entered = 0;
  bit                        due_valid                            [RING];
  logic         [FINE_W-1:0] due_quotient                         [RING];
  logic         [FINE_W-1:0] held_quotient = '0;

  initial begin
    start = 1'b0;
    a_in  = '0;
    c_in  = '0;
    for (int slot = 0; slot < RING; slot++) due_valid[slot] = 1'b0;
  end

  // At each falling edge: compare the outputs of the cycle the last edge started, then drive this
  // cycle's pair, due LATENCY cycles later.
  always @(negedge clk) begin
    if (sweep_on) begin
      int slot;
      if (!begun) begin
        begun = 1'b1;
        next_a = a_first;
        next_c = 0;
        all_entered = a_first > a_last;
      end
      slot = int'(lane_cycle % longint'(RING));
      if (quotient_valid !== due_valid[slot])
        verdict.fail(
            lane_cycle, $sformatf(
            "sweep lane %0d: quotient_valid %b, expected %b", lane, quotient_valid, due_valid[slot]
            ));
      if (due_valid[slot]) held_quotient = due_quotient[slot];
      if (quotient !== held_quotient)
        verdict.fail(lane_cycle, $sformatf(
                     "sweep lane %0d: quotient %0d, expected %0d", lane, quotient, held_quotient));
      due_valid[slot] = 1'b0;
      if (!all_entered) begin
        int due;
        due = int'((lane_cycle + longint'(LATENCY)) % longint'(RING));
        start = 1'b1;
        a_in = C_W'(next_a);
        c_in = C_W'(next_c);
        due_valid[due] = 1'b1;
        due_quotient[due] = FINE_W'((next_a <<< FINE_W) / (next_a - next_c));
        last_due = lane_cycle + longint'(LATENCY);
        entered++;
        if (next_c == WORD_MIN) begin
          next_c = 0;
          next_a++;
          if (next_a > a_last) all_entered = 1'b1;
        end else begin
          next_c--;
        end
      end else begin
        // Idle after the sweep: junk on the operands, which the divider must ignore.
        start = 1'b0;
        a_in  = ~a_in;
        c_in  = ~c_in;
      end
      lane_cycle++;
    end
  end

  assign finished = begun && all_entered && lane_cycle > last_due;
  assign pairs = entered;

endmodule
