// Parallel-prefix adder

`include "bhr_assert.svh"

module bhr_prefix_add #(
    parameter int unsigned WIDTH = 24
) (
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    input  logic             carry_i,
    output logic [WIDTH-1:0] sum_o,
    output logic             carry_o
);

  // Position 0 holds the carry in, and position j + 1 bit j of the operands
  localparam int unsigned Positions = WIDTH + 1;
  localparam int unsigned Levels = $clog2(Positions);

  // Keep every level of the prefix
  // Synthesis otherwise rebuilds the network as a chain of full adders, which its own estimate of
  // the layout accepts but the timing report of the whole design does not.
  (* keep *)logic [Levels:0][Positions-1:0] group_generate;
  // verilator lint_off UNUSEDSIGNAL // the last level needs no group propagate
  (* keep *)logic [Levels:0][Positions-1:0] group_propagate;
  // verilator lint_on UNUSEDSIGNAL

  assign group_generate[0]  = {a_i & b_i, carry_i};
  assign group_propagate[0] = {a_i ^ b_i, 1'b0};

  // Combine each position with the last position of the block below it
  for (genvar level = 0; level < Levels; level++) begin : g_level
    for (genvar position = 0; position < Positions; position++) begin : g_position
      if ((position >> level) % 2 == 1) begin : g_combine
        localparam int unsigned Below = ((position >> level) << level) - 1;

        assign group_generate[level+1][position] = group_generate[level][position] ||
            group_propagate[level][position] && group_generate[level][Below];
        assign group_propagate[level+1][position] = group_propagate[level][position] &&
            group_propagate[level][Below];
      end else begin : g_pass
        assign group_generate[level+1][position]  = group_generate[level][position];
        assign group_propagate[level+1][position] = group_propagate[level][position];
      end
    end
  end

  assign sum_o   = a_i ^ b_i ^ group_generate[Levels][WIDTH-1:0];
  assign carry_o = group_generate[Levels][WIDTH];

  `BHR_ASSERT_INIT(Width_A, WIDTH >= 1)

endmodule
