// tb_opah_ram: unit bench of the RAM wrapper and its two implementations at one DEPTH x WIDTH, all
// three driven with the same fixed-seed read/write sequence and every read compared with a
// reference array; the bound checkers watch the same-address rule and the read-data timing.
module tb_opah_ram #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned SEED  = 1
);

  import tb_xorshift_pkg::*;
  import tb_verdict_pkg::*;

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned TILE_WORDS = 256;
  localparam int unsigned TILES = (DEPTH + TILE_WORDS - 1) / TILE_WORDS;
  // The wrapper's own rule: flops at 4,096 bits or fewer.
  localparam bit WRAPPER_FLOPS = DEPTH * WIDTH <= 4096;
  localparam int HALF_PERIOD = 20;
  localparam int DRIVE_DELAY = 2;
  localparam int CHECK_DELAY = 2 * HALF_PERIOD - 2;
  localparam int RANDOM_CYCLES = 6000;
  // With +inject_conflict, the planted same-address read comes this far into the first random phase.
  localparam longint CONFLICT_OFFSET = 3000;
  localparam int RESET_CYCLES = 3;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int DUTS = 3;
  localparam int DUT_FLOPS = 0;
  localparam int DUT_TILES = 1;
  localparam int DUT_WRAPPER = 2;

  logic              clk;
  logic              rst_n;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data [DUTS];

  opah_ram_flop_array #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_flop_array (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data[DUT_FLOPS])
  );

  opah_ram_sky130_tiles #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_sky130_tiles (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data[DUT_TILES])
  );

  opah_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram_1r1w (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data[DUT_WRAPPER])
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // The reference: the words written since the last reset. A flop implementation reads zero for a
  // word not written since reset (its flops reset); the macro's words keep their old contents.
  logic         [WIDTH-1:0] ref_words         [DEPTH];
  bit                       ref_known         [DEPTH];
  // Expected read data of each implementation in the current cycle, and whether it is defined.
  logic         [WIDTH-1:0] expect_data       [ DUTS];
  bit                       expect_defined    [ DUTS];
  bit                       read_pending;
  int unsigned              read_pending_addr;
  int unsigned              last_write_addr;
  bit                       last_write_valid;
  bit                       inject_conflict;
  longint                   cycle;
  longint                   reads_compared;
  longint                   holds_compared;
  longint                   writes_done;
  longint                   write_then_read;
  longint                   tile_reads        [TILES];
  longint                   tile_writes       [TILES];
  bench_verdict             verdict;
  xorshift32                random_source;

  function automatic bit is_flops(int dut);
    return dut == DUT_FLOPS || (dut == DUT_WRAPPER && WRAPPER_FLOPS);
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int part = 0; part < WIDTH; part += 32) begin
      word = WIDTH'({word, random_source.next()});
    end
    return word;
  endfunction

  function automatic string dut_name(int dut);
    case (dut)
      DUT_FLOPS: return "opah_ram_flop_array";
      DUT_TILES: return "opah_ram_sky130_tiles";
      default:   return "opah_ram_1r1w";
    endcase
  endfunction

  task automatic forget_all();
    for (int word = 0; word < int'(DEPTH); word++) ref_known[word] = 1'b0;
    for (int dut = 0; dut < DUTS; dut++) begin
      // After reset the read register of a flop implementation is zero; the macro's output is
      // undefined until the first read.
      expect_data[dut] = '0;
      expect_defined[dut] = is_flops(dut);
    end
    read_pending = 1'b0;
    last_write_valid = 1'b0;
  endtask

  // Near the end of the cycle, after the macro's falling-edge read: every implementation shows
  // the data of the last read, or, without a read in the previous cycle, still the same data.
  task automatic check_outputs();
    string what;
    if (read_pending) what = "read";
    else what = "hold after the read";
    if (read_pending) begin
      for (int dut = 0; dut < DUTS; dut++) begin
        if (ref_known[read_pending_addr]) begin
          expect_data[dut] = ref_words[read_pending_addr];
          expect_defined[dut] = 1'b1;
        end else if (is_flops(dut)) begin
          expect_data[dut] = '0;
          expect_defined[dut] = 1'b1;
        end else begin
          expect_defined[dut] = 1'b0;
        end
      end
    end
    for (int dut = 0; dut < DUTS; dut++) begin
      if (expect_defined[dut] && rd_data[dut] !== expect_data[dut]) begin
        verdict.fail(cycle, $sformatf(
                     "%s: rd_data %h, expected %h (%s of word %0d)",
                     dut_name(
                         dut
                     ),
                     rd_data[dut],
                     expect_data[dut],
                     what,
                     read_pending_addr
                     ));
      end
    end
    if (read_pending && ref_known[read_pending_addr]) begin
      reads_compared++;
      tile_reads[read_pending_addr/TILE_WORDS]++;
    end else if (!read_pending && expect_defined[DUT_TILES]) begin
      holds_compared++;
    end
  endtask

  // One clock: drive just after the rising edge, check just before the next one, then update the
  // reference (a read sees the writes of earlier clocks only).
  task automatic run_cycle(bit write, int unsigned write_addr, bit read, int unsigned read_addr);
    logic [WIDTH-1:0] data;
    data = random_word();
    if (write && read && write_addr == read_addr && !inject_conflict) begin
      $fatal(1, "FAIL tb_opah_ram: bench drew a same-address read and write");
    end
    @(posedge clk);
    #(DRIVE_DELAY);
    wr_en   = write;
    wr_addr = ADDR_W'(write_addr);
    wr_data = data;
    rd_en   = read;
    rd_addr = ADDR_W'(read_addr);
    #(CHECK_DELAY - DRIVE_DELAY);
    check_outputs();
    read_pending = read;
    read_pending_addr = read_addr;
    if (write) begin
      ref_words[write_addr] = data;
      ref_known[write_addr] = 1'b1;
      writes_done++;
      tile_writes[write_addr/TILE_WORDS]++;
    end
    if (read && last_write_valid && read_addr == last_write_addr) write_then_read++;
    last_write_valid = write;
    last_write_addr  = write_addr;
    cycle++;
  endtask

  // Reset asserted in the middle of a clock with traffic, held for RESET_CYCLES clocks with the
  // enables low, released just after a rising edge.
  task automatic reset_mid_run(bit with_traffic);
    @(posedge clk);
    #(DRIVE_DELAY);
    wr_en   = with_traffic;
    wr_addr = ADDR_W'(random_source.below(DEPTH));
    wr_data = random_word();
    rd_en   = with_traffic;
    rd_addr = wr_addr + ADDR_W'(1);
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    #(HALF_PERIOD / 2);
    wr_en = 1'b0;
    rd_en = 1'b0;
    cycle++;
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    forget_all();
    #(CHECK_DELAY - DRIVE_DELAY);
  endtask

  // A read address other than the write address of the same clock.
  function automatic int unsigned read_address(bit write, int unsigned write_addr);
    int unsigned address;
    if (last_write_valid && random_source.below(4) == 0) address = last_write_addr;
    else address = random_source.below(DEPTH);
    if (write && address == write_addr) address = (address + 1) % DEPTH;
    return address;
  endfunction

  task automatic random_phase(int cycles, longint conflict_cycle);
    bit write;
    bit read;
    int unsigned write_addr;
    int unsigned read_addr;
    for (int step = 0; step < cycles; step++) begin
      // Bursts of writes or reads alternate with mixed traffic, so back-to-back runs of each occur.
      case ((step / 64) % 4)
        0: begin
          write = random_source.below(8) != 0;
          read  = random_source.below(4) == 0;
        end
        1: begin
          write = random_source.below(4) == 0;
          read  = random_source.below(8) != 0;
        end
        default: begin
          write = random_source.flip();
          read  = random_source.below(8) < 5;
        end
      endcase
      write_addr = random_source.below(DEPTH);
      read_addr  = read_address(write, write_addr);
      if (inject_conflict && cycle == conflict_cycle) begin
        write = 1'b1;
        read = 1'b1;
        read_addr = write_addr;
      end
      run_cycle(write, write_addr, read, read_addr);
    end
  endtask

  // Every word written in address order, each read back in the next clock while the next is
  // written: back-to-back writes, reads of just-written words, every tile.
  task automatic sweep_write_read_back();
    for (int unsigned word = 0; word <= DEPTH; word++) begin
      run_cycle(word < DEPTH, word, word > 0, word - 1);
    end
  endtask

  // Every word read in descending order, back to back, with no writes.
  task automatic sweep_read();
    for (int word = int'(DEPTH) - 1; word >= 0; word--) begin
      run_cycle(1'b0, 0, 1'b1, word);
    end
  endtask

  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL tb_opah_ram: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin : driver
    longint conflict_cycle;
    string  tiles_text;
    string  wrapper_text;
    verdict = new("tb_opah_ram");
    random_source = new(SEED);
    inject_conflict = $test$plusargs("inject_conflict");
    cycle = 0;
    reads_compared = 0;
    holds_compared = 0;
    writes_done = 0;
    write_then_read = 0;
    for (int tile = 0; tile < int'(TILES); tile++) begin
      tile_reads[tile]  = 0;
      tile_writes[tile] = 0;
    end
    wr_en   = 1'b0;
    rd_en   = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    // From random initial state: a falling edge on rst_n, then a few clocks in reset.
    rst_n   = 1'b1;
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    forget_all();
    // Before anything is written after reset, the macro still holds its power-up contents: reads
    // of them are not compared for the macro, and read zero from the flops.
    run_cycle(1'b0, 0, 1'b1, 0);
    run_cycle(1'b0, 0, 1'b1, DEPTH - 1);
    sweep_write_read_back();
    sweep_read();
    conflict_cycle = cycle + CONFLICT_OFFSET;
    random_phase(RANDOM_CYCLES, conflict_cycle);
    reset_mid_run(1'b1);
    random_phase(RANDOM_CYCLES / 2, -1);
    sweep_write_read_back();
    random_phase(RANDOM_CYCLES / 2, -1);
    run_cycle(1'b0, 0, 1'b0, 0);
    run_cycle(1'b0, 0, 1'b0, 0);
    for (int tile = 0; tile < int'(TILES); tile++) begin
      if (tile_reads[tile] == 0 || tile_writes[tile] == 0) begin
        $fatal(1, "FAIL tb_opah_ram: tile %0d not both written and read", tile);
      end
    end
    if (write_then_read == 0)
      $fatal(1, "FAIL tb_opah_ram: no read of a word written the clock before");
    verdict.require_full_run();
    if (TILES == 1) tiles_text = "tile";
    else tiles_text = "tiles";
    if (WRAPPER_FLOPS) wrapper_text = "flops";
    else wrapper_text = "macro tiles";
    $display(
        "PASS tb_opah_ram: %0d x %0d (%0d %s, wrapper on %s), %0d cycles, %0d writes, %0d reads and %0d holds compared on each of 3 implementations, %0d reads of the word written the clock before, 1 reset mid-run",
        DEPTH, WIDTH, TILES, tiles_text, wrapper_text, cycle, writes_done, reads_compared,
        holds_compared, write_then_read);
    $finish;
  end

endmodule
