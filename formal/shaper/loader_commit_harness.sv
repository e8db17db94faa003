// loader_commit_harness: formal harness on opah_coef_loader: the commit check, coef_error, coef_busy
// and the shadow chain, from the specification's Coefficient loader and Reset, flush, status. The
// harness counts the loads and refusals itself and sees the unit only at its ports.
module loader_commit_harness #(
    parameter int COEF_W = 6,
    parameter int COEF_FRAC = 3,
    parameter int SECTIONS = 1,
    // 1: also prove that the unit's bit counter and bad mark equal the harness's own count and
    // refusal flag, so that k-induction closes at a small depth (abc pdr needs no such help)
    parameter bit LEMMAS = 0
) (
    input logic clk,
    input logic rst_n,
    input logic coef_load,
    input logic coef_data,
    input logic coef_commit,
    input logic status_clear
);

  // Frame layout as the specification defines it: SECTIONS x 5 words of COEF_W bits.
  localparam int WORDS = 5;
  localparam int SLICE_W = WORDS * COEF_W;
  localparam int FRAME_BITS = SECTIONS * SLICE_W;
  // Enough for "more than a frame", FRAME_BITS + 1, where the harness count stops.
  localparam int LOADS_W = $clog2(FRAME_BITS + 2) + 1;
  localparam logic [LOADS_W-1:0] LOADS_FRAME = LOADS_W'(FRAME_BITS);
  localparam logic [LOADS_W-1:0] LOADS_MORE = LOADS_W'(FRAME_BITS + 1);
  // Reset set of one section: b0 = 1.0, every other word 0.
  localparam logic [SLICE_W-1:0] PASSTHROUGH_SLICE = {
    COEF_W'(1) << COEF_FRAC, {(SLICE_W - COEF_W) {1'b0}}
  };
  localparam logic [FRAME_BITS-1:0] PASSTHROUGH_FRAME = {SECTIONS{PASSTHROUGH_SLICE}};

  typedef struct packed {
    logic signed [COEF_W-1:0] b0;
    logic signed [COEF_W-1:0] b1;
    logic signed [COEF_W-1:0] b2;
    logic signed [COEF_W-1:0] a1;
    logic signed [COEF_W-1:0] a2;
  } coef_set_t;

  logic                     coef_sdo;
  logic                     coef_busy;
  logic                     coef_error;
  logic                     loader_input_swap_s0;
  coef_set_t [SECTIONS-1:0] loader_section_shadow;

  opah_coef_loader #(
      .COEF_W    (COEF_W),
      .COEF_FRAC (COEF_FRAC),
      .SECTIONS  (SECTIONS),
      .coef_set_t(coef_set_t)
  ) u_coef_loader (
      .clk                  (clk),
      .rst_n                (rst_n),
      .coef_load            (coef_load),
      .coef_data            (coef_data),
      .coef_commit          (coef_commit),
      .status_clear         (status_clear),
      .coef_sdo             (coef_sdo),
      .coef_busy            (coef_busy),
      .coef_error           (coef_error),
      .loader_input_swap_s0 (loader_input_swap_s0),
      .loader_section_shadow(loader_section_shadow)
  );

  // The shadow chain as the specification lays it out: section k's slice at
  // [FRAME_BITS-1-k x SLICE_W -: SLICE_W], the first bit sent at the top.
  logic [FRAME_BITS-1:0] chain_seen;
  for (genvar section = 0; section < SECTIONS; section++) begin : g_chain
    assign chain_seen[FRAME_BITS-1-section*SLICE_W-:SLICE_W] = loader_section_shadow[section];
  end

  // Harness history registers. Their initial values hold in the first proof step only; the first
  // step is forced into reset, so the unit's own state starts unconstrained and reset must clear it.
  logic                  started_q = 1'b0;
  logic                  rst_n_d1_q = 1'b0;
  // Loads taken since the previous commit seen while not busy (or since reset), stopping at "more".
  logic [   LOADS_W-1:0] loads_taken_q = '0;
  // A load or commit was refused since the previous commit seen while not busy (or since reset).
  logic                  refused_since_q = 1'b0;
  // Bit k: a commit was accepted k + 1 clocks ago.
  logic [  SECTIONS-1:0] accepted_ago_q = '0;
  logic                  error_event_d1_q = 1'b0;
  logic                  error_d1_q = 1'b0;
  logic                  clear_d1_q = 1'b0;
  logic                  load_taken_d1_q = 1'b0;
  logic                  busy_d1_q = 1'b0;
  logic                  data_d1_q = 1'b0;
  logic [FRAME_BITS-1:0] chain_d1_q = '0;

  // What the specification says happens this clock, from the harness's own history.
  logic                  busy_expected;
  logic                  load_taken;
  logic                  commit_seen;
  logic                  request_refused;
  logic [   LOADS_W-1:0] loads_with_this;
  logic                  accept_expected;
  logic                  error_event;

  // Busy in exactly the SECTIONS clocks after an accepted commit; nothing is busy in reset.
  assign busy_expected = rst_n && (|accepted_ago_q);
  assign load_taken = rst_n && coef_load && !busy_expected;
  assign commit_seen = rst_n && coef_commit && !busy_expected;
  assign request_refused = rst_n && busy_expected && (coef_load || coef_commit);
  // A load in the commit's clock counts towards that commit.
  assign loads_with_this = loads_taken_q + LOADS_W'(load_taken);
  assign accept_expected = commit_seen && (loads_with_this == LOADS_FRAME) && !refused_since_q;
  // Every commit seen and not accepted, and every refused load or commit.
  assign error_event = (commit_seen && !accept_expected) || request_refused;

  always_ff @(posedge clk) begin
    started_q        <= 1'b1;
    rst_n_d1_q       <= rst_n;
    error_event_d1_q <= error_event;
    error_d1_q       <= coef_error;
    clear_d1_q       <= status_clear;
    load_taken_d1_q  <= load_taken;
    busy_d1_q        <= busy_expected;
    data_d1_q        <= coef_data;
    chain_d1_q       <= chain_seen;
    if (!rst_n) begin
      loads_taken_q   <= '0;
      refused_since_q <= 1'b0;
      accepted_ago_q  <= '0;
    end else begin
      if (commit_seen) begin
        loads_taken_q   <= '0;
        refused_since_q <= 1'b0;
      end else begin
        if (load_taken && (loads_taken_q != LOADS_MORE)) begin
          loads_taken_q <= loads_taken_q + LOADS_W'(1);
        end
        if (request_refused) begin
          refused_since_q <= 1'b1;
        end
      end
      // the cast keeps the low SECTIONS bits, so SECTIONS = 1 needs no special case
      accepted_ago_q <= SECTIONS'({accepted_ago_q, accept_expected});
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    // a commit is accepted (the swap marker) exactly when the harness's commit check says so
    a_accept_exact : assert (loader_input_swap_s0 == accept_expected);
    // coef_busy exactly in the SECTIONS clocks after an accepted commit, low in reset
    a_busy_exact : assert (coef_busy == busy_expected);
    // every rejected commit and every refused load or commit raises coef_error in the next clock
    if (rst_n && error_event_d1_q) begin
      a_error_raised : assert (coef_error);
    end
    // and only those do: otherwise coef_error holds, or falls on a status_clear (an event wins)
    if (rst_n) begin
      a_error_next : assert (coef_error == (error_event_d1_q || (error_d1_q && !clear_d1_q)));
    end else begin
      a_error_reset : assert (!coef_error);
    end
    // the shadow chain holds the reset set in reset and in the first clock after it
    if (!rst_n || !rst_n_d1_q) begin
      a_chain_reset : assert (chain_seen == PASSTHROUGH_FRAME);
    end
    if (rst_n && rst_n_d1_q) begin
      // the chain moves only on a taken load, and never while busy
      if (!load_taken_d1_q) begin
        a_chain_holds : assert (chain_seen == chain_d1_q);
      end
      if (busy_d1_q) begin
        a_chain_frozen_busy : assert (chain_seen == chain_d1_q);
      end
      // a taken load shifts coef_data in at the bottom; the first bit sent ends at the top
      if (load_taken_d1_q) begin
        a_chain_shift : assert (chain_seen == {chain_d1_q[FRAME_BITS-2:0], data_d1_q});
      end
    end
    // readback: coef_sdo is the far end of the chain
    a_sdo_far_end : assert (coef_sdo == chain_seen[FRAME_BITS-1]);
  end

  // Induction lemmas, read by name from the unit: its bit counter is the harness's load count, its bad
  // mark is "refused since the previous commit" (out of reset: in a reset clock the unit's flops read
  // 0 while the harness's are cleared at the edge). The harness count never passes "more".
  if (LEMMAS) begin : g_lemmas
    always_comb begin
      l_loads_bounded : assert (loads_taken_q <= LOADS_MORE);
      if (rst_n) begin
        l_count : assert (LOADS_W'(u_coef_loader.bit_count_q) == loads_taken_q);
        l_bad : assert (u_coef_loader.frame_bad_q == refused_since_q);
      end
    end
  end

  // Reachability of the interesting cases (cover task): an accepted commit, a commit rejected with
  // the count stopped at "more", a refused load, a clear racing an error event, and a commit
  // accepted with the frame's last load in its clock.
  always_comb begin
    if (rst_n) begin
      c_accept : cover (accept_expected);
      c_saturated_reject : cover (commit_seen && (loads_taken_q == LOADS_MORE));
      c_refused_load : cover (coef_load && busy_expected);
      c_clear_race : cover (status_clear && error_event);
      c_accept_with_load : cover (accept_expected && load_taken);
    end
  end

endmodule
