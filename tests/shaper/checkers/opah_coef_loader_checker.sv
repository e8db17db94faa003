// opah_coef_loader_checker: handshake and invariant assertions of the serial coefficient loader.
// Bound to every opah_coef_loader by tests/shaper/checkers/opah_control_binds.sv, with the unit's widths;
// the shadow sets arrive as plain vectors (b0 in the top bits), so no type crosses the bind.
module opah_coef_loader_checker #(
    parameter  int COEF_W     = opah_pkg::COEF_W_DEFAULT,
    parameter  int COEF_FRAC  = opah_pkg::COEF_FRAC_DEFAULT,
    parameter  int SECTIONS   = opah_pkg::SECTIONS_DEFAULT,
    localparam int FRAME_BITS = opah_pkg::frame_bits(SECTIONS, COEF_W),
    localparam int SLICE_W    = opah_pkg::WORDS_PER_SECTION * COEF_W,
    localparam int COUNT_W    = $clog2(FRAME_BITS + 2)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               coef_load,
    input logic                               coef_data,
    input logic                               coef_commit,
    input logic                               status_clear,
    input logic                               coef_sdo,
    input logic                               coef_busy,
    input logic                               coef_error,
    input logic                               loader_input_swap_s0,
    input logic [  SECTIONS-1:0][SLICE_W-1:0] loader_section_shadow,
    input logic [FRAME_BITS-1:0]              shadow_chain_q,
    input logic [   COUNT_W-1:0]              bit_count_q,
    input logic                               frame_bad_q
);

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

  // What the specification says the unit must do this cycle, from its own state and pins.
  logic load_refused;
  logic commit_refused;
  logic shift_accepted;
  logic commit_seen;
  logic commit_accepted;
  logic commit_rejected;
  int   count_with_this_bit;

  assign load_refused = coef_load && coef_busy;
  assign commit_refused = coef_commit && coef_busy;
  assign shift_accepted = coef_load && !coef_busy;
  assign commit_seen = coef_commit && !coef_busy;
  // The saturating counter stops at FRAME_BITS + 1, so one more bit on top of it is still no match.
  assign count_with_this_bit = int'(bit_count_q) + (shift_accepted ? 1 : 0);
  assign commit_accepted = commit_seen && (count_with_this_bit == FRAME_BITS) && !frame_bad_q;
  assign commit_rejected = commit_seen && !commit_accepted;

  // History of accepted commits: coef_busy must equal "accepted in one of the last SECTIONS cycles".
  logic [SECTIONS-1:0] accepted_history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) accepted_history_q <= '0;
    // the cast keeps the low SECTIONS bits, so SECTIONS = 1 needs no special case
    else
      accepted_history_q <= SECTIONS'({accepted_history_q, loader_input_swap_s0});
  end

  a_busy_exact :
  assert property (@(posedge clk) disable iff (checks_off) coef_busy == (|accepted_history_q))
  else $error("coef_busy is not high exactly SECTIONS cycles after an accepted commit");

  a_busy_run :
  assert property (@(posedge clk) disable iff (checks_off)
      loader_input_swap_s0 |=> coef_busy [* SECTIONS] ##1 !coef_busy)
  else $error("coef_busy run after an accepted commit is not SECTIONS cycles");

  a_swap_only_when_accepted :
  assert property (@(posedge clk) disable iff (checks_off) loader_input_swap_s0 == commit_accepted)
  else
    $error(
        "swap marker %0b, but the commit check says %0b (count %0d, bad %0b, busy %0b)",
        loader_input_swap_s0,
        commit_accepted,
        count_with_this_bit,
        frame_bad_q,
        coef_busy
    );

  a_no_swap_on_refusal :
  assert property (@(posedge clk) disable iff (checks_off)
      (commit_refused || commit_rejected) |-> !loader_input_swap_s0)
  else $error("a refused or rejected commit issued the swap marker");

  a_chain_frozen_while_busy :
  assert property (@(posedge clk) disable iff (checks_off) coef_busy |=> $stable(shadow_chain_q))
  else $error("the shadow chain changed in a busy cycle");

  a_count_frozen_while_busy :
  assert property (@(posedge clk) disable iff (checks_off) coef_busy |=> $stable(bit_count_q))
  else $error("the bit counter changed in a busy cycle");

  a_chain_shift :
  assert property (@(posedge clk) disable iff (checks_off) shift_accepted |=> shadow_chain_q == {$past(
      shadow_chain_q[FRAME_BITS-2:0]
  ), $past(
      coef_data
  )})
  else $error("an accepted load did not shift coef_data into the chain");

  a_chain_holds :
  assert property (@(posedge clk) disable iff (checks_off) !shift_accepted |=> $stable(
      shadow_chain_q
  ))
  else $error("the shadow chain changed without an accepted load");

  a_count_saturates :
  assert property (@(posedge clk) disable iff (checks_off) int'(bit_count_q) <= FRAME_BITS + 1)
  else $error("bit counter %0d above FRAME_BITS + 1", bit_count_q);

  a_count_restart :
  assert property (@(posedge clk) disable iff (checks_off)
      commit_seen |=> bit_count_q == 0 && !frame_bad_q)
  else $error("counter or bad mark did not restart after a commit seen while not busy");

  a_refusal_marks_bad :
  assert property (@(posedge clk) disable iff (checks_off)
      (load_refused || commit_refused) |=> frame_bad_q)
  else $error("a refused load or commit did not mark the frame bad");

  a_error_on_rejection :
  assert property (@(posedge clk) disable iff (checks_off)
      (commit_rejected || load_refused || commit_refused) |=> coef_error)
  else $error("coef_error did not rise on a rejected or refused request");

  a_error_only_on_event :
  assert property (@(posedge clk) disable iff (checks_off)
      !(commit_rejected || load_refused || commit_refused) && !coef_error |=> !coef_error)
  else $error("coef_error rose without a rejection or refusal");

  a_error_clear :
  assert property (@(posedge clk) disable iff (checks_off)
      status_clear && !(commit_rejected || load_refused || commit_refused) |=> !coef_error)
  else $error("status_clear did not clear coef_error");

  a_sdo_is_msb :
  assert property (@(posedge clk) disable iff (checks_off) coef_sdo == shadow_chain_q[FRAME_BITS-1])
  else $error("coef_sdo is not the shadow chain MSB");

  // Twins of the loader_commit proof (formal/shaper/loader_commit_harness.sv): the commit check,
  // coef_error, coef_busy and the shadow chain against this checker's own history: loads and
  // refusals are counted here from the pins, busy comes from the accepted commits, and the chain is
  // seen through loader_section_shadow laid out as the specification's frame.
  localparam int LOADS_W = $clog2(FRAME_BITS + 2) + 1;
  localparam logic [LOADS_W-1:0] LOADS_FRAME = LOADS_W'(FRAME_BITS);
  localparam logic [LOADS_W-1:0] LOADS_MORE = LOADS_W'(FRAME_BITS + 1);
  localparam logic [SLICE_W-1:0] PASSTHROUGH_SLICE = {
    COEF_W'(1) << COEF_FRAC, {(SLICE_W - COEF_W) {1'b0}}
  };
  localparam logic [FRAME_BITS-1:0] PASSTHROUGH_FRAME = {SECTIONS{PASSTHROUGH_SLICE}};

  // Loads taken since the previous commit seen while not busy (or reset), stopping at "more"; a
  // load or commit refused since then; bit k of spec_accepted_ago_q: accepted k + 1 clocks ago.
  logic [   LOADS_W-1:0] spec_loads_taken_q;
  logic                  spec_refused_since_q;
  logic [  SECTIONS-1:0] spec_accepted_ago_q;
  logic                  spec_busy;
  logic                  spec_load_taken;
  logic                  spec_commit_seen;
  logic                  spec_request_refused;
  logic [   LOADS_W-1:0] spec_loads_with_this;
  logic                  spec_accept;
  logic                  spec_error_event;
  logic [FRAME_BITS-1:0] chain_seen;

  assign spec_busy = |spec_accepted_ago_q;
  assign spec_load_taken = coef_load && !spec_busy;
  assign spec_commit_seen = coef_commit && !spec_busy;
  assign spec_request_refused = spec_busy && (coef_load || coef_commit);
  // a load in the commit's clock counts towards that commit
  assign spec_loads_with_this = spec_loads_taken_q + LOADS_W'(spec_load_taken);
  assign spec_accept = spec_commit_seen && (spec_loads_with_this == LOADS_FRAME) &&
      !spec_refused_since_q;
  assign spec_error_event = (spec_commit_seen && !spec_accept) || spec_request_refused;

  for (genvar section = 0; section < SECTIONS; section++) begin : g_chain_seen
    assign chain_seen[FRAME_BITS-1-section*SLICE_W-:SLICE_W] = loader_section_shadow[section];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_loads_taken_q   <= '0;
      spec_refused_since_q <= 1'b0;
      spec_accepted_ago_q  <= '0;
    end else begin
      if (spec_commit_seen) begin
        spec_loads_taken_q   <= '0;
        spec_refused_since_q <= 1'b0;
      end else begin
        if (spec_load_taken && (spec_loads_taken_q != LOADS_MORE)) begin
          spec_loads_taken_q <= spec_loads_taken_q + LOADS_W'(1);
        end
        if (spec_request_refused) spec_refused_since_q <= 1'b1;
      end
      spec_accepted_ago_q <= SECTIONS'({spec_accepted_ago_q, spec_accept});
    end
  end

  a_accept_exact :
  assert property (@(posedge clk) disable iff (checks_off) loader_input_swap_s0 == spec_accept)
  else
    $error(
        "swap marker %0b, but %0d loads were taken since the last commit (refused since: %0b)",
        loader_input_swap_s0,
        spec_loads_with_this,
        spec_refused_since_q
    );

  a_busy_after_accept :
  assert property (@(posedge clk) disable iff (checks_off) coef_busy == spec_busy)
  else $error("coef_busy %0b, but accepted commits say %0b", coef_busy, spec_busy);

  a_error_raised :
  assert property (@(posedge clk) disable iff (checks_off) spec_error_event |=> coef_error)
  else $error("a rejected commit or a refused request did not raise coef_error");

  a_error_next :
  assert property (@(posedge clk) disable iff (checks_off) 1'b1 |=> coef_error == ($past(
      spec_error_event
  ) || ($past(
      coef_error
  ) && !$past(
      status_clear
  ))))
  else $error("coef_error is not the last error event or the held flag less the clear");

  a_shadow_holds :
  assert property (@(posedge clk) disable iff (checks_off) !spec_load_taken |=> $stable(chain_seen))
  else $error("the shadow sets moved without a taken load");

  a_shadow_frozen_busy :
  assert property (@(posedge clk) disable iff (checks_off) spec_busy |=> $stable(chain_seen))
  else $error("the shadow sets moved while busy");

  a_shadow_shift :
  assert property (@(posedge clk) disable iff (checks_off) spec_load_taken |=> chain_seen == {$past(
      chain_seen[FRAME_BITS-2:0]
  ), $past(
      coef_data
  )})
  else $error("a taken load did not shift coef_data into the shadow sets' frame");

  a_sdo_far_end :
  assert property (@(posedge clk) disable iff (checks_off) coef_sdo == chain_seen[FRAME_BITS-1])
  else $error("coef_sdo is not the far end of the shadow sets' frame");

  // Flops with an asynchronous reset that is already low at time zero take it at the first rising
  // edge; the falling-edge check starts after that edge.
  bit clock_started;
  initial clock_started = 1'b0;
  always @(posedge clk) clock_started <= 1'b1;

  // In reset: the reset set in the shadow, not busy, no error, no marker. Sampled at the falling
  // edge, half a cycle after any rising edge.
  logic loader_at_reset_values;
  assign loader_at_reset_values = (chain_seen == PASSTHROUGH_FRAME) && !coef_busy && !coef_error &&
      !loader_input_swap_s0;

  a_loader_reset :
  assert property (@(negedge clk) disable iff (!clock_started) !rst_n |-> loader_at_reset_values)
  else $error("loader not at its reset values during reset");

  // Also where rst_n rises, so a reset pulse that lies between two clock edges is checked too.
  a_loader_reset_end :
  assert property (@(posedge rst_n) disable iff (!clock_started) loader_at_reset_values)
  else $error("loader not at its reset values at the end of a reset");

  for (genvar section = 0; section < SECTIONS; section++) begin : g_slice
    a_shadow_slice :
    assert property (@(posedge clk) disable iff (checks_off)
        loader_section_shadow[section] == shadow_chain_q[FRAME_BITS-1-section*SLICE_W-:SLICE_W])
    else $error("loader_section_shadow[%0d] is not its frame slice", section);
  end

endmodule
