// Saturating event counter

`include "bhr_assert.svh"

module bhr_csr_counter #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned STEP_W = 1,
    parameter int unsigned DELAY  = 2,
    parameter int unsigned LOW_W  = 16
) (
    input logic clk_i,
    input logic rst_ni,  // verilator lint_off SYNCASYNCNET // disable iff of the assertions samples the reset

    input  logic [STEP_W-1:0] step_i,
    input  logic              clear_i,
    output logic [ WIDTH-1:0] count_o
);

  logic [STEP_W-1:0] step_q  [DELAY+1];
  logic [STEP_W-1:0] step;
  logic [ WIDTH-1:0] count_q;
  logic [ WIDTH-1:0] count_d;
  logic [ WIDTH-1:0] sum;
  logic              carry;

  // Delay the step
  assign step_q[0] = step_i;

  for (genvar stage = 0; stage < DELAY; stage++) begin : g_delay
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        step_q[stage+1] <= '0;
      end else begin
        step_q[stage+1] <= step_q[stage];
      end
    end
  end

  assign step = step_q[DELAY];

  // Add the step and clamp on carry out
  bhr_csr_adder #(
      .WIDTH(WIDTH),
      .LOW_W(LOW_W)
  ) u_add (
      .a_i    (count_q),
      .b_i    (WIDTH'(step)),
      .carry_i(1'b0),
      .sum_o  (sum),
      .carry_o(carry)
  );

  // Clear to the step of this cycle
  // A clear keeps the event whose step is added in its own cycle, because that event is one
  // that a read completing after the clear must still see.
  always_comb begin
    if (clear_i) begin
      count_d = WIDTH'(step);
    end else if (carry) begin
      count_d = '1;
    end else begin
      count_d = sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o = count_q;

  // Check counting
`ifndef SYNTHESIS
  logic [  WIDTH:0] exact_sum;
  logic [WIDTH-1:0] exact_count;

  assign exact_sum   = {1'b0, count_q} + (WIDTH + 1)'(step);
  assign exact_count = clear_i ? WIDTH'(step) : exact_sum[WIDTH] ? '1 : exact_sum[WIDTH-1:0];
`endif

  `BHR_ASSERT_INIT(StepFits_A, STEP_W < WIDTH)
  `BHR_ASSERT_KNOWN(StepKnown_A, step_i)
  `BHR_ASSERT_KNOWN(ClearKnown_A, clear_i)
  `BHR_ASSERT(CountExact_A, 1'b1 |=> count_q == $past(exact_count))
  if (DELAY > 0) begin : g_latency
    `BHR_ASSERT(StepLatency_A, step == $past(step_i, DELAY))
  end
  `BHR_ASSERT(Saturated_A, &count_q && !clear_i |=> &count_q)
  `BHR_ASSERT(NeverDown_A, !clear_i |=> count_q >= $past(count_q))
  `BHR_COVER(ClearWithStep_C, clear_i && step != '0)

endmodule
