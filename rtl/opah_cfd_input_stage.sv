// opah_cfd_input_stage: registers the sample pins, flush, status_clear and the time base value of
// their clock into slot s1, and slot s1 into slot s2, where the signal and the arming decisions are
// made. A flush discards the sample of its own cycle; status_clear travels with its cycle's slot.
module opah_cfd_input_stage #(
    parameter int  DATA_W = opah_cfd_pkg::DATA_W_DEFAULT,
    parameter int  TIME_W = opah_cfd_pkg::TIME_W_DEFAULT,
    parameter type slot_t = opah_cfd_pkg::slot_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic signed [DATA_W-1:0] in_data,
    input  logic                     in_valid,
    input  logic                     flush,
    input  logic                     status_clear,
    input  logic        [TIME_W-1:0] time_input_stamp_s0,
    output slot_t                    input_all_slot_s1,
    output slot_t                    input_all_slot_s2
);

  if ($bits(input_all_slot_s1.data) != DATA_W) begin : g_data_width_check
    $error("opah_cfd_input_stage: slot_t data must be DATA_W bits wide");
  end
  if ($bits(input_all_slot_s1.stamp) != TIME_W) begin : g_stamp_width_check
    $error("opah_cfd_input_stage: slot_t stamp must be TIME_W bits wide");
  end

  logic                     in_input_take_s0;
  logic                     input_valid_s1;
  logic                     input_flush_s1;
  logic                     input_clear_s1;
  logic signed [DATA_W-1:0] input_data_s1;
  logic        [TIME_W-1:0] input_stamp_s1;
  logic                     input_valid_s2;
  logic                     input_flush_s2;
  logic                     input_clear_s2;
  logic signed [DATA_W-1:0] input_data_s2;
  logic        [TIME_W-1:0] input_stamp_s2;

  assign in_input_take_s0 = in_valid & ~flush;

  // Valid, flush and clear every clock: one-clock events of their slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_valid_s1 <= 1'b0;
      input_flush_s1 <= 1'b0;
      input_clear_s1 <= 1'b0;
      input_valid_s2 <= 1'b0;
      input_flush_s2 <= 1'b0;
      input_clear_s2 <= 1'b0;
    end else begin
      input_valid_s1 <= in_input_take_s0;
      input_flush_s1 <= flush;
      input_clear_s1 <= status_clear;
      input_valid_s2 <= input_valid_s1;
      input_flush_s2 <= input_flush_s1;
      input_clear_s2 <= input_clear_s1;
    end
  end

  // Sample and stamp with a sample only; an empty slot's fields hold and mean nothing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_data_s1  <= '0;
      input_stamp_s1 <= '0;
    end else if (in_input_take_s0) begin
      input_data_s1  <= in_data;
      input_stamp_s1 <= time_input_stamp_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_data_s2  <= '0;
      input_stamp_s2 <= '0;
    end else if (input_valid_s1) begin
      input_data_s2  <= input_data_s1;
      input_stamp_s2 <= input_stamp_s1;
    end
  end

  always_comb begin
    input_all_slot_s1.valid = input_valid_s1;
    input_all_slot_s1.flush = input_flush_s1;
    input_all_slot_s1.clear = input_clear_s1;
    input_all_slot_s1.data  = input_data_s1;
    input_all_slot_s1.stamp = input_stamp_s1;
    input_all_slot_s2.valid = input_valid_s2;
    input_all_slot_s2.flush = input_flush_s2;
    input_all_slot_s2.clear = input_clear_s2;
    input_all_slot_s2.data  = input_data_s2;
    input_all_slot_s2.stamp = input_stamp_s2;
  end

endmodule
