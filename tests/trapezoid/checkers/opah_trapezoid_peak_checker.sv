// opah_trapezoid_peak_checker: bound to every opah_trapezoid_peak. Its own capture state from the
// specification's table, on the sample in s3: the energy sample's load in its own s3 cycle, the
// event and its pile-up flag at the next edge, none otherwise; a flush drops the pending capture.
// Cover points: peak_delay 0, pile-up, a trigger on the energy sample, an event after a gap while
// pending, a flush with a capture pending.
module opah_trapezoid_peak_checker #(
    parameter  int PEAK_MAX     = 1023,
    localparam int PEAK_COUNT_W = opah_trapezoid_pkg::value_w(PEAK_MAX)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    input_all_flush_s1,
    input logic [PEAK_COUNT_W-1:0] settings_peak_delay,
    input logic                    mult_peak_valid_s3,
    input logic                    mult_peak_trig_s3,
    input logic                    peak_scale_load_s3,
    input logic                    peak_out_valid_s4,
    input logic                    peak_out_pileup_s4
);

  logic                    pending_q;
  logic [PEAK_COUNT_W-1:0] remaining_q;
  logic                    mark_q;
  logic                    gap_q;
  logic                    take;
  logic                    event_now;
  logic                    event_pileup_now;

  assign take = mult_peak_valid_s3 && !input_all_flush_s1;
  always_comb begin
    event_now = 1'b0;
    event_pileup_now = 1'b0;
    if (take) begin
      if (pending_q) begin
        event_now = remaining_q == PEAK_COUNT_W'(1);
        event_pileup_now = mark_q || mult_peak_trig_s3;
      end else begin
        event_now = mult_peak_trig_s3 && settings_peak_delay == '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q   <= 1'b0;
      remaining_q <= '0;
      mark_q      <= 1'b0;
      gap_q       <= 1'b0;
    end else if (input_all_flush_s1) begin
      pending_q <= 1'b0;
      mark_q    <= 1'b0;
      gap_q     <= 1'b0;
    end else if (take) begin
      if (pending_q) begin
        if (remaining_q == PEAK_COUNT_W'(1)) begin
          pending_q <= 1'b0;
          mark_q    <= 1'b0;
          gap_q     <= 1'b0;
        end else begin
          remaining_q <= remaining_q - PEAK_COUNT_W'(1);
          mark_q      <= mark_q || mult_peak_trig_s3;
        end
      end else if (mult_peak_trig_s3 && settings_peak_delay != '0) begin
        pending_q   <= 1'b1;
        remaining_q <= settings_peak_delay;
        mark_q      <= 1'b0;
        gap_q       <= 1'b0;
      end
    end else if (pending_q && !mult_peak_valid_s3) begin
      gap_q <= 1'b1;
    end
  end

  // The energy scale loads exactly with the energy sample in s3.
  a_peak_load :
  assert property (@(posedge clk) disable iff (!rst_n) peak_scale_load_s3 == event_now)
  else $error("peak: energy load %b, the capture table gives %b", peak_scale_load_s3, event_now);

  a_peak_event :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> peak_out_valid_s4 == $past(
      event_now
  ))
  else
    $error("peak: energy_valid %b, the capture table gave %b", peak_out_valid_s4, $past(event_now));

  a_peak_pileup :
  assert property (@(posedge clk) disable iff (!rst_n) event_now |=> peak_out_pileup_s4 == $past(
      event_pileup_now
  ))
  else
    $error(
        "peak: energy_pileup %b, the capture table gave %b",
        peak_out_pileup_s4,
        $past(
            event_pileup_now
        )
    );

  a_peak_pileup_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !event_now |=> $stable(peak_out_pileup_s4))
  else $error("peak: energy_pileup changed without an event");

  // ---------------------------------------------------------------------------------------------
  // Cover points of the test plan.

  typedef enum int {
    COVER_PEAK_DELAY_ZERO,
    COVER_PILEUP,
    COVER_TRIG_ON_ENERGY_SAMPLE,
    COVER_EVENT_AFTER_GAP,
    COVER_FLUSH_PENDING,
    COVER_COUNT
  } cover_point_e;

  logic [COVER_COUNT-1:0] cover_now;
  assign cover_now[COVER_PEAK_DELAY_ZERO] = event_now && !pending_q;
  assign cover_now[COVER_PILEUP] = event_now && event_pileup_now;
  assign cover_now[COVER_TRIG_ON_ENERGY_SAMPLE] = event_now && pending_q && mult_peak_trig_s3;
  assign cover_now[COVER_EVENT_AFTER_GAP] = event_now && pending_q && gap_q;
  assign cover_now[COVER_FLUSH_PENDING] = input_all_flush_s1 && pending_q;

  int unsigned cover_hits[COVER_COUNT];
  initial cover_hits = '{default: 0};
  always @(posedge clk) begin
    if (rst_n) begin
      for (int point = 0; point < COVER_COUNT; point++) begin
        if (cover_now[point]) cover_hits[point] <= cover_hits[point] + 1;
      end
    end
  end

  c_peak_delay_zero :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_PEAK_DELAY_ZERO]);
  c_pileup :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_PILEUP]);
  c_trig_on_energy_sample :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_TRIG_ON_ENERGY_SAMPLE]);
  c_event_after_gap :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_EVENT_AFTER_GAP]);
  c_flush_pending :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_FLUSH_PENDING]);

  final begin
    cover_point_e point;
    string scope;
    string name;
    // The checker instance's path; cover names as the cover properties', c_<point>.
    scope = $sformatf("%m");
    point = point.first();
    for (int index = 0; index < COVER_COUNT; index++) begin
      name = point.name();
      $display("COVER %s c_%s %0d", scope, name.substr(6, name.len() - 1).tolower(),
               cover_hits[index]);
      point = point.next();
    end
  end

endmodule
