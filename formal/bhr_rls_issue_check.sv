// Issue check proof harness

`include "bhr_assert.svh"

module bhr_rls_issue_check
  import bhr_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                                   pick_valid_i,
    input logic         [PAT_W-1:0]               pick_pattern_i,
    input logic         [TAG_W-1:0]               pick_tag_i,
    input logic signed  [      2:0][SAMPLE_W-1:0] pick_samples_i,
    input bhr_rls_cfg_t                           pick_cfg_i,

    input logic                  hold_i,
    input logic       [NPAT-1:0] select_i,
    input logic       [NPAT-1:0] dirty_i,
    input bhr_owner_t [NPAT-1:0] owner_i,

    output logic issue_o,
    output logic shadow_issue_o,
    output logic busy_skip_o,
    output logic owner_skip_o,
    output logic hold_skip_o,
    output logic busy_end_o,
    output logic reissue_o,
    output logic flight_end_o
);

  // Ages saturate one past their window, where nothing of it is left
  localparam int unsigned AgeW = $clog2(ADAPT_FLIGHT + 2);
  localparam logic [AgeW-1:0] BusyIdle = AgeW'(ADAPT_WB_LAT + 1);
  localparam logic [AgeW-1:0] FlightIdle = AgeW'(ADAPT_FLIGHT + 1);
  localparam int unsigned BusyW = $clog2(ADAPT_WB_LAT);
  localparam int unsigned FlightW = $clog2(ADAPT_FLIGHT + 1);

  // Unit under test
  logic issue;
  logic src_read;
  logic [PAT_W:0] src_addr;
  logic upd_valid;
  logic [PAT_W-1:0] upd_pattern;
  logic [TAG_W-1:0] upd_tag;
  logic signed [2:0][SAMPLE_W-1:0] upd_samples;
  bhr_rls_cfg_t upd_cfg;
  logic inflight;
  logic ev_update;
  logic ev_skip_busy;
  logic ev_skip_owner;
  logic ev_skip_hold;
  logic [PAT_W-1:0] ev_pattern;

  bhr_rls_issue u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pick_valid_i   (pick_valid_i),
      .pick_pattern_i (pick_pattern_i),
      .pick_tag_i     (pick_tag_i),
      .pick_samples_i (pick_samples_i),
      .pick_cfg_i     (pick_cfg_i),
      .hold_i         (hold_i),
      .select_i       (select_i),
      .dirty_i        (dirty_i),
      .owner_i        (owner_i),
      .issue_o        (issue),
      .src_read_o     (src_read),
      .src_addr_o     (src_addr),
      .upd_valid_o    (upd_valid),
      .upd_pattern_o  (upd_pattern),
      .upd_tag_o      (upd_tag),
      .upd_samples_o  (upd_samples),
      .upd_cfg_o      (upd_cfg),
      .inflight_o     (inflight),
      .ev_update_o    (ev_update),
      .ev_skip_busy_o (ev_skip_busy),
      .ev_skip_owner_o(ev_skip_owner),
      .ev_skip_hold_o (ev_skip_hold),
      .ev_pattern_o   (ev_pattern)
  );

  // Cycles since the last issue of each pattern and of any pattern
  logic [AgeW-1:0] age_q[NPAT];
  logic [AgeW-1:0] flight_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '{default: BusyIdle};
      flight_age_q <= FlightIdle;
    end else begin
      for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
        if (issue && pick_pattern_i == PAT_W'(pattern)) begin
          age_q[pattern] <= AgeW'(1);
        end else if (age_q[pattern] < BusyIdle) begin
          age_q[pattern] <= age_q[pattern] + 1'b1;
        end
      end
      if (issue) begin
        flight_age_q <= AgeW'(1);
      end else if (flight_age_q < FlightIdle) begin
        flight_age_q <= flight_age_q + 1'b1;
      end
    end
  end

  // Apply the rules of the specification to the candidate
  bhr_owner_t owner;
  logic dirty;
  logic foreign;
  logic recent;
  logic allowed;
  logic [PAT_W:0] source_expected;

  assign owner = owner_i[pick_pattern_i];
  assign dirty = dirty_i[pick_pattern_i];
  assign foreign = owner.fw || owner.tag != pick_tag_i;
  assign recent = age_q[pick_pattern_i] <= AgeW'(ADAPT_WB_LAT);
  assign allowed = pick_valid_i && !hold_i && !recent && !(dirty && foreign);
  assign source_expected = {
    dirty ? !select_i[pick_pattern_i] : select_i[pick_pattern_i], pick_pattern_i
  };

  // Keep the last check and its candidate
  logic issue_q;
  logic hold_skip_q;
  logic busy_skip_q;
  logic owner_skip_q;
  logic [PAT_W-1:0] pattern_q;
  logic [TAG_W-1:0] tag_q;
  logic signed [2:0][SAMPLE_W-1:0] samples_q;
  bhr_rls_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= 1'b0;
      hold_skip_q <= 1'b0;
      busy_skip_q <= 1'b0;
      owner_skip_q <= 1'b0;
      pattern_q <= '0;
    end else begin
      issue_q <= issue;
      hold_skip_q <= pick_valid_i && hold_i;
      busy_skip_q <= pick_valid_i && !hold_i && recent;
      owner_skip_q <= pick_valid_i && !hold_i && !recent && dirty && foreign;
      pattern_q <= pick_pattern_i;
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= pick_tag_i;
    samples_q <= pick_samples_i;
    cfg_q <= pick_cfg_i;
  end

  // Expected timers of the unit
  // The timers are read by hierarchical name and tied to the ages, so that the induction closes
  // in one step. Without them it would need a depth beyond the longest window.
  logic [NPAT-1:0] busy_expected;
  logic [NPAT-1:0] busy_match;
  logic [NPAT-1:0] age_legal;
  logic [FlightW-1:0] flight_expected;

  always_comb begin
    for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
      logic [BusyW-1:0] count_expected;
      busy_expected[pattern] = age_q[pattern] <= AgeW'(ADAPT_WB_LAT);
      count_expected = busy_expected[pattern] ? BusyW'(AgeW'(ADAPT_WB_LAT) - age_q[pattern]) : '0;
      busy_match[pattern] = u_issue.busy_q[pattern] == busy_expected[pattern] &&
          u_issue.busy_count_q[pattern] == count_expected;
      age_legal[pattern] = age_q[pattern] != '0 && age_q[pattern] <= BusyIdle;
    end
    flight_expected = flight_age_q <= AgeW'(ADAPT_FLIGHT) ?
        FlightW'(FlightIdle - flight_age_q) : '0;
  end

  // Name the checks
  logic issue_exact;
  logic issue_free;
  logic issue_unheld;
  logic issue_owned;
  logic source_exact;
  logic flight_exact;
  logic handed_exact;
  logic events_exact;
  logic timers_exact;

  assign issue_exact = issue == allowed;
  assign issue_free = !issue || !recent;
  assign issue_unheld = !issue || !hold_i;
  assign issue_owned = !issue || !dirty || !foreign;
  assign source_exact = src_read == issue && (!issue || src_addr == source_expected);
  assign flight_exact = inflight == (flight_age_q <= AgeW'(ADAPT_FLIGHT));
  assign handed_exact = upd_valid == issue_q && (!upd_valid ||
      {upd_pattern, upd_tag, upd_samples, upd_cfg} == {pattern_q, tag_q, samples_q, cfg_q});
  assign events_exact = {ev_update, ev_skip_busy, ev_skip_owner, ev_skip_hold, ev_pattern} ==
      {issue_q, busy_skip_q, owner_skip_q, hold_skip_q, pattern_q};
  assign timers_exact = busy_match == '1 && age_legal == '1 &&
      flight_age_q != '0 && flight_age_q <= FlightIdle && u_issue.flight_q == flight_expected;

  // Mark a pattern skipped in the last cycle of its window
  logic [NPAT-1:0] busy_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_end_q <= '0;
    end else begin
      busy_end_q <= '0;
      busy_end_q[pick_pattern_i] <= busy_end_o;
    end
  end

  // Report the corners to a testbench
  assign issue_o = issue;
  assign shadow_issue_o = issue && dirty;
  assign busy_skip_o = pick_valid_i && !hold_i && recent;
  assign owner_skip_o = pick_valid_i && !hold_i && !recent && dirty && foreign;
  assign hold_skip_o = pick_valid_i && hold_i;
  assign busy_end_o = busy_skip_o && age_q[pick_pattern_i] == AgeW'(ADAPT_WB_LAT);
  assign reissue_o = issue && busy_end_q[pick_pattern_i];
  assign flight_end_o = inflight && flight_age_q == AgeW'(ADAPT_FLIGHT);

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
  end

  // Check the issue rules, the outputs and the timers behind them
  always_comb begin
    if (rst_ni) begin
      assert (issue_exact);
      assert (issue_free);
      assert (issue_unheld);
      assert (issue_owned);
      assert (source_exact);
      assert (flight_exact);
      assert (handed_exact);
      assert (events_exact);
      assert (timers_exact);
    end
  end

  // Reach the edges of both windows
  always_comb begin
    if (rst_ni) begin
      cover (shadow_issue_o);
      cover (owner_skip_o);
      cover (hold_skip_o);
      cover (reissue_o);
      cover (flight_end_o);
    end
  end
`else
  `BHR_ASSERT(IssueExact_A, issue_exact)
  `BHR_ASSERT(OnePerPattern_A, issue_free)
  `BHR_ASSERT(NoIssueOnHold_A, issue_unheld)
  `BHR_ASSERT(NoIssueForeign_A, issue_owned)
  `BHR_ASSERT(SourceCopy_A, source_exact)
  `BHR_ASSERT(InFlight_A, flight_exact)
  `BHR_ASSERT(UpdateHanded_A, handed_exact)
  `BHR_ASSERT(EventsExact_A, events_exact)
  `BHR_ASSERT(TimersExact_A, timers_exact)

  `BHR_COVER(ShadowIssue_C, shadow_issue_o)
  `BHR_COVER(OwnerSkip_C, owner_skip_o)
  `BHR_COVER(HoldSkip_C, hold_skip_o)
  `BHR_COVER(Reissue_C, reissue_o)
  `BHR_COVER(FlightEnd_C, flight_end_o)
`endif

endmodule
