// opah_coef_loader: serial coefficient loader: shadow chain, saturating bit counter, commit check.
// An accepted commit issues the swap marker and freezes the shadow set for the SECTIONS clocks the
// marker takes to pass the cascade; a wrong count, or a load or commit while busy, sets coef_error.
module opah_coef_loader #(
    parameter int  COEF_W     = opah_pkg::COEF_W_DEFAULT,
    parameter int  COEF_FRAC  = opah_pkg::COEF_FRAC_DEFAULT,
    parameter int  SECTIONS   = opah_pkg::SECTIONS_DEFAULT,
    parameter type coef_set_t = opah_pkg::coef_set_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     coef_load,
    input  logic                     coef_data,
    input  logic                     coef_commit,
    input  logic                     status_clear,
    output logic                     coef_sdo,
    output logic                     coef_busy,
    output logic                     coef_error,
    output logic                     loader_input_swap_s0,
    output coef_set_t [SECTIONS-1:0] loader_section_shadow
);

  localparam int FRAME_BITS = opah_pkg::frame_bits(SECTIONS, COEF_W);
  // The counter stops one past a full frame, so any longer frame still reads as too long.
  localparam int COUNT_W = $clog2(FRAME_BITS + 2);
  localparam logic [COUNT_W-1:0] COUNT_FRAME = COUNT_W'(FRAME_BITS);
  localparam logic [COUNT_W-1:0] COUNT_OVER = COUNT_W'(FRAME_BITS + 1);
  // Unity passthrough: b0 = 1.0, every other word 0; the reset contents of every section's slice.
  localparam coef_set_t PASSTHROUGH_SET = '{b0: COEF_W'(1) <<< COEF_FRAC, default: '0};
  localparam logic [FRAME_BITS-1:0] PASSTHROUGH_FRAME = {SECTIONS{PASSTHROUGH_SET}};

  if ($bits(loader_section_shadow) != FRAME_BITS) begin : g_frame_width_check
    $error("opah_coef_loader: coef_set_t must be WORDS_PER_SECTION words of COEF_W bits");
  end

  logic      [FRAME_BITS-1:0] shadow_chain_q;
  logic      [   COUNT_W-1:0] bit_count_q;
  logic                       frame_bad_q;
  // Thermometer code of the busy cycles left; bit 0 is coef_busy.
  logic      [  SECTIONS-1:0] busy_cycles_q;

  logic                       host_load_take;
  logic                       host_commit_take;
  logic                       host_request_refused;
  logic                       host_commit_accept;
  logic                       loader_error_set;
  logic      [   COUNT_W-1:0] bit_count_with_load;
  // Shadow chain as coefficient sets: section 0, sent first, sits at the top of the chain.
  coef_set_t [  SECTIONS-1:0] shadow_sets_top_first;

  assign coef_busy = busy_cycles_q[0];
  assign coef_sdo = shadow_chain_q[FRAME_BITS-1];

  // While the marker is in flight the shadow set must not move: busy refuses loads and commits.
  assign host_load_take = coef_load & ~coef_busy;
  assign host_commit_take = coef_commit & ~coef_busy;
  assign host_request_refused = coef_busy & (coef_load | coef_commit);

  // Load and commit in one clock: the bit is counted first and the commit checks that count.
  always_comb begin
    if (host_load_take && (bit_count_q != COUNT_OVER)) begin
      bit_count_with_load = bit_count_q + COUNT_W'(1);
    end else begin
      bit_count_with_load = bit_count_q;
    end
  end

  assign host_commit_accept = host_commit_take & (bit_count_with_load == COUNT_FRAME) & ~frame_bad_q;
  assign loader_input_swap_s0 = host_commit_accept;
  assign loader_error_set = (host_commit_take & ~host_commit_accept) | host_request_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_chain_q <= PASSTHROUGH_FRAME;
    end else if (host_load_take) begin
      shadow_chain_q <= {shadow_chain_q[FRAME_BITS-2:0], coef_data};
    end
  end

  // Every commit seen while not busy starts a new frame, accepted or not.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_count_q <= '0;
    end else if (host_load_take || host_commit_take) begin
      bit_count_q <= host_commit_take ? '0 : bit_count_with_load;
    end
  end

  // A refused bit leaves a hole in the frame, so its commit must fail.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_bad_q <= 1'b0;
    end else if (host_commit_take || host_request_refused) begin
      frame_bad_q <= host_request_refused;
    end
  end

  // Busy from the clock after the commit for one clock per section the marker still has to reach.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles_q <= '0;
    end else if (host_commit_accept || coef_busy) begin
      busy_cycles_q <= host_commit_accept ? '1 : SECTIONS'({1'b0, busy_cycles_q} >> 1);
    end
  end

  assign shadow_sets_top_first = shadow_chain_q;
  for (genvar section = 0; section < SECTIONS; section++) begin : g_shadow_slice
    assign loader_section_shadow[section] = shadow_sets_top_first[SECTIONS-1-section];
  end

  opah_sticky #(
      .WIDTH(1)
  ) u_error_sticky (
      .clk         (clk),
      .rst_n       (rst_n),
      .sticky_set  (loader_error_set),
      .sticky_clear(status_clear),
      .sticky_flags(coef_error)
  );

endmodule
