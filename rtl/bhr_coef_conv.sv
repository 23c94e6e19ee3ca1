// Coefficient converter

`include "bhr_assert.svh"

module bhr_coef_conv
  import bhr_pkg::*;
  import bhr_conv_pkg::*;
#(
    parameter int unsigned SIDE_W = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                        valid_i,
    // verilator lint_off UNUSEDSIGNAL // P does not enter the detector coefficients
    input bhr_rls_state_t              state_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic           [SIDE_W-1:0] side_i,
    input logic                        sector_i,
    input logic           [ TAG_W-1:0] tag_i,

    output logic                  valid_o,
    output logic     [SIDE_W-1:0] side_o,
    output bhr_det_t              det_o,

    output logic [2**TAG_W-1:0] tag_busy_o,
    output logic                busy_o
);

  // Rounding of the full-precision means and taps
  localparam int unsigned MeanDrop = RLS_MEAN_FRAC - MEAN_FRAC;
  localparam int unsigned TapDrop = RLS_TAP_FRAC - TAP_FRAC;
  localparam int unsigned MeanRoundW = RLS_MEAN_W + 1 - MeanDrop;
  localparam int unsigned TapRoundW = RLS_TAP_W + 1 - TapDrop;

  // Variance normalization
  localparam int unsigned MsbW = $clog2(VAR_W);
  // Five, plus two for every fraction bit of the whitened error beyond Q.2
  localparam int unsigned RsBias = 5 + 2 * (ERR_FRAC - 2);
  localparam int unsigned ShiftSumW = MsbW + 3;
  localparam int unsigned LogW = CONV_KLN2_W + MsbW + 2;
  localparam int unsigned LogScaledW = LogW - CONV_LN_FRAC;

  // Rounding offsets and saturation limits
  localparam logic signed [RLS_MEAN_W:0] MeanHalf = (RLS_MEAN_W + 1)'(2 ** (MeanDrop - 1));
  localparam logic signed [RLS_TAP_W:0] TapHalf = (RLS_TAP_W + 1)'(2 ** (TapDrop - 1));
  localparam logic signed [LogW-1:0] LogHalf = LogW'(2 ** (CONV_LN_FRAC - 1));
  localparam logic signed [MeanRoundW-1:0] MeanHigh = MeanRoundW'(2 ** (MEAN_W - 1) - 1);
  localparam logic signed [MeanRoundW-1:0] MeanLow = ~MeanHigh;
  localparam logic signed [TapRoundW-1:0] TapHigh = TapRoundW'(2 ** (TAP_W - 1) - 1);
  localparam logic signed [TapRoundW-1:0] TapLow = ~TapHigh;
  localparam logic signed [ShiftSumW-1:0] RsOffset = ShiftSumW'(RsBias) - ShiftSumW'(CONV_D);
  localparam logic signed [ShiftSumW-1:0] RsHigh = ShiftSumW'(2 ** RS_W - 1);
  localparam logic signed [LogScaledW-1:0] LtermHigh = LogScaledW'(2 ** LOG_W - 1);
  localparam logic signed [MsbW:0] LogExponentZero = (MsbW + 1)'(VAR_FRAC);

  // Pipeline stages between the input and the output register
  localparam int unsigned Stages = 3;

  typedef struct packed {
    logic signed [MEAN_W-1:0] m2;
    logic signed [MEAN_W-1:0] m1;
    logic signed [MEAN_W-1:0] m0;
    logic signed [TAP_W-1:0]  t2;
    logic signed [TAP_W-1:0]  t1;
  } rounded_t;

  // Round to nearest and saturate a mean
  function automatic logic signed [MEAN_W-1:0] round_mean(
      input logic signed [RLS_MEAN_W-1:0] value);
    logic signed [MeanRoundW-1:0] scaled;
    scaled = MeanRoundW'(((RLS_MEAN_W + 1)'(value) + MeanHalf) >>> MeanDrop);
    if (scaled > MeanHigh) begin
      return MeanHigh[MEAN_W-1:0];
    end
    if (scaled < MeanLow) begin
      return MeanLow[MEAN_W-1:0];
    end
    return scaled[MEAN_W-1:0];
  endfunction

  // Round to nearest and saturate a tap
  function automatic logic signed [TAP_W-1:0] round_tap(input logic signed [RLS_TAP_W-1:0] value);
    logic signed [TapRoundW-1:0] scaled;
    scaled = TapRoundW'(((RLS_TAP_W + 1)'(value) + TapHalf) >>> TapDrop);
    if (scaled > TapHigh) begin
      return TapHigh[TAP_W-1:0];
    end
    if (scaled < TapLow) begin
      return TapLow[TAP_W-1:0];
    end
    return scaled[TAP_W-1:0];
  endfunction

  // Find the highest set bit, 0 for a zero variance
  function automatic logic [MsbW-1:0] top_bit(input logic [VAR_W-1:0] value);
    logic [MsbW-1:0] position;
    position = '0;
    for (int unsigned bit_index = 0; bit_index < VAR_W; bit_index++) begin
      if (value[bit_index]) begin
        position = MsbW'(bit_index);
      end
    end
    return position;
  endfunction

  logic [Stages-1:0] valid_q;
  logic [SIDE_W-1:0] side_q[Stages];
  logic [Stages-1:0] sector_q;
  logic [TAG_W-1:0] tag_q[Stages];
  rounded_t rounded_q[Stages];

  logic [VAR_W-1:0] variance_q;
  logic [MsbW-1:0] msb_q;

  logic [CONV_IDX_W-1:0] index_q;
  logic [RS_W-1:0] rs_q[2];
  logic signed [LogW-1:0] log_offset_q[2];

  logic [RM_W-1:0] rm_q;
  logic [CONV_LN_W-1:0] ln_q;

  logic signed [ShiftSumW-1:0] shift_sum;
  logic [RS_W-1:0] rs_d;
  logic [CONV_IDX_W-1:0] index_d;
  logic signed [MsbW:0] msb_offset;
  logic signed [LogW-1:0] log_offset_d;
  logic signed [LogScaledW-1:0] log_scaled;
  logic [LOG_W-1:0] lterm_d;

  logic valid_out_q;
  logic [SIDE_W-1:0] side_out_q;
  bhr_det_t det_q;

  // Move valid and sideband along
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      sector_q <= '0;
      valid_out_q <= 1'b0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
      sector_q <= {sector_q[Stages-2:0], valid_i && sector_i};
      valid_out_q <= valid_q[Stages-1];
    end
  end

  always_ff @(posedge clk_i) begin
    side_q[0] <= side_i;
    tag_q[0]  <= tag_i;
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      side_q[stage] <= side_q[stage-1];
      tag_q[stage]  <= tag_q[stage-1];
    end
    side_out_q <= side_q[Stages-1];
  end

  // Stage 1: round means and taps, find the variance msb
  always_ff @(posedge clk_i) begin
    rounded_q[0].m0 <= round_mean(state_i.m0);
    rounded_q[0].m1 <= round_mean(state_i.m1);
    rounded_q[0].m2 <= round_mean(state_i.m2);
    rounded_q[0].t1 <= round_tap(state_i.t1);
    rounded_q[0].t2 <= round_tap(state_i.t2);
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      rounded_q[stage] <= rounded_q[stage-1];
    end
    variance_q <= state_i.s2;
    msb_q <= top_bit(state_i.s2);
  end

  // Stage 2: take the index below the msb, the shift and the log of the exponent
  // Bits below bit 0 of the variance enter as zeros from the left-aligned copy.
  always_comb begin
    index_d   = CONV_IDX_W'({variance_q, {CONV_IDX_W{1'b0}}} >> msb_q);

    shift_sum = $signed(ShiftSumW'(msb_q)) + RsOffset;
    if (shift_sum < 0) begin
      rs_d = '0;
    end else if (shift_sum > RsHigh) begin
      rs_d = RsHigh[RS_W-1:0];
    end else begin
      rs_d = shift_sum[RS_W-1:0];
    end

    msb_offset   = $signed({1'b0, msb_q}) - LogExponentZero;
    log_offset_d = LogW'(msb_offset) * $signed({1'b0, CONV_KLN2});
  end

  always_ff @(posedge clk_i) begin
    index_q <= index_d;
    rs_q[0] <= rs_d;
    rs_q[1] <= rs_q[0];
    log_offset_q[0] <= log_offset_d;
    log_offset_q[1] <= log_offset_q[0];
  end

  // Stage 3: look up the reciprocal and the log of the mantissa
  always_ff @(posedge clk_i) begin
    rm_q <= CONV_RECIP[index_q];
    ln_q <= CONV_LN[index_q];
  end

  // Output: add the exponent log, round and clamp
  always_comb begin
    log_scaled = LogScaledW'(($signed(LogW'(ln_q)) + log_offset_q[1] + LogHalf) >>> CONV_LN_FRAC);
    if (log_scaled < 0) begin
      lterm_d = '0;
    end else if (log_scaled > LtermHigh) begin
      lterm_d = LtermHigh[LOG_W-1:0];
    end else begin
      lterm_d = log_scaled[LOG_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    det_q.m0 <= rounded_q[Stages-1].m0;
    det_q.m1 <= rounded_q[Stages-1].m1;
    det_q.m2 <= rounded_q[Stages-1].m2;
    det_q.t1 <= rounded_q[Stages-1].t1;
    det_q.t2 <= rounded_q[Stages-1].t2;
    det_q.rm <= rm_q;
    det_q.rs <= rs_q[1];
    det_q.lterm <= lterm_d;
  end

  assign valid_o = valid_out_q;
  assign side_o  = side_out_q;
  assign det_o   = det_q;

  assign busy_o  = |valid_q || valid_out_q;

  // Report sector tags with a conversion in flight
  always_comb begin
    tag_busy_o = '0;
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      if (sector_q[stage]) begin
        tag_busy_o[tag_q[stage]] = 1'b1;
      end
    end
  end

  // Check the tables against the cost unit and the detector widths
  `BHR_ASSERT_INIT(TableCostUnit_A, CONV_D == COST_D)
  `BHR_ASSERT_INIT(TableIndexWidth_A, CONV_ENTRIES == 2 ** CONV_IDX_W)
  `BHR_ASSERT_INIT(TableRecipWidth_A, CONV_RECIP_W == RM_W)
  `BHR_ASSERT_INIT(TableLogWidth_A, CONV_LN_W <= CONV_KLN2_W)

  // Check the pipeline
  `BHR_ASSERT_KNOWN(ValidKnown_A, valid_i)
  `BHR_ASSERT(SectorOnlyWhenValid_A, sector_i |-> valid_i)
  `BHR_ASSERT(Latency_A, valid_i |-> ##(Stages+1) valid_o)
  `BHR_ASSERT_KNOWN(OutputKnown_A, valid_o ? det_o : '0)

endmodule
