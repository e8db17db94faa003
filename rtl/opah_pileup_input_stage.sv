// opah_pileup_input_stage: registers in_trig, veto, flush, the two clears and time_clear into slot
// s1, and s1 into s2, where the inspection works. The first clock after reset and a flush clock
// are restarts; a flush drops its own clock's trigger; the stamp is taken on restarts only.
module opah_pileup_input_stage #(
    parameter int  TIME_W = opah_pileup_pkg::TIME_W_DEFAULT,
    parameter type slot_t = opah_pileup_pkg::slot_t
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_trig,
    input  logic               veto,
    input  logic               flush,
    input  logic               status_clear,
    input  logic               counters_clear,
    input  logic               time_clear,
    input  logic  [TIME_W-1:0] time_input_stamp_s0,
    output slot_t              input_all_slot_s1,
    output slot_t              input_all_slot_s2
);

  if ($bits(input_all_slot_s1.stamp) != TIME_W) begin : g_stamp_width_check
    $error("opah_pileup_input_stage: slot_t stamp must be TIME_W bits wide");
  end

  logic              input_first_q;
  logic              in_input_restart_s0;
  logic              input_live_s1;
  logic              input_restart_s1;
  logic              input_trig_s1;
  logic              input_veto_s1;
  logic              input_tclear_s1;
  logic              input_status_clear_s1;
  logic              input_counters_clear_s1;
  logic [TIME_W-1:0] input_stamp_s1;
  logic              input_live_s2;
  logic              input_restart_s2;
  logic              input_trig_s2;
  logic              input_veto_s2;
  logic              input_tclear_s2;
  logic              input_status_clear_s2;
  logic              input_counters_clear_s2;
  logic [TIME_W-1:0] input_stamp_s2;

  // High in the first clock out of reset only: the first pins the block registers restart the
  // history like a flush, but keep their trigger.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_first_q <= 1'b1;
    end else begin
      input_first_q <= 1'b0;
    end
  end

  assign in_input_restart_s0 = input_first_q | flush;

  // One-clock pins of the slot, registered every clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_live_s1           <= 1'b0;
      input_restart_s1        <= 1'b0;
      input_trig_s1           <= 1'b0;
      input_veto_s1           <= 1'b0;
      input_tclear_s1         <= 1'b0;
      input_status_clear_s1   <= 1'b0;
      input_counters_clear_s1 <= 1'b0;
      input_live_s2           <= 1'b0;
      input_restart_s2        <= 1'b0;
      input_trig_s2           <= 1'b0;
      input_veto_s2           <= 1'b0;
      input_tclear_s2         <= 1'b0;
      input_status_clear_s2   <= 1'b0;
      input_counters_clear_s2 <= 1'b0;
    end else begin
      input_live_s1           <= 1'b1;
      input_restart_s1        <= in_input_restart_s0;
      input_trig_s1           <= in_trig & ~flush;
      input_veto_s1           <= veto;
      input_tclear_s1         <= time_clear;
      input_status_clear_s1   <= status_clear;
      input_counters_clear_s1 <= counters_clear;
      input_live_s2           <= input_live_s1;
      input_restart_s2        <= input_restart_s1;
      input_trig_s2           <= input_trig_s1;
      input_veto_s2           <= input_veto_s1;
      input_tclear_s2         <= input_tclear_s1;
      input_status_clear_s2   <= input_status_clear_s1;
      input_counters_clear_s2 <= input_counters_clear_s1;
    end
  end

  // The stamp is needed only where the decide unit's stamp count restarts; it holds otherwise.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_stamp_s1 <= '0;
    end else if (in_input_restart_s0) begin
      input_stamp_s1 <= time_input_stamp_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_stamp_s2 <= '0;
    end else if (input_restart_s1) begin
      input_stamp_s2 <= input_stamp_s1;
    end
  end

  always_comb begin
    input_all_slot_s1.live           = input_live_s1;
    input_all_slot_s1.restart        = input_restart_s1;
    input_all_slot_s1.trig           = input_trig_s1;
    input_all_slot_s1.veto           = input_veto_s1;
    input_all_slot_s1.tclear         = input_tclear_s1;
    input_all_slot_s1.status_clear   = input_status_clear_s1;
    input_all_slot_s1.counters_clear = input_counters_clear_s1;
    input_all_slot_s1.stamp          = input_stamp_s1;
    input_all_slot_s2.live           = input_live_s2;
    input_all_slot_s2.restart        = input_restart_s2;
    input_all_slot_s2.trig           = input_trig_s2;
    input_all_slot_s2.veto           = input_veto_s2;
    input_all_slot_s2.tclear         = input_tclear_s2;
    input_all_slot_s2.status_clear   = input_status_clear_s2;
    input_all_slot_s2.counters_clear = input_counters_clear_s2;
    input_all_slot_s2.stamp          = input_stamp_s2;
  end

endmodule
