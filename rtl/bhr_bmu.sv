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
  localparam int unsigned PatternStages = 6;
  localparam int unsigned MeanStage = 1;
  localparam int unsigned TapStage = MeanStage + 1;
  localparam int unsigned ScaleStage = MeanStage + 4;
  localparam int unsigned ShiftStage = MeanStage + 5;
  localparam int unsigned CostStage = MeanStage + PatternStages;
  localparam int unsigned PriorStage = CostStage - 2;

  localparam int unsigned CostWidth = $clog2(COST_CAP + 1);
  localparam int unsigned PriorMagWidth = LLR_W;
  localparam int unsigned PriorProductWidth = PriorMagWidth + SA_W;
  localparam int unsigned PriorShiftedWidth = PriorProductWidth - SA_FRAC;

  localparam logic [PriorShiftedWidth-1:0] PriorCap = PriorShiftedWidth'(APRI_CAP);
  localparam logic [GAMMA_W:0] CostCap = (GAMMA_W + 1)'(COST_CAP);
  localparam logic signed [GAMMA_W:0] ApriMax = (GAMMA_W + 1)'(APRI_CAP);

  // Record input
  logic signed [SAMPLE_W-1:0] y0_q;
  logic signed [SAMPLE_W-1:0] y1_q;
  logic signed [SAMPLE_W-1:0] y2_q;
  logic ctx1_q;
  logic ctx2_q;

  // Step pipeline
  logic [ShiftStage:1] parity_q;
  logic [CostStage:1] flat_q;
  logic signed [LLR_W-1:0] llr_q[1:PriorStage];

  // A-priori term
  logic [SA_W-1:0] prior_scale;
  logic signed [LLR_W-1:0] prior_llr;
  logic [PriorMagWidth-1:0] prior_mag;
  logic [PriorShiftedWidth-1:0] prior_shifted_d, prior_shifted_q;
  logic prior_positive_d, prior_positive_q;
  logic prior_negative_d, prior_negative_q;
  logic [GAMMA_W-1:0] prior_capped;
  logic [GAMMA_W-1:0] prior_one_d, prior_one_q;
  logic [GAMMA_W-1:0] prior_zero_d, prior_zero_q;
  logic signed [GAMMA_W:0] apri_d, apri_q;

  // Register the record and shift the step fields along
  always_ff @(posedge clk_i) begin
    y0_q     <= rec_i.y0;
    y1_q     <= rec_i.y1;
    y2_q     <= rec_i.y2;
    ctx1_q   <= rec_i.ctx1;
    ctx2_q   <= rec_i.ctx2;
    parity_q <= {parity_q[ShiftStage-1:1], parity_i};
    flat_q   <= {flat_q[CostStage-1:1], rec_i.flat};
    llr_q[1] <= rec_i.apri;
    for (int unsigned stage = 2; stage <= PriorStage; stage++) begin
      llr_q[stage] <= llr_q[stage-1];
    end
  end

  // Scale the a-priori LLR by SA
  always_comb begin
    prior_scale = snap_i[parity_q[PriorStage]].ctl.sa;
    prior_llr = llr_q[PriorStage];
    prior_mag = $unsigned(prior_llr[LLR_W-1] ? -prior_llr : prior_llr);
    prior_shifted_d = PriorShiftedWidth'((PriorProductWidth'(prior_mag) * PriorProductWidth'(prior_scale))
                                         >> SA_FRAC);
    prior_positive_d = (prior_llr > 0);
    prior_negative_d = (prior_llr < 0);
  end

  // Cap and steer to the half that disagrees with the sign
  always_comb begin
    if (prior_shifted_q > PriorCap) begin
      prior_capped = GAMMA_W'(PriorCap);
    end else begin
      prior_capped = GAMMA_W'(prior_shifted_q);
    end
    prior_one_d  = prior_positive_q ? prior_capped : '0;
    prior_zero_d = prior_negative_q ? prior_capped : '0;
  end

  assign apri_d = $signed({1'b0, prior_one_q}) - $signed({1'b0, prior_zero_q});

  always_ff @(posedge clk_i) begin
    prior_shifted_q  <= prior_shifted_d;
    prior_positive_q <= prior_positive_d;
    prior_negative_q <= prior_negative_d;
    prior_one_q      <= prior_one_d;
    prior_zero_q     <= prior_zero_d;
    apri_q           <= apri_d;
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
      settle_q <= {settle_q[BMU_LAT-2:0], 1'b1};
    end
    flat_out_q <= flat_q[CostStage];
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
      logic [CostWidth-1:0] cost;
      logic [GAMMA_W-1:0] channel;
      logic [GAMMA_W-1:0] prior;
      logic [GAMMA_W-1:0] gamma_d, gamma_q;

      assign det[0] = snap_i[0].det[p];
      assign det[1] = snap_i[1].det[p];

      bhr_bmu_pattern u_pattern (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .y0_i          (y0_q),
          .y1_i          (y1_q),
          .y2_i          (y2_q),
          .ctx1_i        (ctx1_q),
          .ctx2_i        (ctx2_q),
          .det_i         (det),
          .mean_parity_i (parity_q[MeanStage]),
          .tap_parity_i  (parity_q[TapStage]),
          .scale_parity_i(parity_q[ScaleStage]),
          .shift_parity_i(parity_q[ShiftStage]),
          .cost_o        (cost)
      );

      // Zero the channel cost of flat steps and add the a-priori term
      always_comb begin
        channel = flat_q[CostStage] ? '0 : GAMMA_W'(cost);
        prior   = Newest ? prior_one_q : prior_zero_q;
        gamma_d = channel + prior;
      end

      always_ff @(posedge clk_i) begin
        gamma_q <= gamma_d;
      end

      assign gamma_o[p] = gamma_q;

      // Keep the channel part within 0 to COST_CAP, and at 0 on flat steps
      `BHR_ASSERT(a_gamma_low,
                  settled |-> {1'b0, gamma_o[p]} >= (Newest ? apri_one_out : apri_zero_out))
      `BHR_ASSERT(
          a_gamma_high,
          settled |-> {1'b0, gamma_o[p]} <= (Newest ? apri_one_out : apri_zero_out) + CostCap)
      `BHR_ASSERT(
          a_flat_equal,
          settled && flat_out_q |-> {1'b0, gamma_o[p]} == (Newest ? apri_one_out : apri_zero_out))
    end else begin : g_unbuilt
      assign gamma_o[p] = '0;
    end
  end

  `BHR_ASSERT_INIT(a_latency, CostStage + 1 == BMU_LAT)
  `BHR_ASSERT_INIT(a_patterns, PATTERNS >= 1 && PATTERNS <= NPAT)
  `BHR_ASSERT_INIT(a_gamma_width, COST_CAP + APRI_CAP < (1 << GAMMA_W))
  `BHR_ASSERT_KNOWN(a_parity_known, parity_i)
  `BHR_ASSERT(a_prior_one_sided, settled |-> prior_one_q == '0 || prior_zero_q == '0)
  `BHR_ASSERT(a_apri_cap, settled |-> apri_o <= ApriMax && apri_o >= -ApriMax)

endmodule
