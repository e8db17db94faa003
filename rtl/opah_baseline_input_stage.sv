// opah_baseline_input_stage: registers the sample pins, the trigger, flush and status_clear into
// slot s1. A flush discards the sample and the trigger of its own clock; a trigger without a
// sample is kept, as it withdraws and holds all the same.
module opah_baseline_input_stage #(
    parameter int  DATA_W  = opah_baseline_pkg::DATA_W_DEFAULT,
    parameter type slot1_t = opah_baseline_pkg::slot1_t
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
    output logic                     input_status_clear_s1
);

  if ($bits(input_all_slot_s1.data) != DATA_W) begin : g_data_width_check
    $error("opah_baseline_input_stage: slot1_t data must be DATA_W bits wide");
  end

  logic                     in_input_take_s0;
  logic                     in_input_valid_s1;
  logic                     in_input_trig_s1;
  logic signed [DATA_W-1:0] in_input_data_s1;

  assign in_input_take_s0 = in_valid & ~flush;

  // Valid, trigger, flush and status_clear every clock: one-clock events.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_input_valid_s1     <= 1'b0;
      in_input_trig_s1      <= 1'b0;
      input_all_flush_s1    <= 1'b0;
      input_status_clear_s1 <= 1'b0;
    end else begin
      in_input_valid_s1     <= in_input_take_s0;
      in_input_trig_s1      <= in_trig & ~flush;
      input_all_flush_s1    <= flush;
      input_status_clear_s1 <= status_clear;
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
