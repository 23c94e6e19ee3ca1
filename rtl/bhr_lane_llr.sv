// Lane LLR former

`include "bhr_assert.svh"

module bhr_lane_llr
  import bhr_pkg::*;
(
    input logic clk_i,
    // The assertion macros sample the reset in disable iff, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                                      valid_i,
    input logic        [WIN_IDX_W-1:0]               idx_i,
    input logic        [   NSTATE-1:0][METRIC_W-1:0] alpha_i,
    input logic        [   NSTATE-1:0][METRIC_W-1:0] beta_i,
    input logic        [     NPAT-1:0][ GAMMA_W-1:0] gamma_i,
    input logic signed [    GAMMA_W:0]               apri_i,
    input logic        [     SO_W-1:0]               so_i,
    input logic signed [ SAMPLE_W-1:0]               y_i,
    input logic                                      erase_i,
    input logic                                      known_i,
    input logic        [   DIST_W-1:0]               gap_i,

    output logic                     valid_o,
    output logic     [WIN_IDX_W-1:0] idx_o,
    output bhr_llr_t                 llr_o
);

  // Register stages, and the index of the one that holds the minima
  localparam int unsigned Stages = LLR_LAT;
  localparam int unsigned MinStage = 4;
  localparam int unsigned SumW = METRIC_W + 2;
  localparam int unsigned AppW = SumW + 1;
  localparam int unsigned ExtW = AppW + 1;
  localparam int unsigned ExtSatW = LLR_W + SO_FRAC;
  localparam int unsigned MagSatW = APPMAG_W + SO_FRAC;
  localparam int unsigned DigitW = 2;
  localparam int unsigned Digits = SO_W / DigitW;
  localparam int unsigned SoLowW = SO_W / 2;
  localparam int unsigned ExtPartW = ExtSatW + DigitW;
  localparam int unsigned MagPartW = MagSatW + DigitW;
  localparam int unsigned ExtHalfW = ExtSatW + SoLowW;
  localparam int unsigned MagHalfW = MagSatW + SoLowW;
  localparam int unsigned ScaledW = ExtSatW + SO_W + 1;
  localparam int unsigned MagScaledW = MagSatW + SO_W;
  localparam int unsigned Quarters = 4;
  localparam int unsigned QuarterPat = NPAT / Quarters;
  localparam logic [WIN_IDX_W-1:0] FirstIdx = WIN_IDX_W'(WIN_BITS - 1);
  localparam int signed ScaleRound = 1 << (SO_FRAC - 1);
  localparam int signed LlrLimit = LLR_MAX;
  localparam logic [LLR_W-1:0] LlrMostNegative = {1'b1, (LLR_W - 1)'(0)};
  localparam int unsigned MagLimit = APPMAG_MAX;
  localparam logic signed [ExtW-1:0] ExtMax = ExtW'((1 << (ExtSatW - 1)) - 1);
  localparam logic [AppW-1:0] MagMax = AppW'((1 << MagSatW) - 1);

  typedef logic signed [SumW-1:0] sum_t;

  // Bit fields that travel with the data
  typedef struct packed {
    logic [WIN_IDX_W-1:0] idx;
    logic signed [SAMPLE_W-1:0] y;
    logic erase;
    logic known;
    logic [DIST_W-1:0] gap;
  } tag_t;

  // Minimum of four in one compare level
  function automatic sum_t min4(input sum_t a, input sum_t b, input sum_t c, input sum_t d);
    logic a_b;
    logic a_c;
    logic a_d;
    logic b_c;
    logic b_d;
    logic c_d;
    a_b = a <= b;
    a_c = a <= c;
    a_d = a <= d;
    b_c = b <= c;
    b_d = b <= d;
    c_d = c <= d;
    if (a_b && a_c && a_d) begin
      return a;
    end
    if (!a_b && b_c && b_d) begin
      return b;
    end
    if (!a_c && !b_c && c_d) begin
      return c;
    end
    return d;
  endfunction

  logic        [            Stages-1:0]               valid_q;
  tag_t                                               tag_q         [    Stages];

  // Stage 1: capture
  logic        [            NSTATE-1:0][METRIC_W-1:0] alpha_q;
  logic        [            NSTATE-1:0][METRIC_W-1:0] beta_q;
  logic        [              NPAT-1:0][ GAMMA_W-1:0] gamma_s1_q;
  logic signed [             GAMMA_W:0]               apri_q        [MinStage+1];

  // Stage 2: relative to state 0
  logic        [            NSTATE-1:0][METRIC_W-1:0] alpha_rel_d;
  logic        [            NSTATE-1:0][METRIC_W-1:0] alpha_rel_q;
  logic        [            NSTATE-1:0][METRIC_W-1:0] beta_rel_d;
  logic        [            NSTATE-1:0][METRIC_W-1:0] beta_rel_q;
  logic        [              NPAT-1:0][ GAMMA_W-1:0] gamma_s2_q;

  // Stage 3: branch sums
  sum_t                                               total_d       [      NPAT];
  sum_t                                               total_q       [      NPAT];

  // Stages 4 and 5: minima over b[k] = 0 and b[k] = 1
  sum_t                                               quarter_zero_d[  Quarters];
  sum_t                                               quarter_one_d [  Quarters];
  sum_t                                               quarter_zero_q[  Quarters];
  sum_t                                               quarter_one_q [  Quarters];
  sum_t                                               min_zero_q;
  sum_t                                               min_one_q;

  // Stage 6: APP, extrinsic and magnitude
  logic signed [              AppW-1:0]               app_d;
  logic signed [              ExtW-1:0]               ext_full;
  logic        [              AppW-1:0]               mag_full;
  logic signed [           ExtSatW-1:0]               ext_d;
  logic        [           MagSatW-1:0]               mag_d;
  logic signed [           ExtSatW-1:0]               ext_q;
  logic        [           MagSatW-1:0]               mag_q;
  logic                                               dec_q;
  logic        [              SO_W-1:0]               so_q;

  // Stage 7: products with each two bits of SO
  logic signed [          ExtPartW-1:0]               ext_part_q    [    Digits];
  logic        [          MagPartW-1:0]               mag_part_q    [    Digits];
  logic                                               dec_part_q;

  // Stage 8: products with the two halves of SO
  logic signed [          ExtHalfW-1:0]               ext_low_q;
  logic signed [          ExtHalfW-1:0]               ext_high_q;
  logic        [          MagHalfW-1:0]               mag_low_q;
  logic        [          MagHalfW-1:0]               mag_high_q;
  logic                                               dec_half_q;

  // Stage 9: sum and round
  // The fraction bits only feed the rounding carry.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [           ScaledW-1:0]               ext_rounded;
  logic        [        MagScaledW-1:0]               mag_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [   ScaledW-SO_FRAC-1:0]               llr_wide_q;
  logic        [MagScaledW-SO_FRAC-1:0]               mag_wide_q;
  logic                                               dec_wide_q;

  // Stage 10: clamp and merge
  bhr_llr_t                                           llr_d;
  bhr_llr_t                                           llr_q;

  // Track valid steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  // Carry the index and the bit fields
  always_ff @(posedge clk_i) begin
    tag_q[0] <= '{idx: idx_i, y: y_i, erase: erase_i, known: known_i, gap: gap_i};
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
  end

  // Capture the metrics and costs of the step
  always_ff @(posedge clk_i) begin
    alpha_q    <= alpha_i;
    beta_q     <= beta_i;
    gamma_s1_q <= gamma_i;
    apri_q[0]  <= apri_i;
    for (int unsigned stage = 1; stage <= MinStage; stage++) begin
      apri_q[stage] <= apri_q[stage-1];
    end
  end

  // Reduce alpha and beta to state 0
  always_comb begin
    for (int unsigned state = 0; state < NSTATE; state++) begin
      alpha_rel_d[state] = alpha_q[state] - alpha_q[0];
      beta_rel_d[state]  = beta_q[state] - beta_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    alpha_rel_q <= alpha_rel_d;
    beta_rel_q  <= beta_rel_d;
    gamma_s2_q  <= gamma_s1_q;
  end

  // Add alpha of the old state, the branch cost and beta of the new state
  always_comb begin
    for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
      total_d[pattern] = SumW'($signed(alpha_rel_q[pattern>>1])) +
          SumW'($signed({1'b0, gamma_s2_q[pattern]})) + SumW'($signed(beta_rel_q[pattern%NSTATE]));
    end
  end

  always_ff @(posedge clk_i) begin
    total_q <= total_d;
  end

  // Take quarter minima, with the newest bit in pattern bit 0
  always_comb begin
    for (int unsigned quarter = 0; quarter < Quarters; quarter++) begin
      int unsigned base;
      base = QuarterPat * quarter;
      quarter_zero_d[quarter] =
          min4(total_q[base], total_q[base+2], total_q[base+4], total_q[base+6]);
      quarter_one_d[quarter] =
          min4(total_q[base+1], total_q[base+3], total_q[base+5], total_q[base+7]);
    end
  end

  always_ff @(posedge clk_i) begin
    quarter_zero_q <= quarter_zero_d;
    quarter_one_q  <= quarter_one_d;
  end

  // Finish the minima
  always_ff @(posedge clk_i) begin
    min_zero_q <= min4(quarter_zero_q[0], quarter_zero_q[1], quarter_zero_q[2], quarter_zero_q[3]);
    min_one_q  <= min4(quarter_one_q[0], quarter_one_q[1], quarter_one_q[2], quarter_one_q[3]);
  end

  // Form APP, extrinsic and magnitude side by side
  // Both scaled values saturate for any SO of 1 or more once the input passes 2^15 or 2^16, so
  // the inputs are limited there and the multiplies are narrower.
  always_comb begin
    app_d = AppW'(min_one_q) - AppW'(min_zero_q);
    ext_full = ExtW'(min_one_q) - ExtW'(min_zero_q) - ExtW'(apri_q[MinStage]);
    mag_full = app_d[AppW-1] ? AppW'(AppW'(min_zero_q) - AppW'(min_one_q)) : AppW'(app_d);
    if (ext_full > ExtMax) begin
      ext_d = ExtSatW'(ExtMax);
    end else if (ext_full < -ExtMax) begin
      ext_d = ExtSatW'(-ExtMax);
    end else begin
      ext_d = ExtSatW'(ext_full);
    end
    mag_d = (mag_full > MagMax) ? MagSatW'(MagMax) : MagSatW'(mag_full);
  end

  always_ff @(posedge clk_i) begin
    ext_q <= ext_d;
    mag_q <= mag_d;
    dec_q <= app_d[AppW-1];
  end

  // Take the output scale of a window with its first bit
  // The next slot can latch a new scale while this window still drains.
  always_ff @(posedge clk_i) begin
    if (valid_q[MinStage] && tag_q[MinStage].idx == FirstIdx) begin
      so_q <= so_i;
    end
  end

  // Multiply by every two bits of SO
  // Each product is one short add, and the partial products are summed over the next two
  // stages, so that no stage holds a product together with the add that follows it.
  always_ff @(posedge clk_i) begin
    for (int unsigned digit = 0; digit < Digits; digit++) begin
      ext_part_q[digit] <= ExtPartW'(ext_q) * ExtPartW'($signed(
          {1'b0, so_q[DigitW*digit+:DigitW]}
      ));
      mag_part_q[digit] <= MagPartW'(mag_q) * MagPartW'(so_q[DigitW*digit+:DigitW]);
    end
    dec_part_q <= dec_q;
  end

  // Sum the products of each half of SO
  always_ff @(posedge clk_i) begin
    ext_low_q  <= ExtHalfW'(ext_part_q[0]) + (ExtHalfW'(ext_part_q[1]) <<< DigitW);
    ext_high_q <= ExtHalfW'(ext_part_q[2]) + (ExtHalfW'(ext_part_q[3]) <<< DigitW);
    mag_low_q  <= MagHalfW'(mag_part_q[0]) + (MagHalfW'(mag_part_q[1]) << DigitW);
    mag_high_q <= MagHalfW'(mag_part_q[2]) + (MagHalfW'(mag_part_q[3]) << DigitW);
    dec_half_q <= dec_part_q;
  end

  // Add the halves and the rounding constant, and drop the fraction
  always_comb begin
    ext_rounded = (ScaledW'(ext_high_q) <<< SoLowW) + ScaledW'(ext_low_q) + ScaledW'(ScaleRound);
    mag_rounded = (MagScaledW'(mag_high_q) << SoLowW) + MagScaledW'(mag_low_q) +
        MagScaledW'(ScaleRound);
  end

  always_ff @(posedge clk_i) begin
    llr_wide_q <= ext_rounded[ScaledW-1:SO_FRAC];
    mag_wide_q <= mag_rounded[MagScaledW-1:SO_FRAC];
    dec_wide_q <= dec_half_q;
  end

  // Clamp and merge the bit fields
  always_comb begin
    llr_d = '0;
    if (llr_wide_q > (ScaledW - SO_FRAC)'(LlrLimit)) begin
      llr_d.ext = LLR_W'(LlrLimit);
    end else if (llr_wide_q < -(ScaledW - SO_FRAC)'(LlrLimit)) begin
      llr_d.ext = LLR_W'(-LlrLimit);
    end else begin
      llr_d.ext = LLR_W'(llr_wide_q);
    end
    llr_d.dec = dec_wide_q;
    llr_d.appmag = (mag_wide_q > (MagScaledW - SO_FRAC)'(MagLimit)) ? APPMAG_W'(MagLimit) :
        APPMAG_W'(mag_wide_q);
    llr_d.y = tag_q[Stages-2].y;
    llr_d.erase = tag_q[Stages-2].erase;
    llr_d.known = tag_q[Stages-2].known;
    llr_d.gap = tag_q[Stages-2].gap;
  end

  always_ff @(posedge clk_i) begin
    llr_q <= llr_d;
  end

  assign valid_o = valid_q[Stages-1];
  assign idx_o   = tag_q[Stages-1].idx;
  assign llr_o   = llr_q;

  // Check values in and out
  `BHR_ASSERT_KNOWN(ValidKnown_A, valid_i)
  `BHR_ASSERT(InputKnown_A, valid_i |-> !$isunknown({idx_i, alpha_i, beta_i, gamma_i, apri_i, so_i,
                                                     y_i, erase_i, known_i, gap_i}))
  `BHR_ASSERT(OutputKnown_A, valid_o |-> !$isunknown({idx_o, llr_o}))
  `BHR_ASSERT(LlrRange_A, valid_o |-> llr_o.ext != LlrMostNegative)

  // Check the digits of SO fill its two halves
  `BHR_ASSERT_INIT(SoDigits_A, Digits == 4 && Digits * DigitW == SO_W && SoLowW == 2 * DigitW)

  // Check that the limited inputs still saturate the outputs
  `BHR_ASSERT_INIT(ExtLimit_A, ((LLR_MAX + 1) << SO_FRAC) - ScaleRound <= (1 << (ExtSatW - 1)) - 1)
  `BHR_ASSERT_INIT(MagLimit_A, ((APPMAG_MAX + 1) << SO_FRAC) - ScaleRound <= (1 << MagSatW) - 1)

endmodule
