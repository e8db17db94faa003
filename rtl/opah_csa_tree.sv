// opah_csa_tree: Wallace-style carry-save reduction of ROWS rows to a sum row and a carry row.
// Each level feeds every full group of three rows through a 3:2 compressor and passes the one or
// two rows left over to the next level, so n rows take about log1.5(n/2) levels. Combinational.
module opah_csa_tree #(
    parameter int ROWS  = 8,
    parameter int WIDTH = 57
) (
    input  logic [ ROWS-1:0][WIDTH-1:0] csa_in_rows,
    output logic [WIDTH-1:0]            csa_sum_row,
    output logic [WIDTH-1:0]            csa_carry_row
);

  // One level turns every group of three rows into two: 3k + r rows become 2k + r.
  function automatic int rows_after_level(input int rows);
    return rows - rows / 3;
  endfunction

  function automatic int rows_at_level(input int rows, input int level);
    int rows_left;
    rows_left = rows;
    for (int step = 0; step < level; step++) begin
      rows_left = rows_after_level(rows_left);
    end
    return rows_left;
  endfunction

  function automatic int level_count(input int rows);
    int rows_left;
    int levels;
    rows_left = rows;
    levels = 0;
    while (rows_left > 2) begin
      rows_left = rows_after_level(rows_left);
      levels++;
    end
    return levels;
  endfunction

  localparam int LEVELS = level_count(ROWS);
  localparam int FINAL_ROWS = rows_at_level(ROWS, LEVELS);

  if (ROWS < 1) begin : g_bad_rows
    $error("opah_csa_tree: ROWS must be at least 1");
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int IN_ROWS = rows_at_level(ROWS, level);
    localparam int GROUPS = IN_ROWS / 3;
    localparam int GROUPED_ROWS = GROUPS + GROUPS + GROUPS;
    localparam int OUT_ROWS = IN_ROWS - GROUPS;

    logic [ IN_ROWS-1:0][WIDTH-1:0] level_in_rows;
    logic [OUT_ROWS-1:0][WIDTH-1:0] level_out_rows;

    if (level == 0) begin : g_first
      assign level_in_rows = csa_in_rows;
    end else begin : g_next
      assign level_in_rows = g_level[level-1].level_out_rows;
    end

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      opah_csa_3to2 #(
          .WIDTH(WIDTH)
      ) u_csa_3to2 (
          .csa_a_row    (level_in_rows[group+group+group]),
          .csa_b_row    (level_in_rows[group+group+group+1]),
          .csa_c_row    (level_in_rows[group+group+group+2]),
          .csa_sum_row  (level_out_rows[group+group]),
          .csa_carry_row(level_out_rows[group+group+1])
      );
    end

    // Rows left over from the groups of three go to the next level unchanged.
    for (genvar rest = 0; rest < IN_ROWS - GROUPED_ROWS; rest++) begin : g_pass
      assign level_out_rows[GROUPS+GROUPS+rest] = level_in_rows[GROUPED_ROWS+rest];
    end
  end

  logic [FINAL_ROWS-1:0][WIDTH-1:0] tree_final_rows;

  if (LEVELS == 0) begin : g_no_level
    assign tree_final_rows = csa_in_rows;
  end else begin : g_last_level
    assign tree_final_rows = g_level[LEVELS-1].level_out_rows;
  end

  assign csa_sum_row = tree_final_rows[0];

  if (FINAL_ROWS == 2) begin : g_two_rows
    assign csa_carry_row = tree_final_rows[1];
  end else begin : g_one_row
    assign csa_carry_row = '0;
  end

endmodule
