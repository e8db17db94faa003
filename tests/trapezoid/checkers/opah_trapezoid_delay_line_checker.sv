// opah_trapezoid_delay_line_checker: bound to every opah_trapezoid_delay_line. With its own count
// of the samples written since the last restart: the write address is that count, every read is
// exactly delay - 1 behind the write of its clock (the captured delay behind the pointer after the
// edge), no read whose partner would be ignored or served by the bypass, and every partner is the
// sample written delay samples earlier, or 0 before it. Cover points: delay 1, delay DEPTH, a
// partner zeroed after a restart where the RAM still holds an older word.
module opah_trapezoid_delay_line_checker #(
    parameter  int DELAY_MAX = 256,
    parameter  int WIDTH     = 16,
    parameter  int DEPTH     = 256,
    localparam int ADDR_W    = $clog2(DEPTH),
    localparam int DELAY_W   = opah_trapezoid_pkg::value_w(DELAY_MAX)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               line_restart,
    input logic               line_write,
    input logic [  WIDTH-1:0] line_wr_data,
    input logic [DELAY_W-1:0] line_delay,
    input logic [  WIDTH-1:0] line_partner,
    // The RAM's ports as the line drives them.
    input logic [ ADDR_W-1:0] ram_wr_addr,
    input logic               ram_rd_en,
    input logic [ ADDR_W-1:0] ram_rd_addr
);

  // Samples written since the restart, saturating far above any delay.
  localparam int COUNT_W = 32;
  localparam logic [COUNT_W-1:0] COUNT_LIMIT = {1'b0, {(COUNT_W - 1) {1'b1}}};

  logic [COUNT_W-1:0] written_q;
  logic [  WIDTH-1:0] shadow_words     [DEPTH];
  logic [  DEPTH-1:0] shadow_known_q;
  logic [ ADDR_W-1:0] count_address;
  logic [ ADDR_W-1:0] read_expected;
  logic [ ADDR_W-1:0] partner_address;
  logic               partner_real;
  logic [  WIDTH-1:0] partner_expected;

  assign count_address = written_q[ADDR_W-1:0];
  // The prefetch: the next sample's partner, index n + 1 - delay.
  assign read_expected = ADDR_W'(written_q + 1'b1 - COUNT_W'(line_delay));
  assign partner_address = ADDR_W'(written_q - COUNT_W'(line_delay));
  assign partner_real = written_q >= COUNT_W'(line_delay);
  assign partner_expected = partner_real ? shadow_words[partner_address] : '0;

  // The shadow needs no reset: a word is used only once written since the restart.
  always_ff @(posedge clk) begin
    if (line_write && !line_restart) shadow_words[count_address] <= line_wr_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      shadow_known_q <= '0;
    end else if (line_restart) begin
      written_q <= '0;
    end else if (line_write) begin
      if (written_q != COUNT_LIMIT) written_q <= written_q + 1'b1;
      shadow_known_q[count_address] <= 1'b1;
    end
  end

  a_delay_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_write |-> line_delay >= DELAY_W'(1) && int'(line_delay) <= DELAY_MAX)
  else $error("delay line: delay %0d outside 1 .. %0d", line_delay, DELAY_MAX);

  // The write address is the count of samples written since the restart, modulo DEPTH.
  a_write_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_write && !line_restart |-> ram_wr_addr == count_address)
  else $error("delay line: write at %0d, sample %0d since the restart", ram_wr_addr, written_q);

  // Every read is in the clock of a write, at write address + 1 - delay modulo DEPTH.
  a_delay_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_rd_en |-> line_write && !line_restart && ram_rd_addr == read_expected)
  else
    $error(
        "delay line: read at %0d, the write address %0d + 1 - delay %0d is %0d",
        ram_rd_addr,
        count_address,
        line_delay,
        read_expected
    );

  // No read while the next partner is still 0, and none for delay 1 (the bypass has it).
  a_no_idle_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_rd_en |-> line_delay != DELAY_W'(1) && written_q + 1'b1 >= COUNT_W'(line_delay))
  else $error("delay line: a read whose data the line would ignore or take from the bypass");

  a_partner_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_write && !line_restart |-> line_partner == partner_expected)
  else
    $error(
        "delay line: partner of sample %0d is %h, the sample %0d samples earlier %h",
        written_q,
        line_partner,
        line_delay,
        partner_expected
    );

  // ---------------------------------------------------------------------------------------------
  // Cover points of the test plan.

  typedef enum int {
    COVER_DELAY_ONE,
    COVER_DELAY_DEPTH,
    COVER_PARTNER_ZEROED,
    COVER_COUNT
  } cover_point_e;

  logic                   taking;
  logic [COVER_COUNT-1:0] cover_now;
  assign taking = line_write && !line_restart;
  assign cover_now[COVER_DELAY_ONE] = taking && line_delay == DELAY_W'(1) && partner_real;
  assign cover_now[COVER_DELAY_DEPTH] = taking && int'(line_delay) == DEPTH && partner_real;
  assign cover_now[COVER_PARTNER_ZEROED] = taking && !partner_real
      && shadow_known_q[partner_address] && shadow_words[partner_address] != '0;

  int unsigned cover_hits[COVER_COUNT];
  initial cover_hits = '{default: 0};
  always @(posedge clk) begin
    if (rst_n) begin
      for (int point = 0; point < COVER_COUNT; point++) begin
        if (cover_now[point]) cover_hits[point] <= cover_hits[point] + 1;
      end
    end
  end

  c_delay_one :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_DELAY_ONE]);
  c_delay_depth :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_DELAY_DEPTH]);
  c_partner_zeroed :
  cover property (@(posedge clk) disable iff (!rst_n) cover_now[COVER_PARTNER_ZEROED]);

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
