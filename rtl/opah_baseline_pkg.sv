// opah_baseline_pkg: shared constants of the baseline restorer.
// Parameter defaults, the width functions of the setting pins and the running sum, the pipeline
// depth beyond the admission line, and the default-width slots that units take as their type
// parameters' defaults.
package opah_baseline_pkg;

  // Parameter defaults, as the specification lists them.
  localparam int DATA_W_DEFAULT = 16;
  localparam int AVG_LOG2_MAX_DEFAULT = 10;
  localparam int PRE_GUARD_MAX_DEFAULT = 31;
  localparam int HOLD_MAX_DEFAULT = 1023;
  // 164 us at 25 MHz: longer than any pulse of the channel stays beyond T outside its trigger's
  // hold, so only a moved baseline runs the shut counter out.
  localparam int SHUT_LIMIT_DEFAULT = 4096;
  // A shut counter of at most 20 bits.
  localparam int SHUT_LIMIT_MAX = 1 << 20;

  // Input stage, decision slot and output registers: out_valid follows in_valid by G + 3 clocks.
  localparam int LATENCY_EXTRA = 3;

  // Width that holds 0 to max_value (at least one bit).
  function automatic int value_w(input int max_value);
    return (max_value > 0) ? $clog2(longint'(max_value) + 1) : 1;
  endfunction

  // Width of a clamped setting's pin: one bit more than the value needs, so that values above the
  // maximum can be driven and are seen to be clamped.
  function automatic int pin_w(input int max_value);
    return value_w(max_value) + 1;
  endfunction

  // The running sum of up to 2^AVG_LOG2_MAX samples, and the baseline S 2^(A-N) with A fraction
  // bits, both lie in [-2^(DATA_W-1+A), (2^(DATA_W-1) - 1) 2^A].
  function automatic int s_w(input int data_w, input int avg_log2_max);
    return data_w + avg_log2_max;
  endfunction

  // Default-width slot s1: the registered sample and the trigger of its clock.
  typedef struct packed {
    logic                             valid;
    logic                             trig;
    logic signed [DATA_W_DEFAULT-1:0] data;
  } slot1_t;

  // Default-width line entry and decision slot s2: the slot with its admit mark.
  typedef struct packed {
    logic                             valid;
    logic                             trig;
    logic                             admit;
    logic signed [DATA_W_DEFAULT-1:0] data;
  } slot2_t;

endpackage
