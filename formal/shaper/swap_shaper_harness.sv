// swap_shaper_harness: formal harness on opah_shaper: every section swaps between the same two
// samples. A commit accepted in cycle c gives the new set to the samples after cycle c in every
// section: section k holds, while sample t is in its incoming slot, the set in effect on the pins
// in cycle t. Also: coef_busy is high exactly SECTIONS cycles after an accepted commit, and the
// shadow set is frozen meanwhile.
module swap_shaper_harness #(
    parameter int DATA_W = 4,
    parameter int COEF_W = 6,
    parameter int COEF_FRAC = 3,
    parameter int SECTIONS = 3,
    parameter int GUARD_W = 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic signed [DATA_W-1:0] adc_data,
    input logic                     adc_valid,
    input logic                     adc_ovr,
    input logic                     coef_load,
    input logic                     coef_data,
    input logic                     coef_commit,
    input logic signed [DATA_W-1:0] trig_threshold,
    input logic        [DATA_W-1:0] trig_hysteresis,
    input logic                     trig_negative,
    input logic                     flush,
    input logic                     status_clear
);

  localparam int SET_W = opah_pkg::WORDS_PER_SECTION * COEF_W;
  localparam int CASCADE_W = SECTIONS * SET_W;
  // passthrough set of one section: b0 = 1.0, every other word 0
  localparam logic [SET_W-1:0] PASSTHROUGH = {COEF_W'(1) << COEF_FRAC, {(SET_W - COEF_W) {1'b0}}};

  logic                       coef_sdo;
  logic                       coef_busy;
  logic                       coef_error;
  logic        [SECTIONS-1:0] sat_sticky;
  logic signed [  DATA_W-1:0] out_data;
  logic                       out_valid;
  logic                       out_ovr;
  logic                       out_sat;
  logic                       trig_pulse;

  opah_shaper #(
      .DATA_W   (DATA_W),
      .COEF_W   (COEF_W),
      .COEF_FRAC(COEF_FRAC),
      .SECTIONS (SECTIONS),
      .GUARD_W  (GUARD_W)
  ) u_shaper (
      .clk            (clk),
      .rst_n          (rst_n),
      .adc_data       (adc_data),
      .adc_valid      (adc_valid),
      .adc_ovr        (adc_ovr),
      .coef_load      (coef_load),
      .coef_data      (coef_data),
      .coef_commit    (coef_commit),
      .coef_sdo       (coef_sdo),
      .coef_busy      (coef_busy),
      .coef_error     (coef_error),
      .trig_threshold (trig_threshold),
      .trig_hysteresis(trig_hysteresis),
      .trig_negative  (trig_negative),
      .flush          (flush),
      .status_clear   (status_clear),
      .sat_sticky     (sat_sticky),
      .out_data       (out_data),
      .out_valid      (out_valid),
      .out_ovr        (out_ovr),
      .out_sat        (out_sat),
      .trig_pulse     (trig_pulse)
  );

  // The accepted commit (the swap marker leaving the loader) and the sets, read by name.
  logic                 commit_accepted;
  logic [CASCADE_W-1:0] shadow_sets;
  logic [    SET_W-1:0] active_set      [SECTIONS];

  assign commit_accepted = u_shaper.loader_input_swap_s0;
  assign shadow_sets = u_shaper.loader_section_shadow;
  for (genvar section = 0; section < SECTIONS; section++) begin : g_active
    assign active_set[section] = u_shaper.g_section[section].u_biquad.active_coef_q;
  end

  // frame_pipe_q[k] holds the cascade's sets in effect on the pins k+1 cycles ago. The shadow sets
  // are read one cycle after the accepting commit, when a bit loaded with the commit has been
  // shifted in.
  logic                 started_q = 1'b0;
  logic                 accepted_d1_q = 1'b0;
  logic                 busy_d1_q = 1'b0;
  logic [CASCADE_W-1:0] shadow_d1_q = '0;
  logic [CASCADE_W-1:0] frame_pipe_q         [SECTIONS] = '{default: {SECTIONS{PASSTHROUGH}}};
  logic [ SECTIONS-1:0] accepted_q = '0;
  logic [CASCADE_W-1:0] frame_now;

  assign frame_now = accepted_d1_q ? shadow_sets : frame_pipe_q[0];

  always_ff @(posedge clk) begin
    started_q   <= 1'b1;
    busy_d1_q   <= coef_busy;
    shadow_d1_q <= shadow_sets;
    if (!rst_n) begin
      accepted_d1_q <= 1'b0;
      accepted_q    <= '0;
      for (int stage = 0; stage < SECTIONS; stage++) frame_pipe_q[stage] <= {SECTIONS{PASSTHROUGH}};
    end else begin
      accepted_d1_q <= commit_accepted;
      accepted_q[0] <= commit_accepted;
      for (int stage = 1; stage < SECTIONS; stage++) accepted_q[stage] <= accepted_q[stage-1];
      frame_pipe_q[0] <= frame_now;
      for (int stage = 1; stage < SECTIONS; stage++) frame_pipe_q[stage] <= frame_pipe_q[stage-1];
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  for (genvar section = 0; section < SECTIONS; section++) begin : g_check
    always_comb begin
      // the marker rides the sample slot: in section k's incoming slot k+1 cycles after the commit
      if (rst_n) begin
        a_marker_in_slot : assert (u_shaper.cascade_slot[section].swap == accepted_q[section]);
      end
      if (!rst_n) begin
        a_reset_set : assert (active_set[section] == PASSTHROUGH);
      end else begin
        // section k sees sample t in cycle t+1+k; it must hold the set the pins had in cycle t
        a_one_swap_point :
        assert (active_set[section] == frame_pipe_q[section][section*SET_W+:SET_W]);
      end
    end
  end

  always_comb begin
    // busy in exactly the SECTIONS cycles after an accepted commit
    a_busy : assert (coef_busy == (rst_n && (|accepted_q)));
    if (commit_accepted) begin
      a_accept_needs_commit : assert (coef_commit && !coef_busy);
    end
    // nothing shifts the shadow chain while the swap is in flight
    if (rst_n && busy_d1_q) begin
      a_shadow_frozen : assert (shadow_sets == shadow_d1_q);
    end
  end

endmodule
