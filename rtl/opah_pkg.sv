// opah_pkg: shared constants of the opah-shaper pulse shaper.
// Widths come from the module parameters; this package holds the defaults, the frame layout, the
// latency and accumulator-width rules, the Booth sign constant and the default-width sample slot
// and coefficient set that units take as their type parameters' defaults.
package opah_pkg;

  // Parameter defaults, as the specification lists them.
  localparam int DATA_W_DEFAULT = 16;
  localparam int COEF_W_DEFAULT = 27;
  localparam int COEF_FRAC_DEFAULT = 24;
  localparam int SECTIONS_DEFAULT = 3;
  localparam int GUARD_W_DEFAULT = 17;

  // Coefficient words per section, in frame order b0, b1, b2, a1, a2.
  localparam int WORDS_PER_SECTION = 5;

  // Input stage and output stage each add one register to the sections' one each.
  function automatic int latency(input int sections);
    return sections + 2;
  endfunction

  function automatic int frame_bits(input int sections, input int coef_w);
    return sections * WORDS_PER_SECTION * coef_w;
  endfunction

  // Exact sum of five COEF_W x SAMPLE_W products plus the rounding constant: each product is at most
  // 2^(COEF_W+SAMPLE_W-2) in magnitude, so the sum stays below 2^(COEF_W+SAMPLE_W+1).
  function automatic int acc_width(input int coef_w, input int sample_w);
    return coef_w + sample_w + 2;
  endfunction

  // Merged sign-extension constant of one opah_booth_pp multiply, modulo 2^prod_w.
  function automatic logic [127:0] booth_sign_const(input int mcand_w, input int mplier_w,
                                                    input int prod_w);
    logic [127:0] sign_const;
    sign_const = '0;
    for (int digit = 0; digit < (mplier_w + 1) / 2; digit++) begin
      sign_const = sign_const - (128'd1 << (mcand_w + digit + digit));
    end
    return sign_const & ~({128{1'b1}} << prod_w);
  endfunction

  // Default-width sample slot: what a sample carries between units. The data field is the
  // internal format, DATA_W integer and GUARD_W fraction bits; flags are meaningful with valid only.
  localparam int SAMPLE_W_DEFAULT = DATA_W_DEFAULT + GUARD_W_DEFAULT;

  typedef struct packed {
    logic                               valid;
    logic                               swap;
    logic                               ovr;
    logic                               sat;
    logic signed [SAMPLE_W_DEFAULT-1:0] data;
  } slot_t;

  // Default-width active or shadow coefficient set of one section, Q2.24, b0 in the top bits.
  typedef struct packed {
    logic signed [COEF_W_DEFAULT-1:0] b0;
    logic signed [COEF_W_DEFAULT-1:0] b1;
    logic signed [COEF_W_DEFAULT-1:0] b2;
    logic signed [COEF_W_DEFAULT-1:0] a1;
    logic signed [COEF_W_DEFAULT-1:0] a2;
  } coef_set_t;

endpackage
