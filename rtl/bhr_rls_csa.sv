// Carry-save adder tree

`include "bhr_assert.svh"

module bhr_rls_csa #(
    parameter int unsigned ROWS  = 3,
    parameter int unsigned WIDTH = 8
) (
    input  logic [ ROWS-1:0][WIDTH-1:0] rows_i,
    output logic [WIDTH-1:0]            sum_o,
    output logic [WIDTH-1:0]            carry_o
);

  // Rows left after one level of 3:2 compressors
  function automatic int unsigned reduce(int unsigned rows);
    return 2 * (rows / 3) + rows % 3;
  endfunction

  function automatic int unsigned rows_at(int unsigned level);
    int unsigned rows;
    rows = ROWS;
    for (int unsigned step = 0; step < level; step++) begin
      rows = reduce(rows);
    end
    return rows;
  endfunction

  // First node of a level in the flat node array
  function automatic int unsigned base_at(int unsigned level);
    int unsigned base;
    base = 0;
    for (int unsigned step = 0; step < level; step++) begin
      base = base + rows_at(step);
    end
    return base;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels;
    levels = 0;
    while (rows_at(
        levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned Levels = level_count();
  localparam int unsigned Nodes = base_at(Levels) + 2;

  logic [Nodes-1:0][WIDTH-1:0] node;

  assign node[ROWS-1:0] = rows_i;

  for (genvar level = 1; level <= Levels; level++) begin : g_level
    localparam int unsigned Before = rows_at(level - 1);
    localparam int unsigned From = base_at(level - 1);
    localparam int unsigned To = base_at(level);
    localparam int unsigned Groups = Before / 3;

    // Compress three rows into a sum and a carry, dropping the carry out of the top bit
    for (genvar group = 0; group < Groups; group++) begin : g_group
      logic [WIDTH-1:0] first;
      logic [WIDTH-1:0] second;
      logic [WIDTH-1:0] third;

      assign first = node[From+3*group];
      assign second = node[From+3*group+1];
      assign third = node[From+3*group+2];

      assign node[To+2*group] = first ^ second ^ third;
      assign node[To+2*group+1] = {
        first[WIDTH-2:0] & second[WIDTH-2:0] |
        first[WIDTH-2:0] & third[WIDTH-2:0] |
        second[WIDTH-2:0] & third[WIDTH-2:0],
        1'b0
      };
    end

    // Pass the rows left over to the next level
    for (genvar rest = 0; rest < Before - 3 * Groups; rest++) begin : g_rest
      assign node[To+2*Groups+rest] = node[From+3*Groups+rest];
    end
  end

  assign sum_o   = node[Nodes-2];
  assign carry_o = node[Nodes-1];

  `BHR_ASSERT_INIT(RowCount_A, ROWS >= 2)
  `BHR_ASSERT_INIT(Width_A, WIDTH >= 2)

endmodule
