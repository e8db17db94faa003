// opah_output_stage_checker: the output stage's rounding and register relation to the output pins.
// The slot arrives as a plain vector in the slot layout (valid, swap, ovr, sat, data from the top),
// so no type crosses the bind. Bound to every opah_output_stage by tests/shaper/checkers/opah_control_binds.sv; parameters as the unit.
module opah_output_stage_checker #(
    parameter int DATA_W  = opah_pkg::DATA_W_DEFAULT,
    parameter int GUARD_W = opah_pkg::GUARD_W_DEFAULT
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             flush,
    input logic        [DATA_W+GUARD_W+3:0] section_output_slot_s4_bits,
    input logic signed [        DATA_W-1:0] output_disc_sample_s4,
    input logic                             output_disc_valid_s4,
    input logic signed [        DATA_W-1:0] out_data,
    input logic                             out_valid,
    input logic                             out_ovr,
    input logic                             out_sat
);

  typedef struct packed {
    logic                             valid;
    logic                             swap;
    logic                             ovr;
    logic                             sat;
    logic signed [DATA_W+GUARD_W-1:0] data;
  } checker_slot_t;

  // The swap marker has left the last section by now: the output stage has no use for it.
  /* verilator lint_off UNUSEDSIGNAL */
  checker_slot_t section_output_slot_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  assign section_output_slot_s4 = checker_slot_t'(section_output_slot_s4_bits);

  localparam longint YMax = ((longint'(1) <<< (DATA_W - 1)) - 1) <<< GUARD_W;
  localparam longint YMin = -(longint'(1) <<< (DATA_W - 1)) <<< GUARD_W;

  // Half-up rounding to the output LSB, in plain 64-bit arithmetic.
  longint sample_value;
  longint rounded_value;
  logic   sample_taken;

  assign sample_value  = longint'($signed(section_output_slot_s4.data));
  assign rounded_value = (sample_value + (longint'(1) <<< (GUARD_W - 1))) >>> GUARD_W;
  assign sample_taken  = section_output_slot_s4.valid && !flush;

  // rst_n fell since the last rising edge. The unit's flops reset at once, so a reset pulse that
  // starts and ends between two edges ends the checks in flight at the next edge, where rst_n
  // itself reads high again; a longer reset is low at that edge anyway.
  int unsigned rst_n_falls = 0;
  int unsigned rst_n_falls_at_edge = 0;
  logic        reset_since_edge;
  logic        checks_off;
  always @(negedge rst_n) rst_n_falls <= rst_n_falls + 1;
  always @(posedge clk) rst_n_falls_at_edge <= rst_n_falls;
  assign reset_since_edge = rst_n_falls != rst_n_falls_at_edge;
  assign checks_off = !rst_n || reset_since_edge;

  // The sections clamp to [-2^(DATA_W-1), 2^(DATA_W-1) - 1] in integer units, which is what lets
  // the rounding go without a clamp of its own.
  a_sample_in_range :
  assert property (@(posedge clk) disable iff (checks_off)
      section_output_slot_s4.valid |-> sample_value >= YMin && sample_value <= YMax)
  else $error("sample %0d outside the clamp range reached the output stage", sample_value);

  a_disc_sample :
  assert property (@(posedge clk) disable iff (checks_off)
      section_output_slot_s4.valid |-> longint'(output_disc_sample_s4) == rounded_value)
  else $error("rounded sample %0d, expected %0d", output_disc_sample_s4, rounded_value);

  a_disc_valid :
  assert property (@(posedge clk) disable iff (checks_off) output_disc_valid_s4 == sample_taken)
  else $error("output_disc_valid_s4 is not valid & ~flush");

  a_out_valid :
  assert property (@(posedge clk) disable iff (checks_off) 1'b1 |=> out_valid == $past(
      sample_taken
  ))
  else $error("out_valid is not valid & ~flush of the cycle before");

  a_out_sample :
  assert property (@(posedge clk) disable iff (checks_off) sample_taken |=> longint'(out_data) == $past(
      rounded_value
  ) && out_ovr == $past(
      section_output_slot_s4.ovr
  ) && out_sat == $past(
      section_output_slot_s4.sat
  ))
  else $error("output pins do not carry the rounded sample and its flags");

  a_out_hold :
  assert property (@(posedge clk) disable iff (checks_off) !sample_taken |=> $stable(
      out_data
  ) && $stable(
      out_ovr
  ) && $stable(
      out_sat
  ))
  else $error("output pins changed without a sample");

endmodule
