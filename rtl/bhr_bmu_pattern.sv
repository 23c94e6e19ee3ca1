// Pattern branch cost

`include "bhr_assert.svh"

module bhr_bmu_pattern
  import bhr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic signed [SAMPLE_W-1:0] y0_i,
    input logic signed [SAMPLE_W-1:0] y1_i,
    input logic signed [SAMPLE_W-1:0] y2_i,
    input logic                       ctx1_i,
    input logic                       ctx2_i,

    input bhr_det_t [1:0] det_i,
    input logic           parity_i,
    input logic           scale_parity_i,
    input logic           shift_parity_i,

    input logic               flat_i,
    input logic [GAMMA_W-1:0] prior_i,
    input logic [GAMMA_W-1:0] prior_late_i,
    input logic [GAMMA_W-1:0] capped_i,

    output logic [GAMMA_W-1:0] gamma_o
);

  // Widths that the operand ranges allow
  localparam int unsigned LowWidth = NOISE_W / 2;
  localparam int unsigned PartWidth = TAP_W + LowWidth;
  localparam int unsigned PredictionWidth = TAP_W + NOISE_W;
  localparam int unsigned ErrorShift = TAP_FRAC + MEAN_FRAC - ERR_FRAC;
  localparam int unsigned RoundedWidth = PredictionWidth - ErrorShift;
  localparam int unsigned BaseShift = ERR_FRAC - MEAN_FRAC;
  localparam int unsigned ErrorWidth = RoundedWidth + 1;
  localparam int unsigned SquareWidth = 2 * ERR_MAG_W;
  localparam int unsigned ScaledWidth = SquareWidth + RM_W;
  localparam int unsigned CostWidth = $clog2(COST_CAP + 1);
  localparam int unsigned CostSumWidth = CostWidth + 1;

  localparam logic [ERR_MAG_W-1:0] MagnitudeMax = '1;
  localparam logic signed [PredictionWidth-1:0] RoundHalf = PredictionWidth'(1 << (ErrorShift - 1));
  localparam logic [CostSumWidth-1:0] CostCap = CostSumWidth'(COST_CAP);

  // Coefficients, each taken one stage ahead of its use
  logic signed [MEAN_W-1:0] mean0;
  logic signed [MEAN_W-1:0] mean1;
  logic signed [MEAN_W-1:0] mean2;
  logic signed [TAP_W-1:0] tap1_q;
  logic signed [TAP_W-1:0] tap2_q;
  logic [RM_W-1:0] scale_q;
  logic [RS_W-1:0] shift_q;
  logic [LOG_W-1:0] log_term_q;

  // Noise
  logic signed [NOISE_W-1:0] noise0_d, noise0_q;
  logic signed [NOISE_W-1:0] noise1_d, noise1_q;
  logic signed [NOISE_W-1:0] noise2_d, noise2_q;

  // Tap products, in halves of the noise
  logic signed [PartWidth-1:0] low1_d, low1_q;
  logic signed [PartWidth-1:0] low2_d, low2_q;
  logic signed [PartWidth-1:0] high1_d, high1_q;
  logic signed [PartWidth-1:0] high2_d, high2_q;
  logic signed [NOISE_W-1:0] current_q;

  // Rounded prediction
  // The low bits of the sum only produce the rounding carry.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PredictionWidth-1:0] prediction;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [RoundedWidth-1:0] rounded_d, rounded_q;
  logic signed [NOISE_W-1:0] centre_q;

  // Error magnitude
  logic signed [ErrorWidth-1:0] scaled_noise;
  logic signed [ErrorWidth-1:0] error_up;
  logic signed [ErrorWidth-1:0] error_down;
  logic [ErrorWidth-1:0] error_size;
  logic [ERR_MAG_W-1:0] magnitude_d, magnitude_q;

  // Square and scale
  logic [SquareWidth-1:0] square_d, square_q;
  logic [ScaledWidth-1:0] scaled_d, scaled_q;

  // Shift and cap
  logic [ScaledWidth-1:0] shifted;
  logic shift_overflow;
  logic [CostSumWidth-1:0] cost_sum;
  logic [CostWidth-1:0] shifted_d, shifted_q;
  logic capped_d, capped_q;
  logic [GAMMA_W-1:0] log_prior_d, log_prior_q;

  // Branch cost
  logic [GAMMA_W-1:0] open_sum;
  logic [GAMMA_W-1:0] gamma_d, gamma_q;

  // Take the means with the record, and every other coefficient one stage ahead of its use
  assign mean0 = det_i[parity_i].m0;
  assign mean1 = det_i[parity_i].m1;
  assign mean2 = det_i[parity_i].m2;

  always_ff @(posedge clk_i) begin
    tap1_q     <= det_i[parity_i].t1;
    tap2_q     <= det_i[parity_i].t2;
    scale_q    <= det_i[scale_parity_i].rm;
    shift_q    <= det_i[shift_parity_i].rs;
    log_term_q <= det_i[shift_parity_i].lterm;
  end

  // Noise of the three samples, zero before the sector
  always_comb begin
    noise0_d = (NOISE_W'(y0_i) <<< MEAN_FRAC) - NOISE_W'(mean0);
    noise1_d = '0;
    noise2_d = '0;
    if (ctx1_i) begin
      noise1_d = (NOISE_W'(y1_i) <<< MEAN_FRAC) - NOISE_W'(mean1);
    end
    if (ctx2_i) begin
      noise2_d = (NOISE_W'(y2_i) <<< MEAN_FRAC) - NOISE_W'(mean2);
    end
  end

  // Multiply the taps by the low and high halves of the noise
  // Four short products end in short carry chains. Their sum is taken in the next stage.
  always_comb begin
    low1_d  = PartWidth'(tap1_q) * PartWidth'($signed({1'b0, noise1_q[LowWidth-1:0]}));
    low2_d  = PartWidth'(tap2_q) * PartWidth'($signed({1'b0, noise2_q[LowWidth-1:0]}));
    high1_d = PartWidth'(tap1_q) * PartWidth'($signed(noise1_q[NOISE_W-1:LowWidth]));
    high2_d = PartWidth'(tap2_q) * PartWidth'($signed(noise2_q[NOISE_W-1:LowWidth]));
  end

  // Add the halves and round the prediction to the error's fraction
  always_comb begin
    prediction = (PredictionWidth'(high1_q) <<< LowWidth) + PredictionWidth'(low1_q) +
        (PredictionWidth'(high2_q) <<< LowWidth) + PredictionWidth'(low2_q) + RoundHalf;
    rounded_d = prediction[PredictionWidth-1:ErrorShift];
  end

  // Whiten and take the magnitude
  // Both signs of the error come from their own difference, so no negation follows a carry chain.
  always_comb begin
    scaled_noise = ErrorWidth'(centre_q) <<< BaseShift;
    error_up = scaled_noise - ErrorWidth'(rounded_q);
    error_down = ErrorWidth'(rounded_q) - scaled_noise;
    error_size = $unsigned(error_up[ErrorWidth-1] ? error_down : error_up);
    if (|error_size[ErrorWidth-1:ERR_MAG_W]) begin
      magnitude_d = MagnitudeMax;
    end else begin
      magnitude_d = error_size[ERR_MAG_W-1:0];
    end
  end

  // Square and scale by the reciprocal variance
  assign square_d = SquareWidth'(magnitude_q) * SquareWidth'(magnitude_q);
  assign scaled_d = ScaledWidth'(square_q) * ScaledWidth'(scale_q);

  // Shift, decide the cap, and add the log term to the a-priori term
  always_comb begin
    shifted = scaled_q >> shift_q;
    shift_overflow = |shifted[ScaledWidth-1:CostWidth];
    shifted_d = shifted[CostWidth-1:0];
    cost_sum = CostSumWidth'(shifted_d) + CostSumWidth'(log_term_q);
    capped_d = shift_overflow || (cost_sum > CostCap);
    log_prior_d = GAMMA_W'(log_term_q) + prior_i;
  end

  // Add the a-priori term, or take C + a, or a alone on flat steps
  // min(C, x + l) + a equals C + a when x + l > C and x + (l + a) otherwise.
  always_comb begin
    open_sum = GAMMA_W'(shifted_q) + log_prior_q;
    if (flat_i) begin
      gamma_d = prior_late_i;
    end else if (capped_q) begin
      gamma_d = capped_i;
    end else begin
      gamma_d = open_sum;
    end
  end

  // Pipeline registers
  always_ff @(posedge clk_i) begin
    noise0_q    <= noise0_d;
    noise1_q    <= noise1_d;
    noise2_q    <= noise2_d;
    low1_q      <= low1_d;
    low2_q      <= low2_d;
    high1_q     <= high1_d;
    high2_q     <= high2_d;
    current_q   <= noise0_q;
    rounded_q   <= rounded_d;
    centre_q    <= current_q;
    magnitude_q <= magnitude_d;
    square_q    <= square_d;
    scaled_q    <= scaled_d;
    shifted_q   <= shifted_d;
    capped_q    <= capped_d;
    log_prior_q <= log_prior_d;
    gamma_q     <= gamma_d;
  end

  assign gamma_o = gamma_q;

`ifndef SYNTHESIS
  // Hold the checks off until every stage has been loaded since reset
  logic [BMU_LAT-1:0] settle_q;
  logic settled;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else begin
      settle_q <= {settle_q[BMU_LAT-2:0], 1'b1};
    end
  end

  assign settled = settle_q[BMU_LAT-1];

  // Reference of the last two stages: min(C, (s rm) >> rs + lterm), then zeroed or raised by a
  logic [CostSumWidth:0] reference_sum;
  logic [CostWidth-1:0] reference_cost_q;
  logic [GAMMA_W-1:0] reference_gamma;

  assign reference_sum = shift_overflow ? (CostSumWidth + 1)'(CostCap) + 1'b1 :
      (CostSumWidth + 1)'(shifted_d) + (CostSumWidth + 1)'(log_term_q);

  always_ff @(posedge clk_i) begin
    reference_cost_q <= (reference_sum > (CostSumWidth + 1)'(CostCap)) ? CostWidth'(COST_CAP) :
        CostWidth'(reference_sum);
  end

  assign reference_gamma = (flat_i ? '0 : GAMMA_W'(reference_cost_q)) + prior_late_i;

  // Check the split of min and add against the reference
  `BHR_ASSERT(a_gamma_reference, settled |-> gamma_d == reference_gamma)
  `BHR_ASSERT(a_capped_sum, settled |-> capped_i == GAMMA_W'(COST_CAP) + prior_late_i)
  // Check the prediction sum against a wider one
  logic signed [PredictionWidth+1:0] prediction_wide;

  assign prediction_wide = (PredictionWidth + 2)'(high1_q) * (PredictionWidth + 2)'(1 << LowWidth) +
      (PredictionWidth + 2)'(low1_q) + (PredictionWidth + 2)'(high2_q) *
      (PredictionWidth + 2)'(1 << LowWidth) + (PredictionWidth + 2)'(low2_q) +
      (PredictionWidth + 2)'(RoundHalf);

  `BHR_ASSERT(a_prediction_fits, settled |-> prediction_wide == (PredictionWidth + 2)'(prediction))
`endif

  // Check the narrowed widths
  `BHR_ASSERT_INIT(a_cost_width, COST_CAP < (1 << CostWidth))
  `BHR_ASSERT_INIT(a_log_width, (1 << LOG_W) - 1 <= COST_CAP)
  `BHR_ASSERT_INIT(a_error_shift, ErrorShift >= 1 && ErrorShift < TAP_FRAC && ERR_FRAC >= MEAN_FRAC)

endmodule
