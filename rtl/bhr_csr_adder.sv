// Carry-select adder

`include "bhr_assert.svh"

module bhr_csr_adder #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned LOW_W = 16
) (
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    input  logic             carry_i,
    output logic [WIDTH-1:0] sum_o,
    output logic             carry_o
);

  localparam int unsigned HighWidth = WIDTH - LOW_W;

  logic [LOW_W:0] low_sum;
  logic [HighWidth:0] high_sum0;
  logic [HighWidth:0] high_sum1;

  // Add both halves at once
  // The upper half is formed for either carry and picked by the lower half, so that no carry
  // chain runs longer than the wider half.
  assign low_sum = {1'b0, a_i[LOW_W-1:0]} + {1'b0, b_i[LOW_W-1:0]} + (LOW_W + 1)'(carry_i);
  assign high_sum0 = {1'b0, a_i[WIDTH-1:LOW_W]} + {1'b0, b_i[WIDTH-1:LOW_W]};
  assign high_sum1 = {1'b0, a_i[WIDTH-1:LOW_W]} + {1'b0, b_i[WIDTH-1:LOW_W]} + 1'b1;

  // Select the upper half
  assign sum_o[LOW_W-1:0] = low_sum[LOW_W-1:0];
  assign {carry_o, sum_o[WIDTH-1:LOW_W]} = low_sum[LOW_W] ? high_sum1 : high_sum0;

  `BHR_ASSERT_INIT(Split_A, LOW_W > 0 && LOW_W < WIDTH)

endmodule
