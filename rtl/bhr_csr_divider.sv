// Pipelined restoring divider

`include "bhr_assert.svh"

module bhr_csr_divider #(
    parameter int unsigned DIVIDEND_W = 30,
    parameter int unsigned DIVISOR_W  = 20,
    parameter int unsigned QUOTIENT_W = 10,
    parameter int unsigned PAYLOAD_W  = 1
) (
    input logic clk_i,
    input logic rst_ni,  // verilator lint_off SYNCASYNCNET // disable iff of the assertions samples the reset

    input logic                  valid_i,
    input logic [DIVIDEND_W-1:0] dividend_i,
    input logic [ DIVISOR_W-1:0] divisor_i,
    input logic [ PAYLOAD_W-1:0] payload_i,

    output logic                  valid_o,
    output logic [QUOTIENT_W-1:0] quotient_o,
    output logic [ DIVISOR_W-1:0] divisor_o,
    output logic [ PAYLOAD_W-1:0] payload_o
);

  localparam int unsigned HeadWidth = DIVIDEND_W - QUOTIENT_W;
  localparam int unsigned TrialWidth = DIVISOR_W + 1;

  // One stage a quotient bit
  // The partial remainder stays below the divisor. The dividend bits still to be taken in and
  // the quotient bits already found share one shift register.
  typedef struct packed {
    logic [DIVISOR_W-1:0]  remainder;
    logic [QUOTIENT_W-1:0] bits;
    logic [DIVISOR_W-1:0]  divisor;
    logic [PAYLOAD_W-1:0]  payload;
  } stage_t;

  stage_t stage_in[QUOTIENT_W+1];
  logic   valid_in[QUOTIENT_W+1];

  // Load the head of the dividend
  assign stage_in[0] = '{
          remainder: DIVISOR_W'(dividend_i[DIVIDEND_W-1:QUOTIENT_W]),
          bits: dividend_i[QUOTIENT_W-1:0],
          divisor: divisor_i,
          payload: payload_i
      };
  assign valid_in[0] = valid_i;

  for (genvar step = 0; step < QUOTIENT_W; step++) begin : g_stage
    logic [TrialWidth-1:0] shifted;
    logic [TrialWidth-1:0] difference;
    logic no_borrow;
    logic unused_top;
    stage_t stage_q;
    logic valid_q;

    // Try the subtraction
    assign shifted = {stage_in[step].remainder, stage_in[step].bits[QUOTIENT_W-1]};

    bhr_csr_adder #(
        .WIDTH(TrialWidth),
        .LOW_W(TrialWidth / 2)
    ) u_subtract (
        .a_i    (shifted),
        .b_i    (~{1'b0, stage_in[step].divisor}),
        .carry_i(1'b1),
        .sum_o  (difference),
        .carry_o(no_borrow)
    );

    // Keep the difference when it is not negative
    always_ff @(posedge clk_i) begin
      stage_q.remainder <= no_borrow ? difference[DIVISOR_W-1:0] : shifted[DIVISOR_W-1:0];
      stage_q.bits <= {stage_in[step].bits[QUOTIENT_W-2:0], no_borrow};
      stage_q.divisor <= stage_in[step].divisor;
      stage_q.payload <= stage_in[step].payload;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= valid_in[step];
      end
    end

    assign unused_top = difference[DIVISOR_W];
    assign stage_in[step+1] = stage_q;
    assign valid_in[step+1] = valid_q;
  end

  assign valid_o = valid_in[QUOTIENT_W];
  assign quotient_o = stage_in[QUOTIENT_W].bits;
  assign divisor_o = stage_in[QUOTIENT_W].divisor;
  assign payload_o = stage_in[QUOTIENT_W].payload;

  // Check the operands and the result
`ifndef SYNTHESIS
  logic [DIVIDEND_W+DIVISOR_W:0] product_low;
  logic [DIVIDEND_W+DIVISOR_W:0] product_high;
  logic [DIVIDEND_W+DIVISOR_W:0] dividend_back;
  logic [DIVIDEND_W-1:0] dividend_q[QUOTIENT_W];

  always_ff @(posedge clk_i) begin
    dividend_q[0] <= dividend_i;
    for (int unsigned step = 1; step < QUOTIENT_W; step++) begin
      dividend_q[step] <= dividend_q[step-1];
    end
  end

  assign product_low   = (DIVIDEND_W + DIVISOR_W + 1)'(quotient_o) * divisor_o;
  assign product_high  = product_low + (DIVIDEND_W + DIVISOR_W + 1)'(divisor_o);
  assign dividend_back = (DIVIDEND_W + DIVISOR_W + 1)'(dividend_q[QUOTIENT_W-1]);
`endif

  `BHR_ASSERT_INIT(HeadFits_A, HeadWidth <= DIVISOR_W && QUOTIENT_W > 1)
  `BHR_ASSERT_KNOWN(ValidKnown_A, valid_i)
  `BHR_ASSERT(DivisorNonZero_A, valid_i |-> divisor_i != '0)
  `BHR_ASSERT(QuotientFits_A,
              valid_i |-> DIVISOR_W'(dividend_i[DIVIDEND_W-1:QUOTIENT_W]) < divisor_i)
  `BHR_ASSERT(Latency_A, valid_i |-> ##QUOTIENT_W valid_o)
  `BHR_ASSERT(QuotientExact_A,
              valid_o |-> product_low <= dividend_back && dividend_back < product_high)

endmodule
