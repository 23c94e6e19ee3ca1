// Pattern channel cost

`include "bhr_assert.svh"

module bhr_bmu_pattern
  import bhr_pkg::*;
#(
    localparam int unsigned CostWidth = $clog2(COST_CAP + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic signed [SAMPLE_W-1:0] y0_i,
    input logic signed [SAMPLE_W-1:0] y1_i,
    input logic signed [SAMPLE_W-1:0] y2_i,
    input logic                       ctx1_i,
    input logic                       ctx2_i,

    input bhr_det_t [1:0] det_i,
    input logic           mean_parity_i,
    input logic           tap_parity_i,
    input logic           scale_parity_i,
    input logic           shift_parity_i,

    output logic [CostWidth-1:0] cost_o
);

  // Widths that the operand ranges allow
  localparam int unsigned ProductFullWidth = TAP_W + NOISE_W;
  localparam int unsigned ProductWidth = ProductFullWidth - 1;
  localparam int unsigned ErrorSumWidth = ProductWidth + 1;
  localparam int unsigned ErrorWidth = ErrorSumWidth - TAP_FRAC;
  localparam int unsigned ClampWidth = ERR_MAG_W + 1;
  localparam int unsigned SquareFullWidth = 2 * ClampWidth;
  localparam int unsigned SquareWidth = 2 * ERR_MAG_W;
  localparam int unsigned ScaledWidth = SquareWidth + RM_W;
  localparam int unsigned CostSumWidth = CostWidth + 1;

  localparam logic signed [ErrorWidth-1:0] ErrorMax = ErrorWidth'((1 << ERR_MAG_W) - 1);
  localparam logic signed [ClampWidth-1:0] ClampMax = ClampWidth'(ErrorMax);
  localparam logic [TAP_FRAC-1:0] RoundLow = TAP_FRAC'((1 << (TAP_FRAC - 1)) - 1);
  localparam logic [CostSumWidth-1:0] CostCap = CostSumWidth'(COST_CAP);

  // Noise
  logic signed [MEAN_W-1:0] mean0;
  logic signed [MEAN_W-1:0] mean1;
  logic signed [MEAN_W-1:0] mean2;
  logic signed [NOISE_W-1:0] noise0_d, noise0_q;
  logic signed [NOISE_W-1:0] noise1_d, noise1_q;
  logic signed [NOISE_W-1:0] noise2_d, noise2_q;

  // Tap products
  logic signed [TAP_W-1:0] tap1;
  logic signed [TAP_W-1:0] tap2;
  logic signed [ProductFullWidth-1:0] product1_full;
  logic signed [ProductFullWidth-1:0] product2_full;
  logic product1_fits;
  logic product2_fits;
  logic signed [ProductWidth-1:0] product1_d, product1_q;
  logic signed [ProductWidth-1:0] product2_d, product2_q;
  logic signed [NOISE_W-1:0] current_q;

  // Error and clamp
  logic signed [ErrorSumWidth-1:0] error_base;
  logic signed [ErrorSumWidth-1:0] prediction;
  logic signed [ErrorWidth-1:0] error_full;
  logic error_saturated;
  logic signed [ClampWidth-1:0] error_d, error_q;

  // Square
  logic signed [SquareFullWidth-1:0] square_full;
  logic [SquareWidth-1:0] square_d, square_q;

  // Times rm
  logic [RM_W-1:0] scale;
  logic [ScaledWidth-1:0] scaled_d, scaled_q;

  // Shift, add and cap
  logic [RS_W-1:0] shift;
  logic [LOG_W-1:0] log_term;
  logic [ScaledWidth-1:0] shifted;
  logic shift_overflow;
  logic [CostSumWidth-1:0] cost_sum;
  logic [CostWidth-1:0] cost_d, cost_q;

  // Noise of the three samples, zero before the sector
  always_comb begin
    mean0 = det_i[mean_parity_i].m0;
    mean1 = det_i[mean_parity_i].m1;
    mean2 = det_i[mean_parity_i].m2;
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

  // Multiply by the taps
  // The noise never reaches -2048, so a product fits one bit less than a full 12 x 12 one.
  always_comb begin
    tap1 = det_i[tap_parity_i].t1;
    tap2 = det_i[tap_parity_i].t2;
    product1_full = tap1 * noise1_q;
    product2_full = tap2 * noise2_q;
    product1_fits = (product1_full[ProductFullWidth-1] == product1_full[ProductWidth-1]);
    product2_fits = (product2_full[ProductFullWidth-1] == product2_full[ProductWidth-1]);
    product1_d = $signed(product1_full[ProductWidth-1:0]);
    product2_d = $signed(product2_full[ProductWidth-1:0]);
  end

  // Whiten, round and clamp
  // n0 - ((q + 512) >>> 10) equals (1024 n0 + 511 - q) >>> 10, so the rounding folds into one
  // carry chain. The clamped error stays signed because squaring removes the sign.
  always_comb begin
    error_base = ErrorSumWidth'($signed({current_q, RoundLow}));
    prediction = ErrorSumWidth'(product1_q) + ErrorSumWidth'(product2_q);
    error_full = ErrorWidth'((error_base - prediction) >>> TAP_FRAC);
    error_saturated = (error_full > ErrorMax) || (error_full < -ErrorMax);
    error_d = error_saturated ? ClampMax : $signed(error_full[ClampWidth-1:0]);
  end

  // Square
  always_comb begin
    square_full = error_q * error_q;
    square_d = square_full[SquareWidth-1:0];
  end

  // Scale by the reciprocal variance
  always_comb begin
    scale = det_i[scale_parity_i].rm;
    scaled_d = square_q * scale;
  end

  // Shift, add the log term and cap
  always_comb begin
    shift = det_i[shift_parity_i].rs;
    log_term = det_i[shift_parity_i].lterm;
    shifted = scaled_q >> shift;
    shift_overflow = |shifted[ScaledWidth-1:CostWidth];
    cost_sum = CostSumWidth'(shifted[CostWidth-1:0]) + CostSumWidth'(log_term);
    if (shift_overflow || (cost_sum > CostCap)) begin
      cost_d = CostWidth'(COST_CAP);
    end else begin
      cost_d = cost_sum[CostWidth-1:0];
    end
  end

  // Pipeline registers
  always_ff @(posedge clk_i) begin
    noise0_q   <= noise0_d;
    noise1_q   <= noise1_d;
    noise2_q   <= noise2_d;
    product1_q <= product1_d;
    product2_q <= product2_d;
    current_q  <= noise0_q;
    error_q    <= error_d;
    square_q   <= square_d;
    scaled_q   <= scaled_d;
    cost_q     <= cost_d;
  end

  assign cost_o = cost_q;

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
`endif

  // Check the narrowed widths
  `BHR_ASSERT_INIT(a_cost_width, COST_CAP < (1 << CostWidth))
  `BHR_ASSERT_INIT(a_log_width, LOG_W <= CostWidth)
  `BHR_ASSERT(a_product_fits, settled |-> product1_fits && product2_fits)
  `BHR_ASSERT(a_error_clamped, settled |-> error_q <= ClampMax && error_q >= -ClampMax)
  `BHR_ASSERT(a_square_fits, settled |-> square_full[SquareFullWidth-1:SquareWidth] == '0)

endmodule
