// energy_harness: formal harness on opah_trapezoid for the energy events, in pin terms. The harness
// keeps its own capture from the pins: the samples that reach the output (the latency rule), each
// with its trigger, in order; a trigger on such a sample with no capture pending starts one, the
// sample peak_delay of them later is the energy sample, triggers in between mark pile-up; a flush
// or reset drops a pending capture. energy_valid is exactly the harness's event.
module energy_harness #(
    parameter int DATA_W = 8,
    parameter int RISE_MAX = 8,
    parameter int FLAT_MAX = 8,
    parameter int DECAY_W = 12,
    parameter int DECAY_FRAC = 4,
    parameter int ENERGY_W = 12,
    parameter int PEAK_MAX = 31,
    localparam int SHIFT_MAX = opah_trapezoid_pkg::shift_max(
        DATA_W, RISE_MAX, FLAT_MAX, DECAY_W, DECAY_FRAC
    ),
    localparam int RISE_PIN_W = opah_trapezoid_pkg::pin_w(RISE_MAX),
    localparam int FLAT_PIN_W = opah_trapezoid_pkg::pin_w(FLAT_MAX),
    localparam int SHIFT_PIN_W = opah_trapezoid_pkg::pin_w(SHIFT_MAX),
    localparam int PEAK_PIN_W = opah_trapezoid_pkg::pin_w(PEAK_MAX),
    localparam int PEAK_COUNT_W = opah_trapezoid_pkg::value_w(PEAK_MAX)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic signed [     DATA_W-1:0] in_data,
    input logic                          in_valid,
    input logic                          in_trig,
    input logic                          flush,
    input logic                          status_clear,
    input logic        [ RISE_PIN_W-1:0] rise,
    input logic        [ FLAT_PIN_W-1:0] flat,
    input logic        [    DECAY_W-1:0] decay,
    input logic        [SHIFT_PIN_W-1:0] trap_shift,
    input logic        [SHIFT_PIN_W-1:0] energy_shift,
    input logic        [ PEAK_PIN_W-1:0] peak_delay
);

  localparam int LATENCY = opah_trapezoid_pkg::LATENCY;
  localparam int RESET_SPAN = LATENCY + 2;
  localparam logic [PEAK_PIN_W-1:0] PEAK_LIMIT = PEAK_PIN_W'(PEAK_MAX);

  logic signed [  DATA_W-1:0] trap_data;
  logic                       trap_valid;
  logic                       trap_sat;
  logic                       energy_valid;
  logic signed [ENERGY_W-1:0] energy;
  logic                       energy_sat;
  logic                       energy_pileup;
  logic                       config_error;
  logic                       trig_orphan;

  opah_trapezoid #(
      .DATA_W    (DATA_W),
      .RISE_MAX  (RISE_MAX),
      .FLAT_MAX  (FLAT_MAX),
      .DECAY_W   (DECAY_W),
      .DECAY_FRAC(DECAY_FRAC),
      .ENERGY_W  (ENERGY_W),
      .PEAK_MAX  (PEAK_MAX)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_data      (in_data),
      .in_valid     (in_valid),
      .in_trig      (in_trig),
      .flush        (flush),
      .status_clear (status_clear),
      .rise         (rise),
      .flat         (flat),
      .decay        (decay),
      .trap_shift   (trap_shift),
      .energy_shift (energy_shift),
      .peak_delay   (peak_delay),
      .trap_data    (trap_data),
      .trap_valid   (trap_valid),
      .trap_sat     (trap_sat),
      .energy_valid (energy_valid),
      .energy       (energy),
      .energy_sat   (energy_sat),
      .energy_pileup(energy_pileup),
      .config_error (config_error),
      .trig_orphan  (trig_orphan)
  );

  // Pin histories, bit i (entry i) the pin of cycle c - 1 - i; initial values hold in the first
  // proof step only, which is forced into reset.
  logic                                      started_q = 1'b0;
  logic [  RESET_SPAN-1:0]                   rst_n_hist_q = '0;
  logic [     LATENCY-1:0]                   valid_hist_q = '0;
  logic [     LATENCY-1:0]                   trig_hist_q = '0;
  logic [     LATENCY-1:0]                   flush_hist_q = '0;
  logic [     LATENCY-1:0][PEAK_COUNT_W-1:0] delay_hist_q = '0;
  // The working peak_delay as the pins set it: the last capture's clamped pins.
  logic [PEAK_COUNT_W-1:0]                   delay_q = '0;
  // The harness's capture: pending, the samples still to come (the energy sample included) and
  // the pile-up mark.
  logic                                      pending_q = 1'b0;
  logic [PEAK_COUNT_W-1:0]                   remaining_q = '0;
  logic                                      mark_q = 1'b0;

  logic                                      capture_ok;
  logic                                      capture_ok_d1;
  logic                                      capture_now;
  logic [PEAK_COUNT_W-1:0]                   delay_now;
  logic                                      sample_out;
  logic                                      sample_trig;
  logic [PEAK_COUNT_W-1:0]                   sample_delay;
  logic                                      event_now;
  logic                                      event_pileup;
  logic                                      pending_next;
  logic [PEAK_COUNT_W-1:0]                   remaining_next;
  logic                                      mark_next;

  // The block registers the pins of cycle t when rst_n was high in t - 2 .. t; it captures the
  // settings from the first such cycle after a reset and from every such flush cycle.
  assign capture_ok = rst_n && rst_n_hist_q[0] && rst_n_hist_q[1];
  assign capture_ok_d1 = rst_n_hist_q[0] && rst_n_hist_q[1] && rst_n_hist_q[2];
  assign capture_now = capture_ok && (flush || !capture_ok_d1);
  assign delay_now = !capture_now ? delay_q :
      (peak_delay > PEAK_LIMIT) ? PEAK_COUNT_W'(PEAK_MAX) : peak_delay[PEAK_COUNT_W-1:0];

  // The sample of cycle t = c - LATENCY reaches the output in cycle c (the latency rule), with the
  // trigger and the working peak_delay of its own cycle.
  assign sample_out = valid_hist_q[LATENCY-1] && (&rst_n_hist_q) && rst_n &&
      !flush_hist_q[LATENCY-1] && !flush_hist_q[LATENCY-2] && !flush_hist_q[LATENCY-3];
  assign sample_trig = trig_hist_q[LATENCY-1];
  assign sample_delay = delay_hist_q[LATENCY-1];

  always_comb begin
    pending_next   = pending_q;
    remaining_next = remaining_q;
    mark_next      = mark_q;
    event_now      = 1'b0;
    event_pileup   = 1'b0;
    if (sample_out) begin
      if (!pending_q) begin
        if (sample_trig) begin
          if (sample_delay == '0) begin
            event_now = 1'b1;
          end else begin
            pending_next   = 1'b1;
            remaining_next = sample_delay;
            mark_next      = 1'b0;
          end
        end
      end else if (remaining_q == PEAK_COUNT_W'(1)) begin
        event_now    = 1'b1;
        event_pileup = mark_q || sample_trig;
        pending_next = 1'b0;
      end else begin
        remaining_next = remaining_q - PEAK_COUNT_W'(1);
        mark_next      = mark_q || sample_trig;
      end
    end
  end

  always_ff @(posedge clk) begin
    started_q    <= 1'b1;
    rst_n_hist_q <= {rst_n_hist_q[RESET_SPAN-2:0], rst_n};
    valid_hist_q <= {valid_hist_q[LATENCY-2:0], in_valid};
    trig_hist_q  <= {trig_hist_q[LATENCY-2:0], in_trig};
    flush_hist_q <= {flush_hist_q[LATENCY-2:0], flush};
    delay_hist_q <= {delay_hist_q[LATENCY-2:0], delay_now};
    delay_q      <= delay_now;
    // A reset, or a flush two cycles back (its dropped samples would reach the output from this
    // cycle on), drops the pending capture; no sample reaches the output meanwhile.
    if (!rst_n || flush_hist_q[1]) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= pending_next;
    end
    remaining_q <= remaining_next;
    mark_q      <= mark_next;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Cover points (cover tasks): the cases the proof speaks of occur.
  logic                    start_now;
  logic [PEAK_COUNT_W-1:0] start_delay_q = '0;
  logic                    gap_q = 1'b0;

  assign start_now = sample_out && !pending_q && sample_trig && (sample_delay != '0);

  always_ff @(posedge clk) begin
    if (start_now) begin
      start_delay_q <= sample_delay;
      gap_q         <= 1'b0;
    end else if (pending_q && !sample_out) begin
      gap_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q) begin
      c_event_delay_0 : cover (event_now && !pending_q);
      c_event_delay_max :
      cover (event_now && pending_q && start_delay_q == PEAK_COUNT_W'(PEAK_MAX));
      c_event_pileup : cover (event_now && event_pileup && mark_q);
      c_trig_on_energy_sample : cover (event_now && pending_q && sample_trig);
      c_event_after_gap : cover (event_now && pending_q && gap_q);
      c_flush_drops_pending : cover (rst_n && flush_hist_q[1] && pending_q);
      c_reset_drops_pending : cover (!rst_n && pending_q);
    end
  end

  always_comb begin
    // exactly one event per captured trigger, with the trapezoid output of the sample peak_delay
    // samples later; none else
    a_energy_event : assert (energy_valid == event_now);
    if (energy_valid) begin
      a_energy_pileup : assert (energy_pileup == event_pileup);
    end
  end

endmodule
