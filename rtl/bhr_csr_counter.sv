// Saturating event counter

`include "bhr_assert.svh"

module bhr_csr_counter #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned STEP_W = 1
) (
    input logic clk_i,
    input logic rst_ni,  // verilator lint_off SYNCASYNCNET // disable iff of the assertions samples the reset

    input  logic [STEP_W-1:0] step_i,
    output logic [ WIDTH-1:0] count_o
);

  logic [STEP_W-1:0] step_q;
  logic [ WIDTH-1:0] count_q;
  logic [ WIDTH-1:0] count_d;
  logic [   WIDTH:0] sum;

  // Register the step
  // The events arrive from other units, and the 32-bit add with its clamp fills a cycle alone.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= step_i;
    end
  end

  // Add the step and clamp on carry out
  assign sum = {1'b0, count_q} + (WIDTH + 1)'(step_q);
  assign count_d = sum[WIDTH] ? '1 : sum[WIDTH-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;

  // Check counting
  `BHR_ASSERT_INIT(StepFits_A, STEP_W < WIDTH)
  `BHR_ASSERT_KNOWN(StepKnown_A, step_i)
  `BHR_ASSERT(Saturated_A, &count_q |=> &count_q)
  `BHR_ASSERT(NeverDown_A, count_q >= $past(count_q))
  `BHR_ASSERT(StepTaken_A, !(&count_q) && step_q != '0 |=> count_q != $past(count_q))

endmodule
