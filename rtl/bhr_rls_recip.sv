// RLS gain denominator and reciprocal

`include "bhr_assert.svh"

module bhr_rls_recip
  import bhr_pkg::*;
  import bhr_conv_pkg::*;
#(
    parameter int unsigned S_W = 25,
    parameter int unsigned S_DROP = 22,
    parameter int unsigned SHIFT_W = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Valid and s >= 0, for the range checks
    input logic                         check_i,
    input logic signed [       S_W-1:0] s_i,
    input logic        [FORGET_K_W-1:0] k_i,

    output logic [CONV_RECIP_W-1:0] recip_o,
    output logic [     SHIFT_W-1:0] shift_o
);

  // The denominator d is only needed from bit DenLow up: its msb is at least RLS_S_FRAC - 1,
  // and the index takes the seven bits below the msb.
  localparam int unsigned MsbMin = RLS_S_FRAC - 1;
  localparam int unsigned MsbMax = S_W + S_DROP - 1 - FORGET_K_MIN;
  localparam int unsigned DenLow = MsbMin - CONV_IDX_W;
  localparam int unsigned DenW = MsbMax - DenLow + 1;

  // The sum is formed from bit SumLow, where the constant 2^28 - 2^(28-K) has its lowest bit
  // at K = FORGET_K_MAX, so no carry comes from below.
  localparam int unsigned SumLow = RLS_S_FRAC - FORGET_K_MAX;
  localparam int unsigned SumW = MsbMax - SumLow + 1;
  localparam int unsigned SumDrop = DenLow - SumLow;
  localparam int unsigned AlignShift = SumLow + FORGET_K_MIN - S_DROP;

  localparam int unsigned PositionW = $clog2(DenW);

  logic signed [SumW-1:0] aligned;
  logic [SumW-1:0] offset;
  // verilator lint_off UNUSEDSIGNAL // the low bits carry into the kept ones only
  logic [SumW-1:0] denominator;
  // verilator lint_on UNUSEDSIGNAL
  logic [DenW-1:0] denominator_q;
  logic [FORGET_K_W-1:0] k_q;

  logic [DenW-1:CONV_IDX_W] leading;
  logic [CONV_IDX_W-1:0] index_d;
  logic [PositionW-1:0] position;
  logic [CONV_IDX_W-1:0] index_q;
  logic [SHIFT_W-1:0] shift_d;
  logic [SHIFT_W-1:0] shift_q[2];

  logic [CONV_RECIP_W-1:0] recip_q;
  logic check_q;

  // Align s >>> K to the sum and add the K-dependent constant
  always_comb begin
    aligned = SumW'(s_i <<< AlignShift) >>> (k_i - FORGET_K_W'(FORGET_K_MIN));
    offset = SumW'(1) << (RLS_S_FRAC - SumLow);
    offset = offset - (SumW'(1) << (FORGET_K_W'(FORGET_K_MAX) - k_i));
    denominator = aligned + offset;
  end

  always_ff @(posedge clk_i) begin
    denominator_q <= denominator[SumW-1:SumDrop];
    k_q <= k_i;
  end

  // Find the msb and take the seven bits below it
  always_comb begin
    leading  = '0;
    index_d  = '0;
    position = '0;
    for (int unsigned bit_index = CONV_IDX_W; bit_index < DenW; bit_index++) begin
      leading[bit_index] = denominator_q[bit_index] && !(|(denominator_q >> (bit_index + 1)));
    end
    for (int unsigned bit_index = CONV_IDX_W; bit_index < DenW; bit_index++) begin
      if (leading[bit_index]) begin
        index_d  = index_d | CONV_IDX_W'(denominator_q >> (bit_index - CONV_IDX_W));
        position = position | PositionW'(bit_index);
      end
    end
    shift_d = SHIFT_W'(position) + SHIFT_W'(k_q) + SHIFT_W'(DenLow) - SHIFT_W'(RLS_S_FRAC);
  end

  always_ff @(posedge clk_i) begin
    index_q <= index_d;
    shift_q[0] <= shift_d;
  end

  // Look up the reciprocal
  always_ff @(posedge clk_i) begin
    recip_q <= CONV_RECIP[index_q];
    shift_q[1] <= shift_q[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
    end else begin
      check_q <= check_i;
    end
  end

  assign recip_o = recip_q;
  assign shift_o = shift_q[1];

  `BHR_ASSERT_INIT(IndexWidth_A, CONV_ENTRIES == 2 ** CONV_IDX_W)
  `BHR_ASSERT_INIT(KeptBits_A, S_DROP <= SumLow + FORGET_K_MIN)
  `BHR_ASSERT_INIT(ShiftWidth_A, 2 ** SHIFT_W > MsbMax + FORGET_K_MAX - RLS_S_FRAC)

  // Check the ranges of the specification: msb of d in 27 to 40, h in 5 to 24
  `BHR_ASSERT(MsbRange_A, check_q |-> |denominator_q[DenW-1:CONV_IDX_W])
  `BHR_ASSERT(ShiftRange_A, check_q |-> shift_d >= 5 && shift_d <= 24)

endmodule
