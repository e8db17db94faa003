// opah_input_stage_checker: the input stage's register relation from the ADC pins to slot s1.
// The slot arrives as a plain vector in the slot layout (valid, swap, ovr, sat, data from the top),
// so no type crosses the bind. Bound to every opah_input_stage by tests/shaper/checkers/opah_control_binds.sv; parameters as the unit.
module opah_input_stage_checker #(
    parameter int DATA_W  = opah_pkg::DATA_W_DEFAULT,
    parameter int GUARD_W = opah_pkg::GUARD_W_DEFAULT
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             flush,
    input logic signed [        DATA_W-1:0] adc_data,
    input logic                             adc_valid,
    input logic                             adc_ovr,
    input logic                             loader_input_swap_s0,
    input logic        [DATA_W+GUARD_W+3:0] input_section_slot_s1_bits
);

  typedef struct packed {
    logic                             valid;
    logic                             swap;
    logic                             ovr;
    logic                             sat;
    logic signed [DATA_W+GUARD_W-1:0] data;
  } checker_slot_t;

  checker_slot_t input_section_slot_s1;
  assign input_section_slot_s1 = checker_slot_t'(input_section_slot_s1_bits);

  logic sample_taken;
  assign sample_taken = adc_valid && !flush;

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

  a_valid :
  assert property (@(posedge clk) disable iff (checks_off)
      1'b1 |=> input_section_slot_s1.valid == $past(
      sample_taken
  ))
  else $error("s1 valid is not adc_valid & ~flush of the cycle before");

  // The swap marker is registered every clock, flush or not: a swap is never split by a flush.
  a_swap :
  assert property (@(posedge clk) disable iff (checks_off) 1'b1 |=> input_section_slot_s1.swap == $past(
      loader_input_swap_s0
  ))
  else $error("s1 swap is not the loader's marker of the cycle before");

  a_sample :
  assert property (@(posedge clk) disable iff (checks_off) sample_taken |=>
      input_section_slot_s1.data == {$past(
      adc_data
  ), {GUARD_W{1'b0}}} && input_section_slot_s1.ovr == $past(
      adc_ovr
  ) && !input_section_slot_s1.sat)
  else $error("s1 does not carry the registered sample with GUARD_W zero fraction bits");

  // With adc_valid low there is no sample: the slot's payload holds. A flushed sample leaves an
  // empty slot whose payload is meaningless, so that case is not constrained here.
  a_hold :
  assert property (@(posedge clk) disable iff (checks_off) !adc_valid |=> $stable(
      input_section_slot_s1.data
  ) && $stable(
      input_section_slot_s1.ovr
  ) && $stable(
      input_section_slot_s1.sat
  ))
  else $error("s1 payload changed without a sample");

endmodule
