// Adaptation candidate selection

`include "bhr_assert.svh"

module bhr_rls_cand
  import bhr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,  // verilator lint_off SYNCASYNCNET // disable iff of the assertions samples the reset

    input logic         cand_valid_i,
    input bhr_cand_t    cand_i,
    input bhr_rls_cfg_t cfg_i,

    output logic                                   pick_valid_o,
    output logic         [PAT_W-1:0]               pick_pattern_o,
    output logic         [TAG_W-1:0]               pick_tag_o,
    output logic signed  [      2:0][SAMPLE_W-1:0] pick_samples_o,
    output bhr_rls_cfg_t                           pick_cfg_o
);

  localparam int unsigned History = PAT_W - 1;
  localparam logic [RUN_W-1:0] RunMax = '1;
  // Bits k-4-MARGIN to k must be clear, so the run ending at bit k must reach MARGIN + 5.
  localparam int unsigned RunNeeded = History + 1;
  localparam int unsigned BeatBits = 2;
  localparam logic [1:0] FullContext = 2'd2;

  // Registered transfer and sector controls
  logic rec_valid_q;
  // verilator lint_off UNUSEDSIGNAL // the sector end is timed in bhr_rls from the port
  bhr_cand_t rec_q;
  // verilator lint_on UNUSEDSIGNAL
  bhr_rls_cfg_t sector_cfg_q;
  bhr_rls_cfg_t sector_cfg_d;

  // History of the sector's earlier bits, index 0 the newest
  logic [History-1:0] bit_hist_q;
  logic [History-1:0] confident_hist_q;
  logic signed [1:0][SAMPLE_W-1:0] sample_hist_q;
  logic [RUN_W-1:0] run_q;
  logic [RUN_W-1:0] run_d;
  logic [1:0] context_q;
  logic [1:0] context_d;

  // Per-bit terms of the registered transfer
  bhr_llr_t beat_bit[BeatBits];
  logic [BeatBits-1:0] bit_value;
  logic [BeatBits-1:0] confident;
  logic [RUN_W-1:0] run_before;
  logic [RUN_W-1:0] run_at[BeatBits];
  logic [RUN_W-1:0] run_needed;
  logic [1:0] context_before;
  logic enabled;
  logic [PAT_W-1:0] pattern[BeatBits];
  logic [PAT_W-1:0] confident_pattern[BeatBits];
  logic signed [2:0][SAMPLE_W-1:0] samples[BeatBits];
  logic [BeatBits-1:0] clear_behind;
  logic [BeatBits-1:0] clear_ahead;
  logic [BeatBits-1:0] eligible;

  // Chosen candidate
  logic pick_valid_q;
  logic [PAT_W-1:0] pick_pattern_q;
  logic [TAG_W-1:0] pick_tag_q;
  logic signed [2:0][SAMPLE_W-1:0] pick_samples_q;
  bhr_rls_cfg_t pick_cfg_q;

  // Clamp the forgetting exponent at capture
  always_comb begin
    sector_cfg_d = cfg_i;
    if (cfg_i.forget_k < FORGET_K_W'(FORGET_K_MIN)) begin
      sector_cfg_d.forget_k = FORGET_K_W'(FORGET_K_MIN);
    end else if (cfg_i.forget_k > FORGET_K_W'(FORGET_K_MAX)) begin
      sector_cfg_d.forget_k = FORGET_K_W'(FORGET_K_MAX);
    end
  end

  // Register the transfer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= cand_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_valid_i) begin
      rec_q <= cand_i;
    end
  end

  // Capture the sector's controls at its first transfer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sector_cfg_q <= '0;
    end else if (cand_valid_i && cand_i.first) begin
      sector_cfg_q <= sector_cfg_d;
    end
  end

  // Form both bits of the transfer
  assign beat_bit[0] = rec_q.bit0;
  assign beat_bit[1] = rec_q.bit1;

  always_comb begin
    for (int unsigned index = 0; index < BeatBits; index++) begin
      bit_value[index] = rec_q.training ? beat_bit[index].known : beat_bit[index].dec;
      confident[index] = beat_bit[index].appmag >= sector_cfg_q.threshold;
    end
  end

  // Count clear bits behind, from the sector start as if clear
  assign run_before = rec_q.first ? RunMax : run_q;
  assign context_before = rec_q.first ? 2'd0 : context_q;

  always_comb begin
    logic [RUN_W-1:0] previous;
    previous = run_before;
    for (int unsigned index = 0; index < BeatBits; index++) begin
      if (beat_bit[index].erase) begin
        run_at[index] = '0;
      end else if (previous == RunMax) begin
        run_at[index] = RunMax;
      end else begin
        run_at[index] = previous + 1'b1;
      end
      previous = run_at[index];
    end
  end

  assign run_d = run_at[BeatBits-1];
  assign run_needed = RUN_W'(sector_cfg_q.margin) + RUN_W'(RunNeeded);
  assign context_d = (context_before == FullContext) ? FullContext : context_before + 1'b1;

  // Patterns and samples, p[0] the newest bit
  assign pattern[0] = {bit_hist_q, bit_value[0]};
  assign pattern[1] = {bit_hist_q[History-2:0], bit_value[0], bit_value[1]};
  assign confident_pattern[0] = {confident_hist_q, confident[0]};
  assign confident_pattern[1] = {confident_hist_q[History-2:0], confident[0], confident[1]};
  assign samples[0] = {sample_hist_q[1], sample_hist_q[0], beat_bit[0].y};
  assign samples[1] = {sample_hist_q[0], beat_bit[0].y, beat_bit[1].y};

  // Apply the candidate rules
  assign enabled = rec_q.training ? sector_cfg_q.train_en : sector_cfg_q.dd_en;

  always_comb begin
    for (int unsigned index = 0; index < BeatBits; index++) begin
      clear_behind[index] = run_at[index] >= run_needed;
      clear_ahead[index] = beat_bit[index].gap > DIST_W'(sector_cfg_q.margin);
      eligible[index] = rec_valid_q && enabled && context_before == FullContext &&
          (rec_q.training || &confident_pattern[index]) && clear_behind[index] &&
          clear_ahead[index];
    end
  end

  // Keep the sector's history
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      context_q <= '0;
    end else if (rec_valid_q) begin
      run_q <= run_d;
      context_q <= context_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_valid_q) begin
      bit_hist_q <= pattern[1][History-1:0];
      confident_hist_q <= confident_pattern[1][History-1:0];
      sample_hist_q <= {beat_bit[0].y, beat_bit[1].y};
    end
  end

  // Take the first eligible bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= |eligible;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|eligible) begin
      pick_pattern_q <= eligible[0] ? pattern[0] : pattern[1];
      pick_samples_q <= eligible[0] ? samples[0] : samples[1];
      pick_tag_q <= rec_q.tag;
      pick_cfg_q <= sector_cfg_q;
    end
  end

  assign pick_valid_o = pick_valid_q;
  assign pick_pattern_o = pick_pattern_q;
  assign pick_tag_o = pick_tag_q;
  assign pick_samples_o = pick_samples_q;
  assign pick_cfg_o = pick_cfg_q;

`ifndef SYNTHESIS
  // Check the record stream
  logic in_sector_q;
  logic [TAG_W-1:0] sector_tag_q;
  logic sector_training_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_sector_q <= 1'b0;
      sector_tag_q <= '0;
      sector_training_q <= 1'b0;
    end else if (cand_valid_i) begin
      in_sector_q <= !cand_i.last;
      if (cand_i.first) begin
        sector_tag_q <= cand_i.tag;
        sector_training_q <= cand_i.training;
      end
    end
  end

  `BHR_ASSERT_KNOWN(CandValidKnown_A, cand_valid_i)
  `BHR_ASSERT(CandKnown_A, cand_valid_i |-> !$isunknown(cand_i))
  `BHR_ASSERT(CfgKnown_A, cand_valid_i && cand_i.first |-> !$isunknown(cfg_i))
  `BHR_ASSERT(FirstOpensSector_A, cand_valid_i |-> cand_i.first == !in_sector_q)
  // Derive the record rules
  logic same_sector;
  logic gap_in_range;
  logic [DIST_W-1:0] gap_of_bit0;
  logic forget_k_in_range;

  assign same_sector = cand_i.tag == sector_tag_q && cand_i.training == sector_training_q;
  assign gap_in_range = cand_i.bit0.gap <= DIST_W'(DIST_SAT) &&
      cand_i.bit1.gap <= DIST_W'(DIST_SAT) && cand_i.bit0.gap != '0 && cand_i.bit1.gap != '0;
  assign gap_of_bit0 = cand_i.bit1.erase ? DIST_W'(1) :
      (cand_i.bit1.gap == DIST_W'(DIST_SAT)) ? DIST_W'(DIST_SAT) : cand_i.bit1.gap + 1'b1;
  assign forget_k_in_range = sector_cfg_q.forget_k >= FORGET_K_W'(FORGET_K_MIN) &&
      sector_cfg_q.forget_k <= FORGET_K_W'(FORGET_K_MAX);

  `BHR_ASSERT(SectorFieldsHeld_A, cand_valid_i && !cand_i.first |-> same_sector)
  `BHR_ASSERT(GapInRange_A, cand_valid_i |-> gap_in_range)
  `BHR_ASSERT(GapSteps_A, cand_valid_i |-> cand_i.bit0.gap == gap_of_bit0)
  `BHR_ASSERT(ClampedK_A, rec_valid_q |-> forget_k_in_range)
  `BHR_ASSERT_KNOWN(PickKnown_A, pick_valid_o)
  `BHR_ASSERT(PickPayloadKnown_A, pick_valid_o |-> !$isunknown({pick_pattern_o, pick_tag_o,
                                                                pick_samples_o}))

  // Cover each reason a candidate is passed over
  logic context_full;
  logic rule_base;
  assign context_full = context_before == FullContext;
  assign rule_base = rec_valid_q && enabled && context_full;

  `BHR_COVER(SkipDisabled_C, rec_valid_q && !enabled && context_full)
  `BHR_COVER(SkipShortContext_C, rec_valid_q && enabled && !context_full)
  `BHR_COVER(SkipLowConfidence_C, rule_base && !rec_q.training && !(&confident_pattern[0]))
  `BHR_COVER(SkipErasureBehind_C, rule_base && !clear_behind[0])
  `BHR_COVER(SkipErasureAhead_C, rule_base && clear_behind[0] && !clear_ahead[0])
  `BHR_COVER(SecondBitIgnored_C, eligible[0] && eligible[1])
  `BHR_COVER(SecondBitChosen_C, !eligible[0] && eligible[1])
  `BHR_COVER(MarginMaxNoErasure_C,
             eligible[0] && sector_cfg_q.margin == '1 && beat_bit[0].gap == DIST_W'(DIST_SAT))
  logic gap_at_margin;
  assign gap_at_margin = beat_bit[0].gap == DIST_W'(sector_cfg_q.margin);

  `BHR_COVER(ErasureAtMarginAhead_C,
             rule_base && clear_behind[0] && gap_at_margin && sector_cfg_q.margin != '0)
  `BHR_COVER(ErasureAtMarginBehind_C,
             rule_base && run_at[0] == run_needed - 1'b1 && sector_cfg_q.margin != '0)
  `BHR_COVER(ErasureMarginMaxAhead_C, rule_base && sector_cfg_q.margin == '1 && gap_at_margin)

`endif

endmodule
