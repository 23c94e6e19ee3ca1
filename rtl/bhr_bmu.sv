// Branch metric unit

`include "bhr_assert.svh"

module bhr_bmu
  import bhr_pkg::*;
#(
    parameter int unsigned PATTERNS = NPAT
) (
    input logic clk_i,
    input logic rst_ni,

    // verilator lint_off UNUSEDSIGNAL
    // The lane keeps its own copy of erase, known and gap, SO belongs to the LLR former, and a
    // reduced build leaves the coefficients of the other patterns unread.
    input bhr_rec_t  rec_i,
    input logic      parity_i,
    input bhr_snap_t snap_i  [2],
    // verilator lint_on UNUSEDSIGNAL

    output logic        [ NPAT-1:0][GAMMA_W-1:0] gamma_o,
    output logic signed [GAMMA_W:0]              apri_o
);

  // Stages, counted in registers after the record input
  localparam int unsigned PriorScaleStage = 4;
  localparam int unsigned ScaleSelectStage = 4;
  localparam int unsigned ShiftSelectStage = 6;
  localparam int unsigned PriorStage = 7;
  localparam int unsigned CapStage = 8;
  localparam int unsigned GammaStage = 9;

  localparam int unsigned PriorMagWidth = LLR_W - 1;
  localparam int unsigned PriorProductWidth = PriorMagWidth + SA_W + 1;
  localparam int unsigned PriorShiftedWidth = PriorProductWidth - SA_FRAC;

  localparam logic [PriorShiftedWidth-1:0] PriorCap = PriorShiftedWidth'(APRI_CAP);
  localparam logic [GAMMA_W:0] CostMax = (GAMMA_W + 1)'(COST_CAP + LTERM_MAX);
  localparam logic signed [GAMMA_W:0] ApriMax = (GAMMA_W + 1)'(APRI_CAP);

  // Step pipeline
  logic [ShiftSelectStage:1] parity_q;
  logic [CapStage:1] flat_q;
  logic signed [LLR_W-1:0] llr_q[1:PriorScaleStage+1];

  // A-priori term
  logic [SA_W-1:0] prior_scale_q;
  logic signed [LLR_W-1:0] prior_llr;
  logic prior_sign;
  logic [PriorMagWidth-1:0] prior_complement;
  logic [PriorProductWidth-1:0] prior_rows[PriorMagWidth+1];
  logic [PriorProductWidth-1:0] prior_first_sum;
  logic [PriorProductWidth-1:0] prior_first_carry;
  logic [PriorProductWidth-1:0] prior_second_sum;
  logic [PriorProductWidth-1:0] prior_second_carry;
  logic [PriorProductWidth-1:0] prior_third_sum;
  logic [PriorProductWidth-1:0] prior_third_carry;
  logic [PriorProductWidth-1:0] prior_sum_d, prior_sum_q;
  logic [PriorProductWidth-1:0] prior_carry_d, prior_carry_q;
  // The fraction bits of the product are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PriorProductWidth-1:0] prior_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PriorShiftedWidth-1:0] prior_shifted;
  logic prior_positive_d, prior_positive_q;
  logic prior_negative_d, prior_negative_q;
  logic [GAMMA_W-1:0] prior_capped;
  logic [GAMMA_W-1:0] prior_one_d, prior_one_q;
  logic [GAMMA_W-1:0] prior_zero_d, prior_zero_q;
  logic [GAMMA_W-1:0] prior_one_late_q;
  logic [GAMMA_W-1:0] prior_zero_late_q;
  logic signed [GAMMA_W:0] apri_d, apri_q;

  // 3:2 compressor over whole rows
  function automatic logic [2*PriorProductWidth-1:0] compress(logic [PriorProductWidth-1:0] first,
                                                              logic [PriorProductWidth-1:0] second,
                                                              logic [PriorProductWidth-1:0] third);
    logic [PriorProductWidth-1:0] sum = first ^ second ^ third;
    logic [PriorProductWidth-1:0] carry = ((first & second) | (first & third) | (second & third)) << 1;
    return {carry, sum};
  endfunction

  // Shift the step fields along
  always_ff @(posedge clk_i) begin
    parity_q <= {parity_q[ShiftSelectStage-1:1], parity_i};
    flat_q   <= {flat_q[CapStage-1:1], rec_i.flat};
    llr_q[1] <= rec_i.apri;
    for (int unsigned stage = 2; stage <= PriorScaleStage + 1; stage++) begin
      llr_q[stage] <= llr_q[stage-1];
    end
  end

  // Take SA one stage ahead of the multiply
  always_ff @(posedge clk_i) begin
    prior_scale_q <= snap_i[parity_q[PriorScaleStage]].ctl.sa;
  end

  // Reduce |lambda| x SA to a carry-save pair
  // The complement of a negative LLR is |lambda| - 1, so one more row of SA completes the product.
  always_comb begin
    prior_llr = llr_q[PriorScaleStage+1];
    prior_sign = prior_llr[LLR_W-1];
    prior_complement = prior_llr[PriorMagWidth-1:0] ^ {PriorMagWidth{prior_sign}};
    for (int unsigned row = 0; row < PriorMagWidth; row++) begin
      prior_rows[row] = prior_complement[row] ? PriorProductWidth'(prior_scale_q) << row : '0;
    end
    prior_rows[PriorMagWidth] = prior_sign ? PriorProductWidth'(prior_scale_q) : '0;
    {prior_first_carry, prior_first_sum} = compress(prior_rows[0], prior_rows[1], prior_rows[2]);
    {prior_second_carry, prior_second_sum} = compress(prior_rows[3], prior_rows[4], prior_rows[5]);
    {prior_third_carry, prior_third_sum} =
        compress(prior_first_sum, prior_first_carry, prior_second_sum);
    {prior_carry_d, prior_sum_d} = compress(prior_third_sum, prior_third_carry, prior_second_carry);
    prior_positive_d = (prior_llr > 0);
    prior_negative_d = (prior_llr < 0);
  end

  // Add the pair, cap, and steer to the half that disagrees with the sign
  always_comb begin
    prior_product = prior_sum_q + prior_carry_q;
    prior_shifted = prior_product[PriorProductWidth-1:SA_FRAC];
    if (prior_shifted > PriorCap) begin
      prior_capped = GAMMA_W'(PriorCap);
    end else begin
      prior_capped = GAMMA_W'(prior_shifted);
    end
    prior_one_d  = prior_positive_q ? prior_capped : '0;
    prior_zero_d = prior_negative_q ? prior_capped : '0;
  end

  assign apri_d = $signed({1'b0, prior_one_late_q}) - $signed({1'b0, prior_zero_late_q});

  always_ff @(posedge clk_i) begin
    prior_sum_q       <= prior_sum_d;
    prior_carry_q     <= prior_carry_d;
    prior_positive_q  <= prior_positive_d;
    prior_negative_q  <= prior_negative_d;
    prior_one_q       <= prior_one_d;
    prior_zero_q      <= prior_zero_d;
    prior_one_late_q  <= prior_one_q;
    prior_zero_late_q <= prior_zero_q;
    apri_q            <= apri_d;
  end

  assign apri_o = apri_q;

`ifndef SYNTHESIS
  // Hold the checks off until every stage has been loaded since reset
  logic [BMU_LAT-1:0] settle_q;
  logic settled;
  logic flat_out_q;
  logic [GAMMA_W:0] apri_one_out;
  logic [GAMMA_W:0] apri_zero_out;

  // Reset synchronously, because rst_ni is also sampled by every check
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else begin
      settle_q <= {settle_q[BMU_LAT-2:0], !$isunknown({rec_i, parity_i, snap_i[parity_i]})};
    end
    flat_out_q <= flat_q[CapStage];
  end

  assign settled = settle_q[BMU_LAT-1];

  // Split the signed output term back into its one-sided parts
  assign apri_one_out = (apri_o > 0) ? $unsigned(apri_o) : '0;
  assign apri_zero_out = (apri_o < 0) ? $unsigned(-apri_o) : '0;
`endif

  // Pattern units
  for (genvar p = 0; p < NPAT; p++) begin : g_pattern
    if (p < PATTERNS) begin : g_built
      localparam bit Newest = p[0];

      bhr_det_t [1:0] det;

      assign det[0] = snap_i[0].det[p];
      assign det[1] = snap_i[1].det[p];

      bhr_bmu_pattern u_pattern (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .y0_i          (rec_i.y0),
          .y1_i          (rec_i.y1),
          .y2_i          (rec_i.y2),
          .ctx1_i        (rec_i.ctx1),
          .ctx2_i        (rec_i.ctx2),
          .det_i         (det),
          .parity_i      (parity_i),
          .scale_parity_i(parity_q[ScaleSelectStage]),
          .shift_parity_i(parity_q[ShiftSelectStage]),
          .flat_i        (flat_q[CapStage]),
          .prior_i       (Newest ? prior_one_q : prior_zero_q),
          .prior_late_i  (Newest ? prior_one_late_q : prior_zero_late_q),
          .gamma_o       (gamma_o[p])
      );

      // Keep the channel part within 0 to C + L, and at 0 on flat steps
      `BHR_ASSERT(a_gamma_low,
                  settled |-> {1'b0, gamma_o[p]} >= (Newest ? apri_one_out : apri_zero_out))
      `BHR_ASSERT(
          a_gamma_high,
          settled |-> {1'b0, gamma_o[p]} <= (Newest ? apri_one_out : apri_zero_out) + CostMax)
      `BHR_ASSERT(
          a_flat_equal,
          settled && flat_out_q |-> {1'b0, gamma_o[p]} == (Newest ? apri_one_out : apri_zero_out))
    end else begin : g_unbuilt
      assign gamma_o[p] = '0;
    end
  end

  `BHR_ASSERT_INIT(a_latency, GammaStage == BMU_LAT && CapStage + 1 == GammaStage)
  `BHR_ASSERT_INIT(a_prior_stage, PriorStage + 1 == CapStage)
  `BHR_ASSERT_INIT(a_prior_rows, PriorMagWidth + 1 == 6)
  `BHR_ASSERT_INIT(a_patterns, PATTERNS >= 1 && PATTERNS <= NPAT)
  `BHR_ASSERT_INIT(a_gamma_width, COST_CAP + LTERM_MAX + APRI_CAP < (1 << GAMMA_W))
  `BHR_ASSERT_KNOWN(a_parity_known, parity_i)
  `BHR_ASSERT(a_prior_one_sided, settled |-> prior_one_q == '0 || prior_zero_q == '0)
  `BHR_ASSERT(a_apri_cap, settled |-> apri_o <= ApriMax && apri_o >= -ApriMax)

endmodule
