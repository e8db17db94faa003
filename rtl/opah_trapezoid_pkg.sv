// opah_trapezoid_pkg: shared constants of the trapezoidal energy filter.
// Parameter defaults, the width rules that make the filter exact (computed in 64-bit arithmetic),
// the setting pin widths, the latency, and the default-width slots that units take as their type
// parameters' defaults.
package opah_trapezoid_pkg;

  // Parameter defaults, as the specification lists them.
  localparam int DATA_W_DEFAULT = 16;
  localparam int RISE_MAX_DEFAULT = 256;
  localparam int FLAT_MAX_DEFAULT = 256;
  localparam int DECAY_W_DEFAULT = 24;
  localparam int DECAY_FRAC_DEFAULT = 8;
  localparam int ENERGY_W_DEFAULT = 24;
  localparam int PEAK_MAX_DEFAULT = 1023;

  // Input stage, comb, accumulator p with the multiply, accumulator s with the scales.
  localparam int LATENCY = 4;

  // The float64 reference is exact only while every s word fits its 53-bit mantissa.
  localparam int S_W_LIMIT = 53;

  // Width that holds 0 to max_value (at least one bit).
  function automatic int value_w(input int max_value);
    return (max_value > 0) ? $clog2(longint'(max_value) + 1) : 1;
  endfunction

  // Width of a setting pin: the narrowest that carries max_value + 1, an out-of-range value.
  function automatic int pin_w(input int max_value);
    return $clog2(longint'(max_value) + 2);
  endfunction

  // a(n) is a difference of two samples, d(n) a difference of two such.
  function automatic int a_w(input int data_w);
    return data_w + 1;
  endfunction

  function automatic int d_w(input int data_w);
    return data_w + 2;
  endfunction

  // p has k taps +1 and k taps -1 on x: abs(p) <= RISE_MAX (2^DATA_W - 1).
  function automatic int p_w(input int data_w, input int rise_max);
    return $clog2(longint'(rise_max) * ((longint'(1) << data_w) - 1) + 1) + 1;
  endfunction

  // abs(Mi d) < 2^(DECAY_W + DATA_W + 1).
  function automatic int md_w(input int decay_w, input int data_w);
    return decay_w + data_w + 2;
  endfunction

  // True range of R = p 2^DECAY_FRAC + Mi d; R is not a register, it is formed in the s adder.
  function automatic int r_w(input int data_w, input int rise_max, input int decay_w,
                             input int decay_frac);
    longint r_max;
    r_max = (longint'(rise_max) << decay_frac) * ((longint'(1) << data_w) - 1) +
        ((longint'(1) << decay_w) - 1) * ((longint'(1) << (data_w + 1)) - 2);
    return $clog2(r_max + 1) + 1;
  endfunction

  // 2^DECAY_FRAC times the bound of sum abs(h) over every legal k, m and M.
  function automatic longint hsum_max(input int rise_max, input int flat_max, input int decay_w,
                                      input int decay_frac);
    longint decay_word_max;
    longint fall_term;
    decay_word_max = (longint'(1) << decay_w) - 1;
    fall_term = (longint'(rise_max) - 1) << decay_frac;
    if (fall_term > decay_word_max) begin
      decay_word_max = fall_term;
    end
    return longint'(rise_max) * (2 * decay_word_max + ((longint'(flat_max) + 1) << decay_frac));
  endfunction

  // abs(S) <= 2^(DATA_W-1) HSUM_MAX < 2^(S_W-1).
  function automatic int s_w(input int data_w, input int rise_max, input int flat_max,
                             input int decay_w, input int decay_frac);
    return data_w + $clog2(hsum_max(rise_max, flat_max, decay_w, decay_frac) + 1);
  endfunction

  // Beyond this shift of whole bits of s every output is 0.
  function automatic int shift_max(input int data_w, input int rise_max, input int flat_max,
                                   input int decay_w, input int decay_frac);
    return s_w(data_w, rise_max, flat_max, decay_w, decay_frac) - decay_frac - 1;
  endfunction

  // Width of a scale's total shift, shift + fraction bits: holds every value of a shift_w-bit
  // shift plus frac, and is wider than the shift, so that widening the shift is never a no-op.
  function automatic int total_shift_w(input int shift_w, input int frac);
    int total_w;
    total_w = value_w((1 << shift_w) - 1 + frac);
    return (total_w > shift_w) ? total_w : shift_w + 1;
  endfunction

  // Words of a delay line: the smallest power of two at or above its largest delay, at least 2.
  function automatic int line_depth(input int delay_max);
    return 1 << $clog2((delay_max > 2) ? delay_max : 2);
  endfunction

  localparam int D_W_DEFAULT = d_w(DATA_W_DEFAULT);
  localparam int MD_W_DEFAULT = md_w(DECAY_W_DEFAULT, DATA_W_DEFAULT);
  localparam int S_W_DEFAULT = s_w(
      DATA_W_DEFAULT, RISE_MAX_DEFAULT, FLAT_MAX_DEFAULT, DECAY_W_DEFAULT, DECAY_FRAC_DEFAULT
  );
  localparam int SHIFT_W_DEFAULT = value_w(
      shift_max(
          DATA_W_DEFAULT, RISE_MAX_DEFAULT, FLAT_MAX_DEFAULT, DECAY_W_DEFAULT, DECAY_FRAC_DEFAULT)
  );

  // Default-width slot s1: the registered sample x(n) and its trigger.
  typedef struct packed {
    logic                             valid;
    logic                             trig;
    logic signed [DATA_W_DEFAULT-1:0] data;
  } slot1_t;

  // Default-width slot s2: the comb output d(n).
  typedef struct packed {
    logic                          valid;
    logic                          trig;
    logic signed [D_W_DEFAULT-1:0] data;
  } slot2_t;

  // Default-width slot s3: the pole-zero product Mi d(n) (its p is the accumulator's state).
  typedef struct packed {
    logic                           valid;
    logic                           trig;
    logic signed [MD_W_DEFAULT-1:0] data;
  } slot3_t;

endpackage
