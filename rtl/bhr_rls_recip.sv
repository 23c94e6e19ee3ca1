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
    // K one cycle ahead of s
    input logic        [FORGET_K_W-1:0] k_early_i,

    output logic [CONV_RECIP_W-1:0] recip_o,
    output logic [     SHIFT_W-1:0] shift_o
);

  // Keep d from bit DenLow up. Its msb is at least RLS_S_FRAC - 1, and the index takes the seven
  // bits below the msb.
  localparam int unsigned MsbMin = RLS_S_FRAC - 1;
  localparam int unsigned MsbMax = S_W + S_DROP - 1 - FORGET_K_MIN;
  localparam int unsigned DenLow = MsbMin - CONV_IDX_W;
  localparam int unsigned DenW = MsbMax - DenLow + 1;

  // Start the sum at bit SumLow, the lowest bit of 2^28 - 2^(28-K) at K = FORGET_K_MAX. No carry
  // comes from below it.
  localparam int unsigned SumLow = RLS_S_FRAC - FORGET_K_MAX;
  localparam int unsigned SumW = MsbMax - SumLow + 1;
  localparam int unsigned SumDrop = DenLow - SumLow;
  localparam int unsigned AlignShift = SumLow + FORGET_K_MIN - S_DROP;

  localparam int unsigned PositionW = $clog2(DenW);
  localparam int unsigned KCount = 2 ** FORGET_K_W;

  logic [FORGET_K_W-1:0] k_sum_q;
  logic [KCount-1:0] k_select_q;
  logic [SumW-1:0] offset_q;
  logic [SumW-1:0] aligned;
  // verilator lint_off UNUSEDSIGNAL // the low bits carry into the kept ones only
  logic [SumW-1:0] denominator;
  logic denominator_carry;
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

  // Decode K and form 2^28 - 2^(28-K) a cycle ahead of s
  // The shift of s and the constant then come from registers, and only the one-hot select and the
  // add lie between s and the denominator register. Every value of K is decoded, so that the sum
  // equals the plain one also in cycles without an update, where K can lie outside 6 to 12.
  always_ff @(posedge clk_i) begin
    k_sum_q <= k_early_i;
    for (int unsigned k = 0; k < KCount; k++) begin
      k_select_q[k] <= k_early_i == FORGET_K_W'(k);
    end
    offset_q <= (SumW'(1) << (RLS_S_FRAC - SumLow)) -
        (SumW'(1) << (FORGET_K_W'(FORGET_K_MAX) - k_early_i));
  end

  // Align s >>> K to the sum by the one-hot K
  always_comb begin
    aligned = '0;
    for (int unsigned k = 0; k < KCount; k++) begin
      aligned |= {SumW{k_select_q[k]}} &
          SumW'(SumW'(s_i <<< AlignShift) >>> FORGET_K_W'(k - FORGET_K_MIN));
    end
  end

  // Add by a parallel prefix, because synthesis built a ripple chain behind the select
  bhr_prefix_add #(
      .WIDTH(SumW)
  ) u_sum (
      .a_i    (aligned),
      .b_i    (offset_q),
      .carry_i(1'b0),
      .sum_o  (denominator),
      .carry_o(denominator_carry)
  );

  always_ff @(posedge clk_i) begin
    denominator_q <= denominator[SumW-1:SumDrop];
    k_q <= k_sum_q;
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

`ifndef SYNTHESIS
  logic [SumW-1:0] plain_denominator;

  // Form the plain sum for the check
  always_comb begin
    plain_denominator = SumW'(s_i <<< AlignShift) >>> (k_sum_q - FORGET_K_W'(FORGET_K_MIN));
    plain_denominator += SumW'(1) << (RLS_S_FRAC - SumLow);
    plain_denominator -= SumW'(1) << (FORGET_K_W'(FORGET_K_MAX) - k_sum_q);
  end
`endif

  // Check the one-hot select and the sum against the plain shift and constant
  `BHR_ASSERT(KSelect_A, check_i |-> $onehot(k_select_q))
  `BHR_ASSERT(Denominator_A, check_i |-> denominator == plain_denominator)

  // Check the ranges of the specification: msb of d in 27 to 40, h in 5 to 24
  `BHR_ASSERT(MsbRange_A, check_q |-> |denominator_q[DenW-1:CONV_IDX_W])
  `BHR_ASSERT(ShiftRange_A, check_q |-> shift_d >= 5 && shift_d <= 24)

endmodule
