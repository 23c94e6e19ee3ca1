// Adaptation pipeline

`include "bhr_assert.svh"

module bhr_rls
  import bhr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         cand_valid_i,
    input bhr_cand_t    cand_i,
    input bhr_rls_cfg_t cfg_i,

    input logic                  hold_i,
    input logic       [NPAT-1:0] select_i,
    input logic       [NPAT-1:0] dirty_i,
    input bhr_owner_t [NPAT-1:0] owner_i,

    output logic                     src_read_o,
    output logic           [PAT_W:0] src_addr_o,
    input  bhr_rls_state_t           src_state_i,

    output logic                       wb_valid_o,
    output logic           [PAT_W-1:0] wb_pattern_o,
    output logic           [TAG_W-1:0] wb_tag_o,
    output bhr_rls_state_t             wb_state_o,

    output logic inflight_o,

    output logic             end_valid_o,
    output logic [TAG_W-1:0] end_tag_o,

    output bhr_rls_ev_t ev_o
);

  localparam int unsigned SideW = PAT_W + TAG_W;
  localparam logic [FORGET_K_W-1:0] ForgetKMin = FORGET_K_W'(FORGET_K_MIN);
  localparam logic [FORGET_K_W-1:0] ForgetKMax = FORGET_K_W'(FORGET_K_MAX);

  // Chosen candidate, issue check cycle
  logic pick_valid;
  logic [PAT_W-1:0] pick_pattern;
  logic [TAG_W-1:0] pick_tag;
  logic signed [2:0][SAMPLE_W-1:0] pick_samples;
  bhr_rls_cfg_t pick_cfg;

  // Issue, named for the testbench
  logic issue_valid;
  logic [PAT_W-1:0] issue_pattern;
  logic [TAG_W-1:0] issue_tag;
  logic [2:0][SAMPLE_W-1:0] issue_samples;
  logic [FORGET_K_W-1:0] issue_forget_k;

  // Update into the arithmetic
  logic upd_valid;
  logic [PAT_W-1:0] upd_pattern;
  logic [TAG_W-1:0] upd_tag;
  logic signed [2:0][SAMPLE_W-1:0] upd_samples;
  bhr_rls_cfg_t upd_cfg;
  logic [SideW-1:0] math_side_out;
  logic math_valid;
  logic math_diverge;

  // Events
  logic ev_update;
  logic ev_skip_busy;
  logic ev_skip_owner;
  logic ev_skip_hold;
  logic [PAT_W-1:0] ev_pattern;
  logic diverge_q;

  // Sector ends
  logic [SECTOR_END_LAT-1:0] end_valid_q;
  logic [TAG_W-1:0] end_tag_q[SECTOR_END_LAT];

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

  bhr_rls_issue u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pick_valid_i   (pick_valid),
      .pick_pattern_i (pick_pattern),
      .pick_tag_i     (pick_tag),
      .pick_samples_i (pick_samples),
      .pick_cfg_i     (pick_cfg),
      .hold_i         (hold_i),
      .select_i       (select_i),
      .dirty_i        (dirty_i),
      .owner_i        (owner_i),
      .issue_o        (issue_valid),
      .src_read_o     (src_read_o),
      .src_addr_o     (src_addr_o),
      .upd_valid_o    (upd_valid),
      .upd_pattern_o  (upd_pattern),
      .upd_tag_o      (upd_tag),
      .upd_samples_o  (upd_samples),
      .upd_cfg_o      (upd_cfg),
      .inflight_o     (inflight_o),
      .ev_update_o    (ev_update),
      .ev_skip_busy_o (ev_skip_busy),
      .ev_skip_owner_o(ev_skip_owner),
      .ev_skip_hold_o (ev_skip_hold),
      .ev_pattern_o   (ev_pattern)
  );

  assign issue_pattern = pick_pattern;
  assign issue_tag = pick_tag;
  assign issue_samples = pick_samples;
  assign issue_forget_k = pick_cfg.forget_k;

  bhr_rls_math #(
      .SIDE_W(SideW)
  ) u_math (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (upd_valid),
      .state_i   (src_state_i),
      .samples_i (upd_samples),
      .forget_k_i(upd_cfg.forget_k),
      .cfg_i     (upd_cfg),
      .side_i    ({upd_pattern, upd_tag}),
      .valid_o   (math_valid),
      .state_o   (wb_state_o),
      .diverge_o (math_diverge),
      .side_o    (math_side_out)
  );

  assign wb_valid_o = math_valid;
  assign {wb_pattern_o, wb_tag_o} = math_side_out;

  // Register the divergence event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diverge_q <= 1'b0;
    end else begin
      diverge_q <= math_valid && math_diverge;
    end
  end

  assign ev_o = '{
          update: ev_update,
          skip_busy: ev_skip_busy,
          skip_owner: ev_skip_owner,
          skip_hold: ev_skip_hold,
          pattern: ev_pattern,
          diverge: diverge_q
      };

  // Delay each sector's last transfer to its end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_q <= '0;
    end else begin
      end_valid_q <= {end_valid_q[SECTOR_END_LAT-2:0], cand_valid_i && cand_i.last};
    end
  end

  always_ff @(posedge clk_i) begin
    end_tag_q[0] <= cand_i.tag;
    for (int unsigned stage = 1; stage < SECTOR_END_LAT; stage++) begin
      end_tag_q[stage] <= end_tag_q[stage-1];
    end
  end

  assign end_valid_o = end_valid_q[SECTOR_END_LAT-1];
  assign end_tag_o   = end_tag_q[SECTOR_END_LAT-1];

  // Check the pipeline timing
  `BHR_ASSERT(ReadFromTransfer_A, src_read_o |-> $past(cand_valid_i, ADAPT_ISSUE_LAT) && !hold_i)
  `BHR_ASSERT(ReadFeedsMath_A, src_read_o |=> upd_valid && upd_pattern == $past
                               (src_addr_o[PAT_W-1:0]))
  `BHR_ASSERT(MathFed_A, issue_valid |=> upd_valid)
  `BHR_ASSERT(MathFedByIssue_A, upd_valid |-> $past(issue_valid))
  `BHR_ASSERT(IssueKnown_A, issue_valid |-> !$isunknown({issue_pattern, issue_tag, issue_samples}))
  `BHR_ASSERT(IssueClampedK_A,
              issue_valid |-> issue_forget_k >= ForgetKMin && issue_forget_k <= ForgetKMax)
  `BHR_ASSERT(EndTiming_A,
              cand_valid_i && cand_i.last |-> ##SECTOR_END_LAT end_valid_o && end_tag_o == $past
              (cand_i.tag, SECTOR_END_LAT))
  `BHR_ASSERT(EndFromLast_A, end_valid_o |-> $past(cand_valid_i && cand_i.last, SECTOR_END_LAT))
  `BHR_ASSERT(DivergeAfterWriteBack_A, ev_o.diverge |-> $past(wb_valid_o))
  `BHR_ASSERT(EventFromTransfer_A,
              ev_o.update || ev_o.skip_busy || ev_o.skip_owner || ev_o.skip_hold |-> $past
              (cand_valid_i, ADAPT_ISSUE_LAT + 1))
  `BHR_ASSERT_KNOWN(OutputsKnown_A, {src_read_o, wb_valid_o, inflight_o, end_valid_o, ev_o.update,
                                     ev_o.skip_busy, ev_o.skip_owner, ev_o.skip_hold, ev_o.diverge})
  `BHR_ASSERT(
      EventPatternKnown_A,
      ev_o.update || ev_o.skip_busy || ev_o.skip_owner || ev_o.skip_hold || ev_o.diverge |-> !$isunknown
      (ev_o.pattern))
  `BHR_ASSERT(ReadAddressKnown_A, src_read_o |-> !$isunknown(src_addr_o))
  `BHR_ASSERT(WriteBackKnown_A, wb_valid_o |-> !$isunknown({wb_pattern_o, wb_tag_o}))

`ifndef SYNTHESIS
  // Record every issue for its write-back
  logic [ADAPT_WB_LAT-1:0] issued_q;
  logic [PAT_W-1:0] issued_pattern_q[ADAPT_WB_LAT];
  logic [TAG_W-1:0] issued_tag_q[ADAPT_WB_LAT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[ADAPT_WB_LAT-2:0], issue_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    issued_pattern_q[0] <= issue_pattern;
    issued_tag_q[0] <= issue_tag;
    for (int unsigned stage = 1; stage < ADAPT_WB_LAT; stage++) begin
      issued_pattern_q[stage] <= issued_pattern_q[stage-1];
      issued_tag_q[stage] <= issued_tag_q[stage-1];
    end
  end

  `BHR_ASSERT(WriteBackTiming_A, wb_valid_o == issued_q[ADAPT_WB_LAT-1])
  logic [PAT_W-1:0] due_pattern;
  logic [TAG_W-1:0] due_tag;
  assign due_pattern = issued_pattern_q[ADAPT_WB_LAT-1];
  assign due_tag = issued_tag_q[ADAPT_WB_LAT-1];

  `BHR_ASSERT(WriteBackSide_A, wb_valid_o |-> wb_pattern_o == due_pattern && wb_tag_o == due_tag)

  // Count updates between issue and write-back, apart from the hazard timers
  logic [1:0] pending_q[NPAT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '{default: '0};
    end else begin
      for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
        pending_q[pattern] <= pending_q[pattern] +
            2'(issue_valid && issue_pattern == PAT_W'(pattern)) -
            2'(wb_valid_o && wb_pattern_o == PAT_W'(pattern));
      end
    end
  end

  `BHR_ASSERT(OneUpdatePerPattern_A, issue_valid |-> pending_q[issue_pattern] == '0)
  for (genvar pattern = 0; pattern < NPAT; pattern++) begin : g_pending_check
    `BHR_ASSERT(PendingBounded_A, pending_q[pattern] <= 2'd1)
  end
`endif

endmodule
