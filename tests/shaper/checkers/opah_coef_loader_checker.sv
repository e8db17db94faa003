// opah_coef_loader_checker: handshake and invariant assertions of the serial coefficient loader.
// Bound to every opah_coef_loader by tests/shaper/checkers/opah_control_binds.sv, with the unit's widths;
// the shadow sets arrive as plain vectors (b0 in the top bits), so no type crosses the bind.
module opah_coef_loader_checker #(
    parameter  int COEF_W     = opah_pkg::COEF_W_DEFAULT,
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
  assert property (@(posedge clk) disable iff (!rst_n) coef_busy == (|accepted_history_q))
  else $error("coef_busy is not high exactly SECTIONS cycles after an accepted commit");

  a_busy_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      loader_input_swap_s0 |=> coef_busy [* SECTIONS] ##1 !coef_busy)
  else $error("coef_busy run after an accepted commit is not SECTIONS cycles");

  a_swap_only_when_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) loader_input_swap_s0 == commit_accepted)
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
  assert property (@(posedge clk) disable iff (!rst_n)
      (commit_refused || commit_rejected) |-> !loader_input_swap_s0)
  else $error("a refused or rejected commit issued the swap marker");

  a_chain_frozen_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) coef_busy |=> $stable(shadow_chain_q))
  else $error("the shadow chain changed in a busy cycle");

  a_count_frozen_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) coef_busy |=> $stable(bit_count_q))
  else $error("the bit counter changed in a busy cycle");

  a_chain_shift :
  assert property (@(posedge clk) disable iff (!rst_n) shift_accepted |=> shadow_chain_q == {$past(
      shadow_chain_q[FRAME_BITS-2:0]
  ), $past(
      coef_data
  )})
  else $error("an accepted load did not shift coef_data into the chain");

  a_chain_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !shift_accepted |=> $stable(shadow_chain_q))
  else $error("the shadow chain changed without an accepted load");

  a_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) int'(bit_count_q) <= FRAME_BITS + 1)
  else $error("bit counter %0d above FRAME_BITS + 1", bit_count_q);

  a_count_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_seen |=> bit_count_q == 0 && !frame_bad_q)
  else $error("counter or bad mark did not restart after a commit seen while not busy");

  a_refusal_marks_bad :
  assert property (@(posedge clk) disable iff (!rst_n)
      (load_refused || commit_refused) |=> frame_bad_q)
  else $error("a refused load or commit did not mark the frame bad");

  a_error_on_rejection :
  assert property (@(posedge clk) disable iff (!rst_n)
      (commit_rejected || load_refused || commit_refused) |=> coef_error)
  else $error("coef_error did not rise on a rejected or refused request");

  a_error_only_on_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(commit_rejected || load_refused || commit_refused) && !coef_error |=> !coef_error)
  else $error("coef_error rose without a rejection or refusal");

  a_error_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_clear && !(commit_rejected || load_refused || commit_refused) |=> !coef_error)
  else $error("status_clear did not clear coef_error");

  a_sdo_is_msb :
  assert property (@(posedge clk) disable iff (!rst_n) coef_sdo == shadow_chain_q[FRAME_BITS-1])
  else $error("coef_sdo is not the shadow chain MSB");

  for (genvar section = 0; section < SECTIONS; section++) begin : g_slice
    a_shadow_slice :
    assert property (@(posedge clk) disable iff (!rst_n)
        loader_section_shadow[section] == shadow_chain_q[FRAME_BITS-1-section*SLICE_W-:SLICE_W])
    else $error("loader_section_shadow[%0d] is not its frame slice", section);
  end

endmodule
