// opah_pileup_pkg: shared constants of the pile-up rejector.
// Parameter defaults, the derived widths of the setting pins and the record line, the decision
// latency, the per-clock record and the default-width slot that units take as their type default.
package opah_pileup_pkg;

  // Parameter defaults, as the specification lists them.
  localparam int WINDOW_MAX_DEFAULT = 1023;
  localparam int HOLDOFF_MAX_DEFAULT = 1023;
  localparam int COUNT_W_DEFAULT = 32;
  localparam int TIME_W_DEFAULT = 48;

  // The constant L: a decision is on the pins POST + DECISION_LAT clocks after its trigger
  // (input stage, slot s2, the line's read register, the decision registers).
  localparam int DECISION_LAT = 4;

  // Width that holds 0 to max_value (at least one bit).
  function automatic int value_w(input int max_value);
    return (max_value > 0) ? $clog2(max_value + 1) : 1;
  endfunction

  // Width of a clamped setting's pin: one bit more than the value needs, so that values above the
  // maximum can be driven and are seen to be clamped.
  function automatic int pin_w(input int max_value);
    return $clog2(max_value + 1) + 1;
  endfunction

  // The line holds POST + 1 records at the largest POST, so the record read POST behind the write
  // pointer is never the one written in the same clock.
  function automatic int line_depth(input int window_max);
    return window_max + 1;
  endfunction

  // One record per clock: a trigger (not in a flush clock), its pre flag, the clock was dead, and
  // time_clear was high in it (for the stamp count on the read side).
  typedef struct packed {
    logic trig;
    logic pre;
    logic dead;
    logic tclear;
  } record_t;

  localparam int RECORD_W = $bits(record_t);

  // Default-width slot s1 and s2: a registered pins clock, a restart (first clock after reset or a
  // flush), the pins of the clock, and the time base value of a restart clock.
  typedef struct packed {
    logic                      live;
    logic                      restart;
    logic                      trig;
    logic                      veto;
    logic                      tclear;
    logic                      status_clear;
    logic                      counters_clear;
    logic [TIME_W_DEFAULT-1:0] stamp;
  } slot_t;

endpackage
