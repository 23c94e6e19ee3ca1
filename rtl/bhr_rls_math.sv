// RLS update arithmetic

`include "bhr_assert.svh"

module bhr_rls_math
  import bhr_pkg::*;
#(
    parameter int unsigned SIDE_W = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                          valid_i,
    input bhr_rls_state_t                                state_i,
    input logic signed    [           2:0][SAMPLE_W-1:0] samples_i,
    input logic           [FORGET_K_W-1:0]               forget_k_i,
    // verilator lint_off UNUSEDSIGNAL // the selection controls belong to the issue logic
    input bhr_rls_cfg_t                                  cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic           [    SIDE_W-1:0]               side_i,

    output logic                        valid_o,
    output bhr_rls_state_t              state_o,
    output logic                        diverge_o,
    output logic           [SIDE_W-1:0] side_o
);

  localparam int unsigned Latency = ADAPT_WB_LAT - 1;

  logic [Latency-1:0] valid_q;
  bhr_rls_state_t state_q[Latency];
  logic [SIDE_W-1:0] side_q[Latency];

  // Carry the source entry through unchanged until the arithmetic is in place
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    state_q[0] <= state_i;
    side_q[0]  <= side_i;
    for (int unsigned stage = 1; stage < Latency; stage++) begin
      state_q[stage] <= state_q[stage-1];
      side_q[stage]  <= side_q[stage-1];
    end
  end

  assign valid_o   = valid_q[Latency-1];
  assign state_o   = state_q[Latency-1];
  assign diverge_o = 1'b0;
  assign side_o    = side_q[Latency-1];

  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{samples_i, forget_k_i};
  // verilator lint_on UNUSEDSIGNAL

  `BHR_ASSERT_KNOWN(ValidKnown_A, valid_i)
  `BHR_ASSERT(Latency_A, valid_i |-> ##(Latency) valid_o)

endmodule
