// opah_output_stage: rounds the last section's internal sample half up to DATA_W and registers
// the output pins. The rounded sample and its valid also feed the discriminator in the same cycle.
module opah_output_stage #(
    parameter int  DATA_W  = opah_pkg::DATA_W_DEFAULT,
    parameter int  GUARD_W = opah_pkg::GUARD_W_DEFAULT,
    parameter type slot_t  = opah_pkg::slot_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,
    input  slot_t                    section_output_slot_s4,
    output logic signed [DATA_W-1:0] output_disc_sample_s4,
    output logic                     output_disc_valid_s4,
    output logic signed [DATA_W-1:0] out_data,
    output logic                     out_valid,
    output logic                     out_ovr,
    output logic                     out_sat
);

  localparam int SAMPLE_W = DATA_W + GUARD_W;
  // Half an output LSB in the internal format.
  // Written as a one-bit pattern, not a cast of 1, so it stays legal when SAMPLE_W is 32.
  localparam logic signed [SAMPLE_W-1:0] OUTPUT_ROUND_HALF =
      {{(SAMPLE_W - 1) {1'b0}}, 1'b1} <<< (GUARD_W - 1);

  if ($bits(section_output_slot_s4.data) != SAMPLE_W) begin : g_slot_width_check
    $error("opah_output_stage: slot_t data must be DATA_W + GUARD_W bits wide");
  end

  logic signed [SAMPLE_W-1:0] section_output_round_sum_s4;
  logic                       unused_output_slot_bits;

  // A sample's sum stays at or below Y_MAX + half an LSB, which an exact-integer Y_MAX keeps inside
  // SAMPLE_W bits: the rounded value needs no clamp. Dropping the guard bits is the arithmetic shift.
  assign section_output_round_sum_s4 = section_output_slot_s4.data + OUTPUT_ROUND_HALF;
  assign output_disc_sample_s4 = section_output_round_sum_s4[SAMPLE_W-1:GUARD_W];
  // A flush removes the sample reaching the pins in this clock.
  assign output_disc_valid_s4 = section_output_slot_s4.valid & ~flush;

  // The bits below the output LSB are rounded away; the swap marker ends with the last section.
  assign unused_output_slot_bits = ^{section_output_round_sum_s4[GUARD_W-1:0],
                                     section_output_slot_s4.swap};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= output_disc_valid_s4;
    end
  end

  // Sample and flags with a sample only; they hold on an empty slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_data <= '0;
      out_ovr  <= 1'b0;
      out_sat  <= 1'b0;
    end else if (output_disc_valid_s4) begin
      out_data <= output_disc_sample_s4;
      out_ovr  <= section_output_slot_s4.ovr;
      out_sat  <= section_output_slot_s4.sat;
    end
  end

endmodule
