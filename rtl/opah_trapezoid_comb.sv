// opah_trapezoid_comb: the comb differences a(n) = x(n) - x(n-k) and d(n) = a(n) - a(n-l) in the
// s1 cycle, from the partners the two delay lines give; writes x into line 1 and a into line 2 and
// registers d into slot s2.
module opah_trapezoid_comb #(
    parameter  int  DATA_W  = opah_trapezoid_pkg::DATA_W_DEFAULT,
    parameter  type slot1_t = opah_trapezoid_pkg::slot1_t,
    parameter  type slot2_t = opah_trapezoid_pkg::slot2_t,
    localparam int  A_W     = opah_trapezoid_pkg::a_w(DATA_W),
    localparam int  D_W     = opah_trapezoid_pkg::d_w(DATA_W)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  slot1_t                   input_comb_slot_s1,
    input  logic        [DATA_W-1:0] line1_comb_partner_s1,
    input  logic        [   A_W-1:0] line2_comb_partner_s1,
    output logic                     comb_line_write_s1,
    output logic signed [DATA_W-1:0] comb_line1_data_s1,
    output logic signed [   A_W-1:0] comb_line2_data_s1,
    output slot2_t                   comb_all_slot_s2
);

  if ($bits(input_comb_slot_s1.data) != DATA_W) begin : g_x_width_check
    $error("opah_trapezoid_comb: slot1_t data must be DATA_W bits wide");
  end
  if ($bits(comb_all_slot_s2.data) != D_W) begin : g_d_width_check
    $error("opah_trapezoid_comb: slot2_t data must be D_W bits wide");
  end

  logic signed [DATA_W-1:0] comb_x_partner_s1;
  logic signed [   A_W-1:0] comb_a_partner_s1;
  logic signed [   A_W-1:0] comb_a_s1;
  logic signed [   D_W-1:0] comb_d_s1;
  logic                     comb_valid_s2;
  logic                     comb_trig_s2;
  logic signed [   D_W-1:0] comb_d_s2;

  assign comb_x_partner_s1 = line1_comb_partner_s1;
  assign comb_a_partner_s1 = line2_comb_partner_s1;

  // One bit wider than each operand, so neither difference can wrap. The input stage empties the
  // slot of a flush clock, so a valid s1 sample is never a flushed one.
  assign comb_a_s1 = A_W'(input_comb_slot_s1.data) - A_W'(comb_x_partner_s1);
  assign comb_d_s1 = D_W'(comb_a_s1) - D_W'(comb_a_partner_s1);

  assign comb_line_write_s1 = input_comb_slot_s1.valid;
  assign comb_line1_data_s1 = input_comb_slot_s1.data;
  assign comb_line2_data_s1 = comb_a_s1;

  // Valid and trigger every clock; d with a valid sample only.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_valid_s2 <= 1'b0;
      comb_trig_s2  <= 1'b0;
    end else begin
      comb_valid_s2 <= input_comb_slot_s1.valid;
      comb_trig_s2  <= input_comb_slot_s1.valid & input_comb_slot_s1.trig;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_d_s2 <= '0;
    end else if (input_comb_slot_s1.valid) begin
      comb_d_s2 <= comb_d_s1;
    end
  end

  always_comb begin
    comb_all_slot_s2.valid = comb_valid_s2;
    comb_all_slot_s2.trig  = comb_trig_s2;
    comb_all_slot_s2.data  = comb_d_s2;
  end

endmodule
