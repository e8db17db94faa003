// opah_input_stage: registers the ADC pins and the loader's swap marker into sample slot s1.
// The sample enters the internal format as the ADC integer with GUARD_W zero fraction bits.
module opah_input_stage #(
    parameter int  DATA_W  = opah_pkg::DATA_W_DEFAULT,
    parameter int  GUARD_W = opah_pkg::GUARD_W_DEFAULT,
    parameter type slot_t  = opah_pkg::slot_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,
    input  logic signed [DATA_W-1:0] adc_data,
    input  logic                     adc_valid,
    input  logic                     adc_ovr,
    input  logic                     loader_input_swap_s0,
    output slot_t                    input_section_slot_s1
);

  localparam int SAMPLE_W = DATA_W + GUARD_W;

  if ($bits(input_section_slot_s1.data) != SAMPLE_W) begin : g_slot_width_check
    $error("opah_input_stage: slot_t data must be DATA_W + GUARD_W bits wide");
  end

  logic                     adc_section_take_s0;
  logic                     adc_section_valid_s1;
  logic                     loader_section_swap_s1;
  logic                     adc_section_ovr_s1;
  logic signed [DATA_W-1:0] adc_section_data_s1;

  // A flush empties the slot being formed, as it does every slot in flight.
  assign adc_section_take_s0 = adc_valid & ~flush;

  // Valid and the swap marker every clock: a marker rides an empty slot too, and a flush keeps it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_section_valid_s1   <= 1'b0;
      loader_section_swap_s1 <= 1'b0;
    end else begin
      adc_section_valid_s1   <= adc_section_take_s0;
      loader_section_swap_s1 <= loader_input_swap_s0;
    end
  end

  // Sample and overrange flag with a sample only; an empty slot's data holds.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_section_data_s1 <= '0;
      adc_section_ovr_s1  <= 1'b0;
    end else if (adc_section_take_s0) begin
      adc_section_data_s1 <= adc_data;
      adc_section_ovr_s1  <= adc_ovr;
    end
  end

  always_comb begin
    input_section_slot_s1.valid = adc_section_valid_s1;
    input_section_slot_s1.swap  = loader_section_swap_s1;
    input_section_slot_s1.ovr   = adc_section_ovr_s1;
    // No section has clamped the sample yet.
    input_section_slot_s1.sat   = 1'b0;
    input_section_slot_s1.data  = {adc_section_data_s1, {GUARD_W{1'b0}}};
  end

endmodule
