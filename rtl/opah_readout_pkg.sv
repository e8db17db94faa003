// opah_readout_pkg: shared constants of the zero-suppressing readout buffer.
// Parameter defaults, derived widths, the stream header's field positions and marker, and the
// default-width descriptor and sample slot that units take as their type parameters' defaults.
package opah_readout_pkg;

  // Parameter defaults, as the specification lists them.
  localparam int DATA_W_DEFAULT = 16;
  localparam int BUF_SAMPLES_DEFAULT = 2048;
  localparam int PRE_MAX_DEFAULT = 255;
  localparam int POST_MAX_DEFAULT = 767;
  localparam int MAX_EVENT_DEFAULT = 1024;
  localparam int DESC_DEPTH_DEFAULT = 16;
  localparam int COUNT_W_DEFAULT = 32;
  localparam int TIME_W_DEFAULT = 48;

  // Stream words are 32 bits; a sample fills one 16-bit half, sign-extended.
  localparam int STREAM_W = 32;
  localparam int HALF_W = 16;

  // Header word fields.
  localparam int HDR_MARKER_LSB = 28;
  localparam int HDR_MARKER_W = 4;
  localparam logic [HDR_MARKER_W-1:0] HDR_MARKER = 4'hA;
  localparam int HDR_TRUNCATED_BIT = 27;
  localparam int HDR_SHORT_BIT = 26;
  localparam int HDR_TRIG_COUNT_LSB = 18;
  localparam int TRIG_COUNT_W = 8;
  localparam int HDR_LENGTH_LSB = 0;
  // Event length in samples, 1 to MAX_EVENT (at most 2047).
  localparam int LEN_W = 11;
  localparam logic [TRIG_COUNT_W-1:0] TRIG_COUNT_MAX = '1;

  // Width of the window_pre and window_post pins: one bit above MAX_EVENT's, so that settings
  // out of range can be driven and are seen to be clamped.
  function automatic int setting_w(input int max_event);
    return $clog2(max_event) + 1;
  endfunction

  // Width that holds 0 to max_value.
  function automatic int value_w(input int max_value);
    return (max_value > 0) ? $clog2(max_value + 1) : 1;
  endfunction

  localparam int ADDR_W_DEFAULT = $clog2(BUF_SAMPLES_DEFAULT);

  // Default-width descriptor of a closed event, as the descriptor FIFO holds it.
  typedef struct packed {
    logic [ADDR_W_DEFAULT-1:0] start;
    logic [LEN_W-1:0]          length;
    logic [TIME_W_DEFAULT-1:0] stamp;
    logic [TRIG_COUNT_W-1:0]   trig_count;
    logic                      truncated;
    logic                      short_history;
  } desc_t;

  // Default-width sample slot s1: the registered input pins and the stamp of their clock.
  typedef struct packed {
    logic                             valid;
    logic                             trig;
    logic signed [DATA_W_DEFAULT-1:0] data;
    logic [TIME_W_DEFAULT-1:0]        stamp;
  } slot_t;

endpackage
