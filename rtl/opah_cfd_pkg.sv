// opah_cfd_pkg: shared constants of the constant-fraction timing discriminator.
// Parameter defaults, the derived widths that keep c(n), the re-arm level and the divider's
// remainder exact, the latencies, the arming state and the default-width sample slot that units
// take as their type parameter's default.
package opah_cfd_pkg;

  // Parameter defaults, as the specification lists them.
  localparam int DATA_W_DEFAULT = 16;
  localparam int DELAY_MAX_DEFAULT = 32;
  localparam int FRACTION_W_DEFAULT = 8;
  localparam int FINE_W_DEFAULT = 10;
  localparam int WINDOW_MAX_DEFAULT = 255;
  localparam int MISSED_W_DEFAULT = 16;
  localparam int TIME_W_DEFAULT = 48;

  // Crossing sample on the pins to cfd_trig: input stage, slot s2, the cfd_trig flop.
  localparam int TRIG_LATENCY = 3;

  // cfd_trig to time_valid: one divider stage a clock, one quotient bit a stage.
  function automatic int time_latency(input int fine_w);
    return fine_w;
  endfunction

  // Width that holds 0 to max_value (at least one bit).
  function automatic int value_w(input int max_value);
    return (max_value > 0) ? $clog2(max_value + 1) : 1;
  endfunction

  // Width of a clamped setting's pin: one bit more than the value needs, so that values above the
  // maximum can be driven and are seen to be clamped.
  function automatic int pin_w(input int max_value);
    return $clog2(max_value + 1) + 1;
  endfunction

  // thr - hyst with thr signed and hyst unsigned, both DATA_W: down to -2^DATA_W - 2^(DATA_W-1) + 1.
  function automatic int level_w(input int data_w);
    return data_w + 2;
  endfunction

  // c(n) = k x'(n) - 2^FRACTION_W x'(n-D) lies strictly inside +-2^(DATA_W+FRACTION_W).
  function automatic int c_w(input int data_w, input int fraction_w);
    return data_w + fraction_w + 1;
  endfunction

  localparam int C_W_DEFAULT = c_w(DATA_W_DEFAULT, FRACTION_W_DEFAULT);

  // The divisor d = c(n-1) - c(n) is below 2^C_W, unsigned; the non-restoring remainder lies in
  // [-d, d), signed and one bit wider.
  function automatic int den_w(input int c_width);
    return c_width;
  endfunction

  function automatic int rem_w(input int c_width);
    return c_width + 1;
  endfunction

  // Radix-4 Booth digits of the multiplier {0, k}, FRACTION_W + 1 bits.
  function automatic int booth_digits(input int fraction_w);
    return (fraction_w + 2) / 2;
  endfunction

  // Carry-save tree rows of c(n): the Booth rows, their hot-one row, the negated delayed term and
  // one constant row.
  function automatic int tree_rows(input int fraction_w);
    return booth_digits(fraction_w) + 3;
  endfunction

  // Arming state; WAIT is the reset and flush state, neither armed nor re-armable.
  typedef enum logic [1:0] {
    ARM_WAIT  = 2'd0,
    ARM_READY = 2'd1,
    ARM_ARMED = 2'd2
  } arm_state_e;

  // Default-width sample slot s1 and s2: valid, flush and clear of the slot's cycle, the sample as
  // on the pins and the time base value of its pins cycle.
  typedef struct packed {
    logic                             valid;
    logic                             flush;
    logic                             clear;
    logic signed [DATA_W_DEFAULT-1:0] data;
    logic [TIME_W_DEFAULT-1:0]        stamp;
  } slot_t;

endpackage
