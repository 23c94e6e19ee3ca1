// Candidate rules proof harness

`include "bhr_assert.svh"

module bhr_rls_cand_check
  import bhr_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic         cand_valid_i,
    input bhr_cand_t    cand_i,
    input bhr_rls_cfg_t cfg_i,

    output logic pick_bit0_o,
    output logic pick_bit1_o,
    output logic both_eligible_o,
    output logic skip_threshold_o,
    output logic skip_behind_o,
    output logic skip_ahead_o,
    output logic edge_behind_o,
    output logic edge_ahead_o
);

  localparam int unsigned BeatBits = 2;
  localparam int unsigned History = PAT_W - 1;
  localparam int unsigned Span = History + BeatBits;
  localparam int unsigned CountW = 3;
  localparam logic [CountW-1:0] CountFull = CountW'(History);
  localparam int unsigned CleanW = 7;
  localparam logic [CleanW-1:0] CleanMax = '1;

  // Unit under test
  logic pick_valid;
  logic [PAT_W-1:0] pick_pattern;
  logic [TAG_W-1:0] pick_tag;
  logic signed [2:0][SAMPLE_W-1:0] pick_samples;
  bhr_rls_cfg_t pick_cfg;

  bhr_rls_cand u_cand (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cand_valid_i  (cand_valid_i),
      .cand_i        (cand_i),
      .cfg_i         (cfg_i),
      .pick_valid_o  (pick_valid),
      .pick_pattern_o(pick_pattern),
      .pick_tag_o    (pick_tag),
      .pick_samples_o(pick_samples),
      .pick_cfg_o    (pick_cfg)
  );

  // Follow the sector framing of the transfers
  logic in_sector_q;
  logic [TAG_W-1:0] sector_tag_q;
  logic sector_training_q;
  bhr_rls_cfg_t sector_cfg_q;
  logic [DIST_W-1:0] last_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_sector_q <= 1'b0;
    end else if (cand_valid_i) begin
      in_sector_q <= !cand_i.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_valid_i) begin
      last_gap_q <= cand_i.bit1.gap;
      if (cand_i.first) begin
        sector_tag_q <= cand_i.tag;
        sector_training_q <= cand_i.training;
        sector_cfg_q <= cfg_i;
      end
    end
  end

  // Register the transfer, as the rules are applied one cycle later
  logic beat_valid_q;
  logic beat_loaded_q;
  bhr_cand_t beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q  <= 1'b0;
      beat_loaded_q <= 1'b0;
    end else begin
      beat_valid_q <= cand_valid_i;
      if (cand_valid_i) begin
        beat_loaded_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_valid_i) begin
      beat_q <= cand_i;
    end
  end

  // Keep the last four bits of the sector, index 0 the newest
  logic [CountW-1:0] count_q;
  logic [CleanW-1:0] clean_q;
  logic [History-1:0] value_q;
  logic [APPMAG_W-1:0] magnitude_q[History];
  logic signed [SAMPLE_W-1:0] sample_q[2];

  // Lay out the bits k-4 to k+1 around the beat, index 0 the newest
  logic [CountW-1:0] count_before;
  logic [CleanW-1:0] clean_before;
  bhr_llr_t beat_bit[BeatBits];
  logic [Span-1:0] value;
  logic [APPMAG_W-1:0] magnitude[Span];
  logic signed [SAMPLE_W-1:0] sample[Span];
  logic [CleanW-1:0] clean_at[BeatBits];
  logic [CleanW-1:0] clean_after;
  logic [CountW-1:0] count_after;
  bhr_rls_cfg_t clamped_cfg;
  logic enabled;

  assign beat_bit[0]  = beat_q.bit0;
  assign beat_bit[1]  = beat_q.bit1;
  assign count_before = beat_q.first ? '0 : count_q;
  assign clean_before = beat_q.first ? CleanMax : clean_q;

  always_comb begin
    value = '0;
    sample = '{default: '0};
    magnitude = '{default: '0};
    for (int unsigned index = 0; index < BeatBits; index++) begin
      bhr_llr_t bit_record;
      bit_record = beat_bit[BeatBits-1-index];
      value[index] = beat_q.training ? bit_record.known : bit_record.dec;
      magnitude[index] = bit_record.appmag;
      sample[index] = bit_record.y;
    end
    for (int unsigned index = 0; index < History; index++) begin
      value[BeatBits+index] = value_q[index];
      magnitude[BeatBits+index] = magnitude_q[index];
    end
    for (int unsigned index = 0; index < 2; index++) begin
      sample[BeatBits+index] = sample_q[index];
    end
  end

  always_comb begin
    logic [CleanW-1:0] previous;
    previous = clean_before;
    for (int unsigned index = 0; index < BeatBits; index++) begin
      if (beat_bit[index].erase) begin
        clean_at[index] = '0;
      end else if (previous == CleanMax) begin
        clean_at[index] = CleanMax;
      end else begin
        clean_at[index] = previous + 1'b1;
      end
      previous = clean_at[index];
    end
  end

  assign clean_after = clean_at[BeatBits-1];
  assign count_after = (count_before >= CountFull) ? CountFull : count_before + CountW'(BeatBits);

  always_comb begin
    clamped_cfg = sector_cfg_q;
    if (sector_cfg_q.forget_k < FORGET_K_W'(FORGET_K_MIN)) begin
      clamped_cfg.forget_k = FORGET_K_W'(FORGET_K_MIN);
    end
    if (sector_cfg_q.forget_k > FORGET_K_W'(FORGET_K_MAX)) begin
      clamped_cfg.forget_k = FORGET_K_W'(FORGET_K_MAX);
    end
  end

  assign enabled = beat_q.training ? sector_cfg_q.train_en : sector_cfg_q.dd_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      clean_q <= '0;
    end else if (beat_valid_q) begin
      count_q <= count_after;
      clean_q <= clean_after;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q) begin
      value_q <= value[History-1:0];
      for (int unsigned index = 0; index < History; index++) begin
        magnitude_q[index] <= magnitude[index];
      end
      sample_q[0] <= sample[0];
      sample_q[1] <= sample[1];
    end
  end

  // Apply the candidate rules to bit k = position of bit 0 + index
  // Bit 0 of the beat sits at span index 1 and bit 1 at span index 0.
  logic [BeatBits-1:0] full;
  logic [BeatBits-1:0] confident;
  logic [BeatBits-1:0] behind;
  logic [BeatBits-1:0] ahead;
  logic [BeatBits-1:0] eligible;
  logic [PAT_W-1:0] pattern[BeatBits];
  logic signed [2:0][SAMPLE_W-1:0] samples[BeatBits];

  always_comb begin
    for (int unsigned index = 0; index < BeatBits; index++) begin
      int unsigned newest;
      newest = BeatBits - 1 - index;
      full[index] = 32'(count_before) + index >= History;
      confident[index] = 1'b1;
      for (int unsigned age = 0; age < PAT_W; age++) begin
        pattern[index][age] = value[newest+age];
        confident[index] = confident[index] && magnitude[newest+age] >= sector_cfg_q.threshold;
      end
      for (int unsigned age = 0; age < 3; age++) begin
        samples[index][age] = sample[newest+age];
      end
      behind[index] = 32'(clean_at[index]) >= 32'(sector_cfg_q.margin) + PAT_W;
      ahead[index] = 32'(beat_bit[index].gap) > 32'(sector_cfg_q.margin);
      eligible[index] = beat_valid_q && enabled && full[index] &&
          (beat_q.training || confident[index]) && behind[index] && ahead[index];
    end
  end

  // Expect the first eligible bit of the transfer two cycles after it
  logic expect_valid_q;
  logic expect_bit1_q;
  logic [PAT_W-1:0] expect_pattern_q;
  logic [TAG_W-1:0] expect_tag_q;
  logic signed [2:0][SAMPLE_W-1:0] expect_samples_q;
  bhr_rls_cfg_t expect_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q <= 1'b0;
    end else begin
      expect_valid_q <= eligible != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    expect_bit1_q <= !eligible[0];
    expect_pattern_q <= eligible[0] ? pattern[0] : pattern[1];
    expect_samples_q <= eligible[0] ? samples[0] : samples[1];
    expect_tag_q <= beat_q.tag;
    expect_cfg_q <= clamped_cfg;
  end

  // Name the checks
  logic pick_exact;
  logic pick_fields_exact;

  assign pick_exact = pick_valid == expect_valid_q;
  assign pick_fields_exact = !expect_valid_q || pick_pattern == expect_pattern_q &&
      pick_tag == expect_tag_q && pick_samples == expect_samples_q && pick_cfg == expect_cfg_q;

  // Invariants behind the checks
  // These tie the unit's registers to the harness's own history, so that the checks hold by
  // induction. A register that only a transfer loads is compared once one has come.
  logic beat_exact;
  logic config_exact;
  logic history_exact;

  always_comb begin
    beat_exact = u_cand.rec_valid_q == beat_valid_q && (!beat_valid_q || beat_loaded_q) &&
        (!beat_loaded_q || u_cand.rec_q == beat_q);
    config_exact = !in_sector_q && !beat_valid_q || u_cand.sector_cfg_q.forget_k ==
        clamped_cfg.forget_k && u_cand.sector_cfg_q.threshold == sector_cfg_q.threshold &&
        u_cand.sector_cfg_q.margin == sector_cfg_q.margin &&
        u_cand.sector_cfg_q.train_en == sector_cfg_q.train_en &&
        u_cand.sector_cfg_q.dd_en == sector_cfg_q.dd_en &&
        u_cand.sector_cfg_q.p_limit == sector_cfg_q.p_limit &&
        u_cand.sector_cfg_q.var_floor == sector_cfg_q.var_floor &&
        u_cand.sector_cfg_q.var_ceil == sector_cfg_q.var_ceil &&
        u_cand.sector_cfg_q.delta == sector_cfg_q.delta;
    // A first beat waiting in the register has already replaced the sector's threshold
    history_exact = u_cand.run_q == clean_q && !count_q[0] && count_q <= CountFull &&
        u_cand.context_q == ((count_q >= CountFull) ? 2'd2 : 2'(count_q / 2));
    for (int unsigned index = 0; index < History; index++) begin
      if (index < 32'(count_q) && !(beat_valid_q && beat_q.first)) begin
        history_exact = history_exact && u_cand.bit_hist_q[index] == value_q[index] &&
            u_cand.confident_hist_q[index] == (magnitude_q[index] >= sector_cfg_q.threshold);
      end
    end
    if (count_q != '0) begin
      history_exact = history_exact && u_cand.sample_hist_q[0] == sample_q[0] &&
          u_cand.sample_hist_q[1] == sample_q[1];
    end
  end

  // Report the corners to a testbench
  assign pick_bit0_o = eligible[0];
  assign pick_bit1_o = !eligible[0] && eligible[1];
  assign both_eligible_o = eligible == '1;
  assign skip_threshold_o = beat_valid_q && enabled && full[0] && !beat_q.training &&
      !confident[0] && behind[0] && ahead[0];
  assign skip_behind_o = beat_valid_q && enabled && full[0] && !behind[0] && ahead[0];
  assign skip_ahead_o = beat_valid_q && enabled && full[0] && behind[0] && !ahead[0];
  assign edge_behind_o = beat_valid_q && enabled && sector_cfg_q.margin != '0 &&
      32'(clean_at[0]) == 32'(sector_cfg_q.margin) + PAT_W;
  assign edge_ahead_o = beat_valid_q && enabled && sector_cfg_q.margin != '0 &&
      beat_bit[0].gap == DIST_W'(sector_cfg_q.margin) + 1'b1;

  // Contract of the merge and the lanes
  // Sectors open with first and keep their tag and training flag. The gap of a bit is the
  // distance to the next erased bit of its sector, saturating at DIST_SAT, so it steps by one
  // from bit to bit and is saturated on the last bit.
  logic first_exact;
  logic fields_held;
  logic gap_range;
  logic gap_in_beat;
  logic gap_across;
  logic gap_at_end;
  logic [DIST_W-1:0] gap_before_bit1;
  logic [DIST_W-1:0] gap_before_bit0;

  assign gap_before_bit1 = cand_i.bit1.erase ? DIST_W'(1) :
      (cand_i.bit1.gap == DIST_W'(DIST_SAT)) ? DIST_W'(DIST_SAT) : cand_i.bit1.gap + 1'b1;
  assign gap_before_bit0 = cand_i.bit0.erase ? DIST_W'(1) :
      (cand_i.bit0.gap == DIST_W'(DIST_SAT)) ? DIST_W'(DIST_SAT) : cand_i.bit0.gap + 1'b1;
  assign first_exact = !cand_valid_i || cand_i.first == !in_sector_q;
  assign fields_held = !cand_valid_i || cand_i.first ||
      cand_i.tag == sector_tag_q && cand_i.training == sector_training_q;
  assign gap_range = !cand_valid_i ||
      cand_i.bit0.gap != '0 && cand_i.bit0.gap <= DIST_W'(DIST_SAT) &&
      cand_i.bit1.gap != '0 && cand_i.bit1.gap <= DIST_W'(DIST_SAT);
  assign gap_in_beat = !cand_valid_i || cand_i.bit0.gap == gap_before_bit1;
  assign gap_across = !cand_valid_i || cand_i.first || last_gap_q == gap_before_bit0;
  assign gap_at_end = !cand_valid_i || !cand_i.last || cand_i.bit1.gap == DIST_W'(DIST_SAT);

`ifdef FORMAL
  // Start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (first_exact);
      assume (fields_held);
      assume (gap_range);
      assume (gap_in_beat);
      assume (gap_across);
      assume (gap_at_end);
    end
  end

  // Check the chosen candidate and the invariants behind it
  always_comb begin
    if (rst_ni) begin
      assert (pick_exact);
      assert (pick_fields_exact);
      assert (beat_exact);
      assert (config_exact);
      assert (history_exact);
    end
  end

  // Reach each outcome
  always_comb begin
    if (rst_ni) begin
      cover (pick_bit0_o);
      cover (pick_bit1_o);
      cover (both_eligible_o);
      cover (skip_threshold_o);
      cover (skip_behind_o);
      cover (skip_ahead_o);
      cover (edge_behind_o && eligible[0]);
      cover (edge_ahead_o && eligible[0]);
    end
  end
`else
  `BHR_ASSUME(FirstExact_M, first_exact)
  `BHR_ASSUME(FieldsHeld_M, fields_held)
  `BHR_ASSUME(GapRange_M, gap_range)
  `BHR_ASSUME(GapInBeat_M, gap_in_beat)
  `BHR_ASSUME(GapAcross_M, gap_across)
  `BHR_ASSUME(GapAtEnd_M, gap_at_end)

  `BHR_ASSERT(PickExact_A, pick_exact)
  `BHR_ASSERT(PickFieldsExact_A, pick_fields_exact)
  `BHR_ASSERT(BeatExact_A, beat_exact)
  `BHR_ASSERT(ConfigExact_A, config_exact)
  `BHR_ASSERT(HistoryExact_A, history_exact)

  `BHR_COVER(PickBit0_C, pick_bit0_o)
  `BHR_COVER(PickBit1_C, pick_bit1_o)
  `BHR_COVER(BothEligible_C, both_eligible_o)
  `BHR_COVER(SkipThreshold_C, skip_threshold_o)
  `BHR_COVER(SkipBehind_C, skip_behind_o)
  `BHR_COVER(SkipAhead_C, skip_ahead_o)
`endif

endmodule
