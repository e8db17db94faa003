// opah_trapezoid_input_stage: registers the sample pins, the trigger, flush and status_clear into
// slot s1. Flags a trigger without a sample. A flush discards the sample of its own clock.
module opah_trapezoid_input_stage #(
    parameter int  DATA_W  = opah_trapezoid_pkg::DATA_W_DEFAULT,
    parameter type slot1_t = opah_trapezoid_pkg::slot1_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic signed [DATA_W-1:0] in_data,
    input  logic                     in_valid,
    input  logic                     in_trig,
    input  logic                     flush,
    input  logic                     status_clear,
    output slot1_t                   input_all_slot_s1,
    output logic                     input_all_flush_s1,
    output logic                     input_status_clear_s1,
    output logic                     input_status_orphan_s1
);

  if ($bits(input_all_slot_s1.data) != DATA_W) begin : g_data_width_check
    $error("opah_trapezoid_input_stage: slot1_t data must be DATA_W bits wide");
  end

  logic                     in_input_take_s0;
  logic                     in_input_valid_s1;
  logic                     in_input_trig_s1;
  logic signed [DATA_W-1:0] in_input_data_s1;

  // A flush discards the sample and trigger of its own clock: they never reach the filter.
  assign in_input_take_s0 = in_valid & ~flush;

  // Valid, trigger, flush, status_clear and the orphan flag every clock: one-clock events.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_input_valid_s1      <= 1'b0;
      in_input_trig_s1       <= 1'b0;
      input_all_flush_s1     <= 1'b0;
      input_status_clear_s1  <= 1'b0;
      input_status_orphan_s1 <= 1'b0;
    end else begin
      in_input_valid_s1      <= in_input_take_s0;
      in_input_trig_s1       <= in_input_take_s0 & in_trig;
      input_all_flush_s1     <= flush;
      input_status_clear_s1  <= status_clear;
      // A trigger in a clock without a sample belongs to no sample, in a flush clock too.
      input_status_orphan_s1 <= in_trig & ~in_valid;
    end
  end

  // The sample with a sample only; an empty slot's data holds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_input_data_s1 <= '0;
    end else if (in_input_take_s0) begin
      in_input_data_s1 <= in_data;
    end
  end

  always_comb begin
    input_all_slot_s1.valid = in_input_valid_s1;
    input_all_slot_s1.trig  = in_input_trig_s1;
    input_all_slot_s1.data  = in_input_data_s1;
  end

endmodule
