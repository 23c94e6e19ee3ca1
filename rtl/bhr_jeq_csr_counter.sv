// Equalizer saturating event counter

`include "bhr_assert.svh"

module bhr_jeq_csr_counter #(
    parameter int unsigned WIDTH = 32
) (
    input logic clk_i,
    input logic rst_ni,  // verilator lint_off SYNCASYNCNET // disable iff of the assertions samples the reset

    input  logic             step_i,
    input  logic             clear_i,
    output logic [WIDTH-1:0] count_o
);

  localparam int unsigned LowWidth = WIDTH / 2;
  localparam int unsigned HighWidth = WIDTH - LowWidth;

  logic [WIDTH-1:0] count_q;
  logic [WIDTH-1:0] count_d;
  logic [LowWidth-1:0] low_next;
  logic [HighWidth-1:0] high_next;

  // Increment in two halves
  // The carry into the high half is the AND of the low half, so no carry runs the whole width.
  assign low_next  = count_q[LowWidth-1:0] + 1'b1;
  assign high_next = count_q[WIDTH-1:LowWidth] + HighWidth'(&count_q[LowWidth-1:0]);

  // Clear before the step
  // A clear in the cycle of an event drops the event.
  always_comb begin
    count_d = count_q;
    if (clear_i) begin
      count_d = '0;
    end else if (step_i && !(&count_q)) begin
      count_d = {high_next, low_next};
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

  `BHR_ASSERT_KNOWN(StepKnown_A, step_i)
  `BHR_ASSERT_KNOWN(ClearKnown_A, clear_i)
  // Start no attempt at the edge that releases the reset
  // That edge still finds the count in reset, whatever the step input shows then.
  `BHR_ASSERT(Counts_A, rst_ni && step_i && !clear_i && !(&count_q) |=> count_q == $past(count_q)
                        + 1'b1)
  `BHR_ASSERT(Saturates_A, &count_q && !clear_i |=> &count_q)
  `BHR_ASSERT(Clears_A, clear_i |=> count_q == '0)
  `BHR_ASSERT(HoldsWithoutStep_A, !step_i && !clear_i |=> $stable(count_q))

endmodule
