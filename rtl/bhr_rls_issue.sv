// Adaptation issue check

`include "bhr_assert.svh"

module bhr_rls_issue
  import bhr_pkg::*;
#(
    localparam int unsigned FlightW = $clog2(ADAPT_FLIGHT + 1),
    localparam int unsigned BusyW   = $clog2(ADAPT_WB_LAT)
) (
    input logic clk_i,
    input logic rst_ni,  // verilator lint_off SYNCASYNCNET // disable iff of the assertions samples the reset

    input logic                                   pick_valid_i,
    input logic         [PAT_W-1:0]               pick_pattern_i,
    input logic         [TAG_W-1:0]               pick_tag_i,
    input logic signed  [      2:0][SAMPLE_W-1:0] pick_samples_i,
    input bhr_rls_cfg_t                           pick_cfg_i,

    input logic                  hold_i,
    input logic       [NPAT-1:0] select_i,
    input logic       [NPAT-1:0] dirty_i,
    input bhr_owner_t [NPAT-1:0] owner_i,

    output logic           issue_o,
    output logic           src_read_o,
    output logic [PAT_W:0] src_addr_o,

    output logic                                   upd_valid_o,
    output logic         [PAT_W-1:0]               upd_pattern_o,
    output logic         [TAG_W-1:0]               upd_tag_o,
    output logic signed  [      2:0][SAMPLE_W-1:0] upd_samples_o,
    output bhr_rls_cfg_t                           upd_cfg_o,

    output logic inflight_o,

    output logic             ev_update_o,
    output logic             ev_skip_busy_o,
    output logic             ev_skip_owner_o,
    output logic             ev_skip_hold_o,
    output logic [PAT_W-1:0] ev_pattern_o
);

  // Entry state of the candidate's pattern
  logic busy;
  logic dirty;
  logic foreign;
  logic source_copy;

  // Outcome of the check
  logic skip_hold;
  logic skip_busy;
  logic skip_owner;
  logic issue;

  // Hazard timers, one per pattern
  logic [NPAT-1:0] busy_q;
  logic [NPAT-1:0] busy_d;
  logic [BusyW-1:0] busy_count_q[NPAT];
  logic [BusyW-1:0] busy_count_d[NPAT];

  // Flight timer
  logic [FlightW-1:0] flight_q;
  logic [FlightW-1:0] flight_d;

  // Update into the arithmetic
  logic upd_valid_q;
  logic [PAT_W-1:0] upd_pattern_q;
  logic [TAG_W-1:0] upd_tag_q;
  logic signed [2:0][SAMPLE_W-1:0] upd_samples_q;
  bhr_rls_cfg_t upd_cfg_q;

  // Events
  logic ev_update_q;
  logic ev_skip_busy_q;
  logic ev_skip_owner_q;
  logic ev_skip_hold_q;
  logic [PAT_W-1:0] ev_pattern_q;

  // Look up the candidate's pattern
  assign busy = busy_q[pick_pattern_i];
  assign dirty = dirty_i[pick_pattern_i];
  assign foreign = owner_i[pick_pattern_i].fw || owner_i[pick_pattern_i].tag != pick_tag_i;
  assign source_copy = select_i[pick_pattern_i] ^ dirty;

  // Apply the rules in order
  assign skip_hold = pick_valid_i && hold_i;
  assign skip_busy = pick_valid_i && !hold_i && busy;
  assign skip_owner = pick_valid_i && !hold_i && !busy && dirty && foreign;
  assign issue = pick_valid_i && !hold_i && !busy && !(dirty && foreign);

  // Read the source copy
  assign src_read_o = issue;
  assign src_addr_o = {source_copy, pick_pattern_i};
  assign issue_o = issue;

  // Count down each pattern's write-back
  // A pattern is busy in the ADAPT_WB_LAT cycles after its issue, so the timer loads one less
  // and the busy bit covers the cycle in which it reaches zero.
  always_comb begin
    for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
      if (issue && pick_pattern_i == PAT_W'(pattern)) begin
        busy_count_d[pattern] = BusyW'(ADAPT_WB_LAT - 1);
        busy_d[pattern] = 1'b1;
      end else if (busy_count_q[pattern] != '0) begin
        busy_count_d[pattern] = busy_count_q[pattern] - 1'b1;
        busy_d[pattern] = 1'b1;
      end else begin
        busy_count_d[pattern] = '0;
        busy_d[pattern] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      busy_count_q <= '{default: '0};
    end else begin
      busy_q <= busy_d;
      busy_count_q <= busy_count_d;
    end
  end

  // Count down the last flight
  always_comb begin
    if (issue) begin
      flight_d = FlightW'(ADAPT_FLIGHT);
    end else if (flight_q != '0) begin
      flight_d = flight_q - 1'b1;
    end else begin
      flight_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_d;
    end
  end

  assign inflight_o = flight_q != '0;

  // Hand the update to the arithmetic
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q <= 1'b0;
    end else begin
      upd_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      upd_pattern_q <= pick_pattern_i;
      upd_tag_q <= pick_tag_i;
      upd_samples_q <= pick_samples_i;
      upd_cfg_q <= pick_cfg_i;
    end
  end

  assign upd_valid_o = upd_valid_q;
  assign upd_pattern_o = upd_pattern_q;
  assign upd_tag_o = upd_tag_q;
  assign upd_samples_o = upd_samples_q;
  assign upd_cfg_o = upd_cfg_q;

  // Register the events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_update_q <= 1'b0;
      ev_skip_busy_q <= 1'b0;
      ev_skip_owner_q <= 1'b0;
      ev_skip_hold_q <= 1'b0;
      ev_pattern_q <= '0;
    end else begin
      ev_update_q <= issue;
      ev_skip_busy_q <= skip_busy;
      ev_skip_owner_q <= skip_owner;
      ev_skip_hold_q <= skip_hold;
      ev_pattern_q <= pick_pattern_i;
    end
  end

  assign ev_update_o = ev_update_q;
  assign ev_skip_busy_o = ev_skip_busy_q;
  assign ev_skip_owner_o = ev_skip_owner_q;
  assign ev_skip_hold_o = ev_skip_hold_q;
  assign ev_pattern_o = ev_pattern_q;

  // Check the issue rules
  bhr_owner_t pick_owner;
  assign pick_owner = owner_i[pick_pattern_i];

  `BHR_ASSERT_KNOWN(HoldKnown_A, hold_i)
  `BHR_ASSERT(EntryStateKnown_A, pick_valid_i |-> !$isunknown({select_i[pick_pattern_i],
                                                               dirty_i[pick_pattern_i],
                                                               owner_i[pick_pattern_i]}))
  `BHR_ASSERT(NoIssueOnHold_A, issue |-> !hold_i)
  `BHR_ASSERT(NoIssueForeign_A,
              issue |-> !dirty_i[pick_pattern_i] || !pick_owner.fw && pick_owner.tag == pick_tag_i)
  `BHR_ASSERT(OneOutcome_A, $onehot0({issue, skip_hold, skip_busy, skip_owner}))
  `BHR_ASSERT(EveryCandidateDecided_A,
              pick_valid_i |-> issue || skip_hold || skip_busy || skip_owner)
  `BHR_ASSERT(FlightCoversBusy_A, busy_q != '0 |-> inflight_o)

  // Cover each issue outcome and a pattern that stays busy for a whole flight
  `BHR_COVER(Issue_C, issue)
  `BHR_COVER(SkipHold_C, skip_hold)
  `BHR_COVER(SkipBusy_C, skip_busy)
  `BHR_COVER(SkipOwner_C, skip_owner)
  `BHR_COVER(IssueFromShadow_C, issue && dirty)
  `BHR_COVER(HazardEveryCycle_C, skip_busy [* ADAPT_WB_LAT] ##1 issue)

endmodule
