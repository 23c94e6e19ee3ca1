// Pipeline delay line

`include "bhr_assert.svh"

module bhr_rls_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1
) (
    input logic clk_i,

    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  logic [WIDTH-1:0] data_q[DEPTH];

  always_ff @(posedge clk_i) begin
    data_q[0] <= data_i;
    for (int unsigned stage = 1; stage < DEPTH; stage++) begin
      data_q[stage] <= data_q[stage-1];
    end
  end

  assign data_o = data_q[DEPTH-1];

  `BHR_ASSERT_INIT(Depth_A, DEPTH >= 1)

endmodule
