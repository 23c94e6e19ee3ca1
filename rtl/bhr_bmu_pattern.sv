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

    output logic [GAMMA_W-1:0] gamma_o
);

  // Widths that the operand ranges allow
  localparam int unsigned ErrorShift = TAP_FRAC + MEAN_FRAC - ERR_FRAC;
  localparam int unsigned NoiseShift = TAP_FRAC;
  localparam int unsigned SumWidth = TAP_W + NOISE_W;
  localparam int unsigned ErrorWidth = SumWidth - ErrorShift;
  localparam int unsigned SquareWidth = 2 * ERR_MAG_W;
  localparam int unsigned SquareHalf = SquareWidth / 2;
  localparam int unsigned ScaledWidth = SquareWidth + RM_W;
  // The high half of the scaled sum has no tree before it, so it takes the two extra bits.
  localparam int unsigned LowWidth = 16;
  localparam int unsigned HighWidth = ScaledWidth - LowWidth;
  localparam int unsigned CostWidth = $clog2(COST_CAP + 1);

  // Largest noise magnitude that the sample and mean formats allow
  localparam longint NoiseBound = (longint'(1) << (SAMPLE_W - 1 + MEAN_FRAC)) +
      (longint'(1) << (MEAN_W - 1));
  localparam longint ErrorRound = (longint'(1) << (ErrorShift - 1)) - 1;

  // Partial product trees
  localparam int unsigned Digits = NOISE_W / 2;
  localparam int unsigned RowWidth = TAP_W + 1;
  localparam int unsigned ErrorRows = 2 * Digits + 4;
  localparam int unsigned SquareRows = ERR_MAG_W + 1;
  localparam int unsigned ScaleRows = RM_W;
  localparam int unsigned TreeRows = (ErrorRows > SquareRows) ? ErrorRows : SquareRows;
  localparam int unsigned TreeWidth = ScaledWidth;

  typedef logic [TreeRows-1:0][TreeWidth-1:0] tree_t;

  // Levels of 3:2 compressors that take a number of rows down to two
  function automatic int unsigned tree_levels(int unsigned rows);
    int unsigned levels = 0;
    while (rows > 2) begin
      rows = 2 * (rows / 3) + rows % 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned ErrorLevels = tree_levels(ErrorRows);
  localparam int unsigned SquareLevels = tree_levels(SquareRows);
  localparam int unsigned ScaleLevels = tree_levels(ScaleRows);

  // The sign-extension constants of the Booth rows, the sign flip of n0 and the rounding
  localparam longint ProductOffset = -(longint'(1) << TAP_W) * (((longint'(1) << NOISE_W) - 1) / 3);
  localparam longint NoiseOffset = -(longint'(1) << (NOISE_W - 1 + NoiseShift));
  localparam logic [SumWidth-1:0] ErrorOffset = SumWidth'(2 * ProductOffset + NoiseOffset +
                                                         ErrorRound);

  localparam logic [ERR_MAG_W-1:0] MagnitudeMax = '1;
  localparam logic [ScaledWidth-1:0] ScaledMask = {ScaledWidth{1'b1}} << CostWidth;

  // One level of 3:2 compressors over every group of three rows
  // Rows past the last used one are zero, so their compressors fold away and the used rows
  // stay at the front.
  function automatic tree_t compress(tree_t rows);
    tree_t next = '0;
    for (int unsigned group = 0; group < TreeRows / 3; group++) begin
      next[2*group] = rows[3*group] ^ rows[3*group+1] ^ rows[3*group+2];
      next[2*group+1] = ((rows[3*group] & rows[3*group+1]) | (rows[3*group] & rows[3*group+2]) |
                         (rows[3*group+1] & rows[3*group+2])) << 1;
    end
    for (int unsigned rest = 0; rest < TreeRows % 3; rest++) begin
      next[2*(TreeRows/3)+rest] = rows[3*(TreeRows/3)+rest];
    end
    return next;
  endfunction

  // Radix-4 Booth row of a tap times one digit of a noise
  // A negative digit inverts the row and leaves its +1 to a bit of the next row. The top bit is
  // flipped, and the constant of the flip replaces the sign extension.
  function automatic logic [RowWidth-1:0] booth_row(logic signed [TAP_W-1:0] tap,
                                                    logic [2:0] digit);
    logic one = digit[1] ^ digit[0];
    logic two = (digit[2] && !digit[1] && !digit[0]) || (!digit[2] && digit[1] && digit[0]);
    logic [RowWidth-1:0] row = ({RowWidth{one}} & {tap[TAP_W-1], tap}) |
        ({RowWidth{two}} & {tap, 1'b0});
    row = row ^ {RowWidth{digit[2]}};
    row[RowWidth-1] = ~row[RowWidth-1];
    return row;
  endfunction

  // Coefficients, each taken one stage ahead of its use
  logic signed [MEAN_W-1:0] mean0;
  logic signed [MEAN_W-1:0] mean1;
  logic signed [MEAN_W-1:0] mean2;
  logic signed [TAP_W-1:0] tap1_q;
  logic signed [TAP_W-1:0] tap2_q;
  logic [RM_W-1:0] scale_q;
  logic [RS_W-1:0] shift_q;
  logic [LOG_W-1:0] log_term_q;

  // Noise, with the two older samples negated
  logic signed [NOISE_W-1:0] noise0_d, noise0_q;
  logic signed [NOISE_W-1:0] negated1_d, negated1_q;
  logic signed [NOISE_W-1:0] negated2_d, negated2_q;
  logic [NOISE_W:0] negated1;
  logic [NOISE_W:0] negated2;

  // Error sum in carry-save form
  // Compressors carry into bits above the used width, and the sum keeps only the rounding carry
  // of its low bits.
  /* verilator lint_off UNUSEDSIGNAL */
  tree_t error_tree;
  tree_t square_tree;
  tree_t scale_tree;
  logic [SumWidth-1:0] error_total;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SumWidth-1:0] error_sum_d, error_sum_q;
  logic [SumWidth-1:0] error_carry_d, error_carry_q;
  logic signed [ErrorWidth-1:0] error_d, error_q;

  // Magnitude and square
  logic error_negative;
  logic [ErrorWidth-2:0] complement;
  logic saturated;
  logic [ERR_MAG_W-1:0] magnitude;
  logic increment;
  logic [SquareWidth-1:0] square_sum_d, square_sum_q;
  logic [SquareWidth-1:0] square_carry_d, square_carry_q;
  logic [SquareHalf:0] square_low;
  logic [SquareWidth-SquareHalf-1:0] square_high;
  logic [SquareWidth-SquareHalf-1:0] square_high_up;
  logic [SquareWidth-1:0] square_d, square_q;

  // Scale, with the low half of its carry chain
  logic [LowWidth:0] scaled_low;
  logic [LowWidth-1:0] scaled_low_d, scaled_low_q;
  logic scaled_low_carry_d, scaled_low_carry_q;
  logic [HighWidth-1:0] scaled_high_sum_d, scaled_high_sum_q;
  logic [HighWidth-1:0] scaled_high_carry_d, scaled_high_carry_q;
  logic [HighWidth-1:0] scaled_high;
  logic [ScaledWidth-1:0] scaled_d, scaled_q;

  // Shift and cap
  logic shift_overflow;
  logic [CostWidth-1:0] quadratic_d, quadratic_q;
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
  // The taps multiply -n1 and -n2, which come from the same subtraction turned round.
  always_comb begin
    noise0_d   = (NOISE_W'(y0_i) <<< MEAN_FRAC) - NOISE_W'(mean0);
    negated1_d = '0;
    negated2_d = '0;
    if (ctx1_i) begin
      negated1_d = NOISE_W'(mean1) - (NOISE_W'(y1_i) <<< MEAN_FRAC);
    end
    if (ctx2_i) begin
      negated2_d = NOISE_W'(mean2) - (NOISE_W'(y2_i) <<< MEAN_FRAC);
    end
  end

  // Reduce 1024 n0 - t1 n1 - t2 n2 + 63 to a carry-save pair
  // Adding 63 before the floor shift gives 8 n0 - ((q + 64) >>> 7) exactly.
  always_comb begin
    negated1   = {negated1_q, 1'b0};
    negated2   = {negated2_q, 1'b0};
    error_tree = '0;
    for (int unsigned digit = 0; digit < Digits; digit++) begin
      error_tree[2*digit]   = TreeWidth'(booth_row(tap1_q, negated1[2*digit+:3])) << (2 * digit);
      error_tree[2*digit+1] = TreeWidth'(booth_row(tap2_q, negated2[2*digit+:3])) << (2 * digit);
    end
    for (int unsigned digit = 1; digit < Digits; digit++) begin
      error_tree[2*digit][2*digit-2]   = negated1[2*digit];
      error_tree[2*digit+1][2*digit-2] = negated2[2*digit];
    end
    error_tree[2*Digits] = TreeWidth'({~noise0_q[NOISE_W-1], noise0_q[NOISE_W-2:0]}) << NoiseShift;
    error_tree[2*Digits+1] = TreeWidth'(ErrorOffset);
    error_tree[2*Digits+2][2*Digits-2] = negated1[2*Digits];
    error_tree[2*Digits+3][2*Digits-2] = negated2[2*Digits];
    for (int unsigned level = 0; level < ErrorLevels; level++) begin
      error_tree = compress(error_tree);
    end
    error_sum_d   = error_tree[0][SumWidth-1:0];
    error_carry_d = error_tree[1][SumWidth-1:0];
  end

  // Add the pair and drop the fraction below the error's
  assign error_total = error_sum_q + error_carry_q;
  assign error_d = error_total[SumWidth-1:ErrorShift];

  // Saturate the magnitude and reduce its square to a carry-save pair
  // The complement of a negative error is |e| - 1, so a last row of 2 (|e| - 1) + 1 completes the
  // square and no increment follows the carry chain.
  always_comb begin
    error_negative = error_q[ErrorWidth-1];
    complement = error_q[ErrorWidth-2:0] ^ {(ErrorWidth - 1) {error_negative}};
    saturated = |complement[ErrorWidth-2:ERR_MAG_W] ||
        (error_negative && &complement[ERR_MAG_W-1:0]);
    magnitude = complement[ERR_MAG_W-1:0] | {ERR_MAG_W{saturated}};
    increment = error_negative && !saturated;

    square_tree = '0;
    for (int unsigned row = 0; row < ERR_MAG_W; row++) begin
      square_tree[row][2*row] = magnitude[row];
      for (int unsigned column = row + 1; column < ERR_MAG_W; column++) begin
        square_tree[row][row+column+1] = magnitude[row] && magnitude[column];
      end
    end
    square_tree[ERR_MAG_W] = increment ? TreeWidth'({magnitude, 1'b1}) : '0;
    for (int unsigned level = 0; level < SquareLevels; level++) begin
      square_tree = compress(square_tree);
    end
    square_sum_d   = square_tree[0][SquareWidth-1:0];
    square_carry_d = square_tree[1][SquareWidth-1:0];
  end

  // Add the pair of the square, with both sums of the high half ready for the low carry
  // A single chain over all 26 bits leaves too little of the period for the wires of the full
  // design.
  always_comb begin
    square_low = (SquareHalf + 1)'(square_sum_q[SquareHalf-1:0]) +
        (SquareHalf + 1)'(square_carry_q[SquareHalf-1:0]);
    square_high = square_sum_q[SquareWidth-1:SquareHalf] + square_carry_q[SquareWidth-1:SquareHalf];
    square_high_up = square_sum_q[SquareWidth-1:SquareHalf] +
        square_carry_q[SquareWidth-1:SquareHalf] + 1'b1;
    square_d = {square_low[SquareHalf] ? square_high_up : square_high, square_low[SquareHalf-1:0]};
  end

  // Multiply by the reciprocal variance and add the low half
  // Every row is positive and the product fits, so the pair adds up without a lost carry.
  always_comb begin
    scale_tree = '0;
    for (int unsigned row = 0; row < RM_W; row++) begin
      scale_tree[row] = scale_q[row] ? TreeWidth'(square_q) << row : '0;
    end
    for (int unsigned level = 0; level < ScaleLevels; level++) begin
      scale_tree = compress(scale_tree);
    end
    scaled_low = (LowWidth + 1)'(scale_tree[0][LowWidth-1:0]) +
        (LowWidth + 1)'(scale_tree[1][LowWidth-1:0]);
    scaled_low_d = scaled_low[LowWidth-1:0];
    scaled_low_carry_d = scaled_low[LowWidth];
    scaled_high_sum_d = scale_tree[0][ScaledWidth-1:LowWidth];
    scaled_high_carry_d = scale_tree[1][ScaledWidth-1:LowWidth];
  end

  // Add the high half with the registered carry
  assign scaled_high = scaled_high_sum_q + scaled_high_carry_q + HighWidth'(scaled_low_carry_q);
  assign scaled_d = {scaled_high, scaled_low_q};

  // Shift and cap the quadratic term, and add the log term to the a-priori term
  // C fills the low bits, so the term is capped exactly when a bit above them is set. A mask
  // finds that bit, and the shifter only forms the low bits.
  always_comb begin
    shift_overflow = |(scaled_q & (ScaledMask << shift_q));
    quadratic_d = CostWidth'(scaled_q >> shift_q) | {CostWidth{shift_overflow}};
    log_prior_d = GAMMA_W'(log_term_q) + prior_i;
  end

  // Add the two parts, or take a alone on flat steps
  always_comb begin
    open_sum = GAMMA_W'(quadratic_q) + log_prior_q;
    gamma_d  = flat_i ? prior_late_i : open_sum;
  end

  // Pipeline registers
  always_ff @(posedge clk_i) begin
    noise0_q            <= noise0_d;
    negated1_q          <= negated1_d;
    negated2_q          <= negated2_d;
    error_sum_q         <= error_sum_d;
    error_carry_q       <= error_carry_d;
    error_q             <= error_d;
    square_sum_q        <= square_sum_d;
    square_carry_q      <= square_carry_d;
    square_q            <= square_d;
    scaled_low_q        <= scaled_low_d;
    scaled_low_carry_q  <= scaled_low_carry_d;
    scaled_high_sum_q   <= scaled_high_sum_d;
    scaled_high_carry_q <= scaled_high_carry_d;
    scaled_q            <= scaled_d;
    quadratic_q         <= quadratic_d;
    log_prior_q         <= log_prior_d;
    gamma_q             <= gamma_d;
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
      settle_q <= {
        settle_q[BMU_LAT-2:0], !$isunknown({y0_i, y1_i, y2_i, ctx1_i, ctx2_i, det_i[parity_i]})
      };
    end
  end

  assign settled = settle_q[BMU_LAT-1];

  // Reference of each carry-save pair, from the operators
  localparam longint SumLimit = longint'(1) << (SumWidth - 1);

  longint error_reference;
  longint magnitude_reference;
  longint square_reference;
  longint square_reference_q;
  logic [RM_W-1:0] scale_reference_q;
  logic error_fits;

  assign error_reference = (longint'(noise0_q) <<< NoiseShift) +
      longint'(tap1_q) * longint'(negated1_q) + longint'(tap2_q) * longint'(negated2_q) +
      ErrorRound;
  assign error_fits = error_reference >= -SumLimit && error_reference < SumLimit;
  assign magnitude_reference = (error_q < 0) ? -longint'(error_q) : longint'(error_q);
  assign square_reference = (magnitude_reference > longint'(MagnitudeMax)) ?
      longint'(MagnitudeMax) ** 2 : magnitude_reference ** 2;

  always_ff @(posedge clk_i) begin
    square_reference_q <= longint'(square_q);
    scale_reference_q  <= scale_q;
  end

  // Check each pair and the split carry chain against its reference
  `BHR_ASSERT(a_error_fits, settled |-> error_fits)
  `BHR_ASSERT(a_error_pair, settled |-> error_sum_d + error_carry_d == SumWidth'(error_reference))
  `BHR_ASSERT(a_square_pair,
              settled |-> longint'(square_sum_d) + longint'(square_carry_d) == square_reference)
  `BHR_ASSERT(a_scaled, settled |-> longint'(scaled_d) == square_reference_q * scale_reference_q)

  // Reference of the last two stages: min(C, (s rm) >> rs) + lterm, then zeroed or raised by a
  longint reference_quadratic;
  longint reference_cost_q;
  longint reference_gamma;

  assign reference_quadratic = longint'(scaled_q) >> shift_q;

  always_ff @(posedge clk_i) begin
    reference_cost_q <= ((reference_quadratic > longint'(COST_CAP)) ? longint'(COST_CAP) :
        reference_quadratic) + longint'(log_term_q);
  end

  assign reference_gamma = (flat_i ? 0 : reference_cost_q) + longint'(prior_late_i);

  // Check the split of cap and adds against the reference
  `BHR_ASSERT(a_gamma_reference, settled |-> longint'(gamma_d) == reference_gamma)
`endif

  // Check the narrowed widths
  `BHR_ASSERT_INIT(a_cost_width, COST_CAP == (1 << CostWidth) - 1)
  `BHR_ASSERT_INIT(
      a_log_width,
      (1 << LOG_W) - 1 <= LTERM_MAX && COST_CAP + LTERM_MAX + APRI_CAP < (1 << GAMMA_W))
  `BHR_ASSERT_INIT(a_error_shift, ErrorShift >= 1 && ErrorShift < TAP_FRAC && ERR_FRAC >= MEAN_FRAC)
  `BHR_ASSERT_INIT(
      a_sum_width,
      (NoiseBound << NoiseShift) + (NoiseBound << TAP_W) + ErrorRound < (longint'(1) << (SumWidth - 1)))
  `BHR_ASSERT_INIT(a_noise_width, NoiseBound <= (1 << (NOISE_W - 1)))
  `BHR_ASSERT_INIT(a_tree_rows, SquareRows <= TreeRows && ScaleRows <= TreeRows)
  `BHR_ASSERT_INIT(a_digits, NOISE_W % 2 == 0)

endmodule
