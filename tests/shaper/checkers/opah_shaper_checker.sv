// opah_shaper_checker: concurrent SVA on the opah_shaper cascade top, bound into it: fixed latency,
// trigger pulse shape, one coefficient epoch across all sections, the busy window, sample range and
// output hold. Reference histories are built from the pins and the specification's reset release.
module opah_shaper_checker #(
    parameter int  DATA_W    = opah_pkg::DATA_W_DEFAULT,
    parameter int  COEF_W    = opah_pkg::COEF_W_DEFAULT,
    parameter int  COEF_FRAC = opah_pkg::COEF_FRAC_DEFAULT,
    parameter int  SECTIONS  = opah_pkg::SECTIONS_DEFAULT,
    parameter int  GUARD_W   = opah_pkg::GUARD_W_DEFAULT,
    parameter type slot_t    = opah_pkg::slot_t
) (
    input logic clk,
    input logic rst_n,
    input logic adc_valid,
    input logic adc_ovr,
    input logic coef_load,
    input logic coef_commit,
    input logic coef_busy,
    input logic coef_error,
    input logic coef_sdo,
    input logic flush,
    input logic [SECTIONS-1:0] sat_sticky,
    input logic signed [DATA_W-1:0] out_data,
    input logic out_valid,
    input logic out_ovr,
    input logic out_sat,
    input logic trig_pulse,
    input logic loader_input_swap_s0,
    input logic [SECTIONS-1:0][opah_pkg::WORDS_PER_SECTION*COEF_W-1:0] loader_section_shadow,
    input slot_t cascade_slot[SECTIONS+1]
);

  localparam int LATENCY = opah_pkg::latency(SECTIONS);
  localparam int SAMPLE_W = DATA_W + GUARD_W;
  localparam int SET_W = opah_pkg::WORDS_PER_SECTION * COEF_W;
  localparam int FRAME_BITS = opah_pkg::frame_bits(SECTIONS, COEF_W);
  localparam int COUNT_W = $clog2(FRAME_BITS + 2);
  localparam logic [COUNT_W-1:0] COUNT_FRAME = COUNT_W'(FRAME_BITS);
  localparam logic [COUNT_W-1:0] COUNT_STOP = COUNT_W'(FRAME_BITS + 1);
  // Y_MIN is the most negative internal sample; Y_MAX is +(2^(DATA_W-1) - 1) with a zero fraction.
  localparam logic signed [SAMPLE_W-1:0] Y_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  localparam logic signed [SAMPLE_W-1:0] Y_MAX = {1'b0, {(DATA_W - 1) {1'b1}}, {GUARD_W{1'b0}}};

  // Flops start from random values and a derived reset may see no falling edge, so the checks start
  // after two clock edges with rst_n low; a run that never gives them fails at the end.
  bit [1:0] reset_edges_seen;
  bit       checks_on;
  initial reset_edges_seen = '0;
  always @(posedge clk) if (!rst_n) reset_edges_seen <= {reset_edges_seen[0], 1'b1};
  assign checks_on = reset_edges_seen[1];

  // The specification's reset release, modelled from the pin: the block runs from the second edge
  // with rst_n high; it stops at once when rst_n falls.
  logic [1:0] model_sync_q;
  logic       model_run;
  logic       model_run_d_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_sync_q  <= '0;
      model_run_d_q <= 1'b0;
    end else begin
      model_sync_q  <= {model_sync_q[0], 1'b1};
      model_run_d_q <= model_run;
    end
  end
  assign model_run = model_sync_q[1];

  // adc_valid history: bit j is the valid of the sample taken j+1 edges ago, dropped by a flush
  // at any edge on its way.
  logic [LATENCY-1:0] valid_history_q;
  always_ff @(posedge clk or negedge model_run) begin
    if (!model_run) valid_history_q <= '0;
    else valid_history_q <= {valid_history_q[LATENCY-2:0], adc_valid} & {LATENCY{~flush}};
  end

  // adc_ovr history beside it: bit j is the overrange flag of the sample taken j+1 edges ago.
  logic [LATENCY-1:0] ovr_history_q;
  always_ff @(posedge clk or negedge model_run) begin
    if (!model_run) ovr_history_q <= '0;
    else ovr_history_q <= {ovr_history_q[LATENCY-2:0], adc_ovr};
  end

  // Accepted commits from the loader pins: bits taken while not busy, counted with saturation;
  // a refused load or commit marks the frame bad; a commit taken while not busy restarts both.
  logic [COUNT_W-1:0] host_count_q;
  logic [COUNT_W-1:0] host_count_now;
  logic               host_frame_bad_q;
  logic               host_load_taken;
  logic               host_commit_taken;
  logic               host_refused;
  logic               host_commit_accept;
  assign host_load_taken = coef_load && !coef_busy;
  assign host_commit_taken = coef_commit && !coef_busy;
  assign host_refused = (coef_load || coef_commit) && coef_busy;
  assign host_count_now = (host_load_taken && host_count_q != COUNT_STOP) ?
      host_count_q + COUNT_W'(1) : host_count_q;
  assign host_commit_accept = model_run && host_commit_taken && host_count_now == COUNT_FRAME
      && !host_frame_bad_q;
  always_ff @(posedge clk or negedge model_run) begin
    if (!model_run) begin
      host_count_q     <= '0;
      host_frame_bad_q <= 1'b0;
    end else if (host_commit_taken) begin
      host_count_q     <= '0;
      host_frame_bad_q <= 1'b0;
    end else begin
      host_count_q <= host_count_now;
      if (host_refused) host_frame_bad_q <= 1'b1;
    end
  end

  // marker_q[k]: the swap marker of an accepted commit sits in section k's incoming slot
  // (marker_q[SECTIONS] is the output stage's incoming slot).
  logic [SECTIONS:0] marker_q;
  always_ff @(posedge clk or negedge model_run) begin
    if (!model_run) marker_q <= '0;
    else marker_q <= {marker_q[SECTIONS-1:0], host_commit_accept};
  end

  // Each section's active set, read from the section.
  logic [SECTIONS-1:0][SET_W-1:0] section_active_coef;
  for (genvar section = 0; section < SECTIONS; section++) begin : g_tap
    assign section_active_coef[section] = SET_W'(g_section[section].u_biquad.active_coef_q);
  end

  // Boolean terms of the properties below.
  logic              trigger_quiet;
  logic              marker_in_flight;
  logic [SECTIONS:1] section_out_in_range;
  logic [DATA_W+1:0] output_flags;
  assign trigger_quiet = !rst_n || !model_run || !model_run_d_q;
  assign marker_in_flight = |marker_q[SECTIONS-1:0];
  assign output_flags = {out_data, out_ovr, out_sat};
  logic signed [SAMPLE_W-1:0] section_out_data[SECTIONS+1];
  for (genvar section = 1; section <= SECTIONS; section++) begin : g_range_term
    assign section_out_data[section] = cascade_slot[section].data;
    assign section_out_in_range[section] = section_out_data[section] >= Y_MIN
        && section_out_data[section] <= Y_MAX;
  end
  assign section_out_data[0] = '0;

  // Last clock's active sets, shadow slices and markers, for the epoch properties.
  logic [SECTIONS-1:0][SET_W-1:0] section_active_coef_d_q;
  logic [SECTIONS-1:0][SET_W-1:0] loader_section_shadow_d_q;
  logic [SECTIONS-1:0]            marker_d_q;
  always @(posedge clk) begin
    section_active_coef_d_q   <= section_active_coef;
    loader_section_shadow_d_q <= loader_section_shadow;
    marker_d_q                <= marker_q[SECTIONS-1:0];
  end

  // Fixed latency: out_valid is adc_valid LATENCY clocks earlier, less flushed samples and reset.
  a_latency_fixed :
  assert property (@(posedge clk) disable iff (!checks_on) out_valid == valid_history_q[LATENCY-1])
  else $error("out_valid %b, delayed adc_valid %b", out_valid, valid_history_q[LATENCY-1]);

  // Each output carries its own sample's overrange flag: none is lost, added or moved.
  a_output_tag :
  assert property (@(posedge clk) disable iff (!checks_on)
      out_valid |-> out_ovr == ovr_history_q[LATENCY-1])
  else
    $error(
        "out_ovr %b, overrange of the sample LATENCY clocks earlier %b",
        out_ovr,
        ovr_history_q[LATENCY-1]
    );

  // Every output pin is at its reset value, 0, in reset and in the cycle after release.
  a_outputs_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!checks_on)
      trigger_quiet |-> {out_valid, out_data, out_ovr, out_sat, trig_pulse, coef_busy, coef_error,
                         coef_sdo, sat_sticky} == '0)
  else $error("an output pin is not 0 during reset or in the cycle after release");

  // Trigger: one clock, only with its sample, silent in reset and in the cycle after release.
  a_trigger_single :
  assert property (@(posedge clk) disable iff (!checks_on) trig_pulse |=> !trig_pulse)
  else $error("trig_pulse high two clocks running");
  a_trigger_with_valid :
  assert property (@(posedge clk) disable iff (!checks_on) trig_pulse |-> out_valid)
  else $error("trig_pulse without out_valid");
  a_trigger_silent_in_reset :
  assert property (@(posedge clk) disable iff (!checks_on) trigger_quiet |-> !trig_pulse)
  else $error("trig_pulse during reset or in the cycle after release");

  // Swap marker: issued exactly for an accepted commit on the pins.
  a_swap_on_accept :
  assert property (@(posedge clk) disable iff (!checks_on)
      loader_input_swap_s0 == host_commit_accept)
  else $error("swap marker %b, accepted commit %b", loader_input_swap_s0, host_commit_accept);
  // coef_busy is high exactly while the marker is in a section's incoming slot.
  a_busy_window :
  assert property (@(posedge clk) disable iff (!checks_on) coef_busy == marker_in_flight)
  else $error("coef_busy %b, marker in flight %b", coef_busy, marker_in_flight);

  // The marker rides the slots one section per clock. Section k's active set changes only at the
  // edge that ends the cycle in which the marker is in its incoming slot, k+1 clocks after the
  // marker entered s1, and then takes its shadow slice: every sample in every section sees one set,
  // and all sections swap between the same two input samples.
  for (genvar section = 0; section < SECTIONS; section++) begin : g_epoch
    a_marker_in_slot :
    assert property (@(posedge clk) disable iff (!checks_on)
        cascade_slot[section].swap == marker_q[section])
    else $error("section %0d incoming slot swap %b", section, cascade_slot[section].swap);
    a_epoch_change_only_with_marker :
    assert property (@(posedge clk) disable iff (!checks_on || !model_run)
        section_active_coef[section] != section_active_coef_d_q[section] |-> marker_d_q[section])
    else $error("section %0d active set changed without the swap marker", section);
    a_epoch_loads_shadow :
    assert property (@(posedge clk) disable iff (!checks_on || !model_run)
        marker_d_q[section] |-> section_active_coef[section] == loader_section_shadow_d_q[section])
    else $error("section %0d active set is not its shadow slice after the marker", section);
  end

  // A section's outgoing sample never leaves [Y_MIN, Y_MAX]: a clamp gives the range end, never a
  // value past it, and so the output rounding cannot overflow.
  for (genvar section = 1; section <= SECTIONS; section++) begin : g_range
    a_sample_in_range :
    assert property (@(posedge clk) disable iff (!checks_on)
        cascade_slot[section].valid |-> section_out_in_range[section])
    else $error("section %0d output %h out of range", section - 1, cascade_slot[section].data);
  end

  // Output pins hold their sample while out_valid is low (reset clears them).
  a_output_hold :
  assert property (@(posedge clk) disable iff (!checks_on || !model_run)
      !out_valid && model_run_d_q |-> $stable(
      output_flags
  ))
  else $error("out_data, out_ovr or out_sat changed without out_valid");

  // Cover points, counted and printed at the end so the bench can require them over its cases.
  typedef enum int {
    COVER_SWAP_VALID_S1,
    COVER_SWAP_EMPTY_S1,
    COVER_SWAP_VALID_LAST,
    COVER_SWAP_EMPTY_LAST,
    COVER_FLUSH,
    COVER_FLUSH_SWAP,
    COVER_SATURATED_OUTPUT,
    COVER_TRIGGER,
    COVER_COMMIT_ACCEPTED,
    COVER_COMMIT_REFUSED,
    COVER_LOAD_REFUSED,
    COVER_RESET_IN_FLIGHT,
    COVER_SAT_STICKY_ALL,
    COVER_COUNT
  } cover_point_e;
  // Last clock's rst_n and in-flight samples, for the reset-in-operation cover point.
  logic rst_n_d_q;
  logic in_flight_d_q;
  always @(posedge clk) begin
    rst_n_d_q     <= rst_n;
    in_flight_d_q <= |valid_history_q;
  end

  logic [COVER_COUNT-1:0] cover_now;
  assign cover_now[COVER_SWAP_VALID_S1] = cascade_slot[0].swap && cascade_slot[0].valid;
  assign cover_now[COVER_SWAP_EMPTY_S1] = cascade_slot[0].swap && !cascade_slot[0].valid;
  assign cover_now[COVER_SWAP_VALID_LAST] = cascade_slot[SECTIONS-1].swap
      && cascade_slot[SECTIONS-1].valid;
  assign cover_now[COVER_SWAP_EMPTY_LAST] = cascade_slot[SECTIONS-1].swap
      && !cascade_slot[SECTIONS-1].valid;
  assign cover_now[COVER_FLUSH] = model_run && flush && (|valid_history_q);
  assign cover_now[COVER_FLUSH_SWAP] = model_run && flush && (|marker_q[SECTIONS-1:0]);
  assign cover_now[COVER_SATURATED_OUTPUT] = out_valid && out_sat;
  assign cover_now[COVER_TRIGGER] = trig_pulse;
  assign cover_now[COVER_COMMIT_ACCEPTED] = host_commit_accept;
  assign cover_now[COVER_COMMIT_REFUSED] = model_run && coef_commit && coef_busy;
  assign cover_now[COVER_LOAD_REFUSED] = model_run && coef_load && coef_busy;
  assign cover_now[COVER_RESET_IN_FLIGHT] = !rst_n && rst_n_d_q && in_flight_d_q;
  assign cover_now[COVER_SAT_STICKY_ALL] = &sat_sticky;

  // The simulator runs no action block of a cover property, so the hits are also counted here.
  int unsigned cover_hits[COVER_COUNT];
  initial cover_hits = '{default: 0};
  always @(posedge clk) begin
    if (checks_on) begin
      for (int point = 0; point < COVER_COUNT; point++) begin
        if (cover_now[point]) cover_hits[point] <= cover_hits[point] + 1;
      end
    end
  end

  c_swap_valid_s1 :
  cover property (@(posedge clk) disable iff (!checks_on) cover_now[COVER_SWAP_VALID_S1]);
  c_swap_empty_s1 :
  cover property (@(posedge clk) disable iff (!checks_on) cover_now[COVER_SWAP_EMPTY_S1]);
  c_swap_valid_last :
  cover property (@(posedge clk) disable iff (!checks_on) cover_now[COVER_SWAP_VALID_LAST]);
  c_swap_empty_last :
  cover property (@(posedge clk) disable iff (!checks_on) cover_now[COVER_SWAP_EMPTY_LAST]);
  c_flush :
  cover property (@(posedge clk) disable iff (!checks_on) cover_now[COVER_FLUSH]);
  c_flush_swap :
  cover property (@(posedge clk) disable iff (!checks_on) cover_now[COVER_FLUSH_SWAP]);
  c_saturated_output :
  cover property (@(posedge clk) disable iff (!checks_on) cover_now[COVER_SATURATED_OUTPUT]);
  c_trigger :
  cover property (@(posedge clk) disable iff (!checks_on) cover_now[COVER_TRIGGER]);
  c_commit_accepted :
  cover property (@(posedge clk) disable iff (!checks_on) cover_now[COVER_COMMIT_ACCEPTED]);
  c_commit_refused :
  cover property (@(posedge clk) disable iff (!checks_on) cover_now[COVER_COMMIT_REFUSED]);
  c_load_refused :
  cover property (@(posedge clk) disable iff (!checks_on) cover_now[COVER_LOAD_REFUSED]);
  c_reset_in_flight :
  cover property (@(posedge clk) disable iff (!checks_on) cover_now[COVER_RESET_IN_FLIGHT]);
  c_sat_sticky_all :
  cover property (@(posedge clk) disable iff (!checks_on) cover_now[COVER_SAT_STICKY_ALL]);

  final begin
    cover_point_e point;
    if (!checks_on) $error("%m: never two clock edges with rst_n low, nothing was checked");
    point = point.first();
    for (int index = 0; index < COVER_COUNT; index++) begin
      $display("COVER opah_shaper_checker %s %0d", point.name(), cover_hits[index]);
      point = point.next();
    end
  end

endmodule
