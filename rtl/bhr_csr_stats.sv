// Statistics counters

`include "bhr_assert.svh"

module bhr_csr_stats
  import bhr_pkg::*;
  import bhr_csr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         clear_i,
    input bhr_in_ev_t   in_ev_i,
    input bhr_coef_ev_t coef_ev_i,
    input bhr_rls_ev_t  rls_ev_i,
    input logic         fw_took_i,
    input logic         sector_end_i,

    input  logic            [PATTERN_COUNT_IDX_W-1:0] pattern_index_i,
    output logic            [         APB_DATA_W-1:0] pattern_count_o,
    output bhr_csr_counts_t                           counts_o
);

  localparam int unsigned CountWidth = APB_DATA_W;
  localparam int unsigned PairStepWidth = 2;
  localparam int unsigned DiscardStepWidth = PAT_W + 1;

  // Cycles from each event to the cycle it reaches this block
  // Ingress, bank and adaptation events come from a register one cycle after the event. A bank
  // write that took an entry and the last output transfer of a sector are seen in their cycle.
  localparam int unsigned InEventLat = 1;
  localparam int unsigned CoefEventLat = 1;
  localparam int unsigned RlsEventLat = 1;
  localparam int unsigned CompletionLat = 0;
  localparam int unsigned TransferLat = 0;

  // Step delays, so that every event is in its counter exactly COUNT_LAT cycles after it
  localparam int unsigned InEventDelay = COUNT_LAT - 1 - InEventLat;
  localparam int unsigned CoefEventDelay = COUNT_LAT - 1 - CoefEventLat;
  localparam int unsigned RlsEventDelay = COUNT_LAT - 1 - RlsEventLat;
  localparam int unsigned CompletionDelay = COUNT_LAT - 1 - CompletionLat;
  localparam int unsigned TransferDelay = COUNT_LAT - 1 - TransferLat;

  typedef struct packed {
    logic valid;
    logic [PATTERN_COUNT_IDX_W-1:0] index;
  } pattern_event_t;

  logic [PairStepWidth-1:0] framing_step;
  logic [PairStepWidth-1:0] erased_step;
  logic [PairStepWidth-1:0] clip_step;

  pattern_event_t pattern_event;
  pattern_event_t pattern_event_q[RlsEventDelay+1];
  logic [NPATTERN_COUNT-1:0] pattern_hit;
  logic [CountWidth-1:0] pattern_count_q[NPATTERN_COUNT];
  logic [CountWidth-1:0] pattern_count_d[NPATTERN_COUNT];
  logic [CountWidth-1:0] pattern_selected_d;
  logic [CountWidth-1:0] pattern_selected_q;
  logic [CountWidth-1:0] pattern_sum;
  logic [CountWidth-1:0] pattern_next;
  logic pattern_carry;

  // Ignore the events that no counter takes
  logic unused_events;
  assign unused_events = ^{
      in_ev_i.tag,
      in_ev_i.sector_start,
      in_ev_i.sector_end,
      in_ev_i.tag_change,
      coef_ev_i.status_applied,
      coef_ev_i.fw_took_entry
  };

  // Form the steps
  // A tag or training change counts once for its beat, and an overlength sector once more.
  assign framing_step = PairStepWidth'(in_ev_i.tag_change || in_ev_i.training_change) +
      PairStepWidth'(in_ev_i.overlength);
  assign erased_step = PairStepWidth'(in_ev_i.erased[0]) + PairStepWidth'(in_ev_i.erased[1]);
  assign clip_step = PairStepWidth'(in_ev_i.clipped[0]) + PairStepWidth'(in_ev_i.clipped[1]);

  // Count ingress events
  bhr_csr_counter #(
      .WIDTH (CountWidth),
      .STEP_W(PairStepWidth),
      .DELAY (InEventDelay)
  ) u_framing_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (framing_step),
      .clear_i(clear_i),
      .count_o(counts_o.framing)
  );

  bhr_csr_counter #(
      .WIDTH (CountWidth),
      .STEP_W(PairStepWidth),
      .DELAY (InEventDelay)
  ) u_erased_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (erased_step),
      .clear_i(clear_i),
      .count_o(counts_o.erased)
  );

  bhr_csr_counter #(
      .WIDTH (CountWidth),
      .STEP_W(PairStepWidth),
      .DELAY (InEventDelay)
  ) u_clip_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (clip_step),
      .clear_i(clear_i),
      .count_o(counts_o.clip)
  );

  // Count bank events
  bhr_csr_counter #(
      .WIDTH (CountWidth),
      .STEP_W(1),
      .DELAY (CoefEventDelay)
  ) u_dropped_status_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (coef_ev_i.status_dropped),
      .clear_i(clear_i),
      .count_o(counts_o.dropped_status)
  );

  bhr_csr_counter #(
      .WIDTH (CountWidth),
      .STEP_W(DiscardStepWidth),
      .DELAY (CoefEventDelay)
  ) u_discard_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (coef_ev_i.discarded),
      .clear_i(clear_i),
      .count_o(counts_o.discard)
  );

  bhr_csr_counter #(
      .WIDTH (CountWidth),
      .STEP_W(1),
      .DELAY (CompletionDelay)
  ) u_fw_took_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (fw_took_i),
      .clear_i(clear_i),
      .count_o(counts_o.fw_took)
  );

  // Count adaptation events
  bhr_csr_counter #(
      .WIDTH (CountWidth),
      .STEP_W(1),
      .DELAY (RlsEventDelay)
  ) u_owner_skip_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (rls_ev_i.skip_owner),
      .clear_i(clear_i),
      .count_o(counts_o.owner_skip)
  );

  bhr_csr_counter #(
      .WIDTH (CountWidth),
      .STEP_W(1),
      .DELAY (RlsEventDelay)
  ) u_hold_skip_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (rls_ev_i.skip_hold),
      .clear_i(clear_i),
      .count_o(counts_o.hold_skip)
  );

  bhr_csr_counter #(
      .WIDTH (CountWidth),
      .STEP_W(1),
      .DELAY (RlsEventDelay)
  ) u_diverge_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (rls_ev_i.diverge),
      .clear_i(clear_i),
      .count_o(counts_o.diverge)
  );

  // Count sectors at their last output transfer
  bhr_csr_counter #(
      .WIDTH (CountWidth),
      .STEP_W(1),
      .DELAY (TransferDelay)
  ) u_sector_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (sector_end_i),
      .clear_i(clear_i),
      .count_o(counts_o.sector)
  );

  // Delay update and skip events
  // At most one issue check a cycle, so the 64 per-pattern counters share one incrementer.
  assign pattern_event.valid = rls_ev_i.update || rls_ev_i.skip_busy;
  assign pattern_event.index = {rls_ev_i.skip_busy, rls_ev_i.pattern};
  assign pattern_event_q[0]  = pattern_event;

  for (genvar stage = 0; stage < RlsEventDelay; stage++) begin : g_pattern_delay
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pattern_event_q[stage+1] <= '0;
      end else begin
        pattern_event_q[stage+1] <= pattern_event_q[stage];
      end
    end
  end

  // Add one and write back
  // The count is read a cycle ahead, from the index of the event one stage short of the counters,
  // and this cycle's write is forwarded into it when both events name the same counter. Events of
  // one pattern can therefore follow each other every cycle.
  always_comb begin
    pattern_hit = '0;
    pattern_hit[pattern_event_q[RlsEventDelay].index] = pattern_event_q[RlsEventDelay].valid;
  end

  // Increment by a parallel prefix, so that the count can be forwarded in the same cycle
  bhr_prefix_add #(
      .WIDTH(CountWidth)
  ) u_pattern_add (
      .a_i    (pattern_selected_q),
      .b_i    (CountWidth'(1)),
      .carry_i(1'b0),
      .sum_o  (pattern_sum),
      .carry_o(pattern_carry)
  );

  assign pattern_next = pattern_carry ? '1 : pattern_sum;

  always_comb begin
    for (int unsigned index = 0; index < NPATTERN_COUNT; index++) begin
      if (clear_i) begin
        pattern_count_d[index] = CountWidth'(pattern_hit[index]);
      end else if (pattern_hit[index]) begin
        pattern_count_d[index] = pattern_next;
      end else begin
        pattern_count_d[index] = pattern_count_q[index];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < NPATTERN_COUNT; index++) begin
        pattern_count_q[index] <= '0;
      end
    end else begin
      for (int unsigned index = 0; index < NPATTERN_COUNT; index++) begin
        pattern_count_q[index] <= pattern_count_d[index];
      end
    end
  end

  assign pattern_count_o = pattern_count_q[pattern_index_i];

  // Check the event sources and the step timing
  `BHR_ASSERT_INIT(InEventTiming_A, InEventLat + InEventDelay + 1 == COUNT_LAT)
  `BHR_ASSERT_INIT(CoefEventTiming_A, CoefEventLat + CoefEventDelay + 1 == COUNT_LAT)
  `BHR_ASSERT_INIT(RlsEventTiming_A, RlsEventLat + RlsEventDelay + 1 == COUNT_LAT)
  `BHR_ASSERT_INIT(CompletionTiming_A, CompletionLat + CompletionDelay + 1 == COUNT_LAT)
  `BHR_ASSERT_INIT(TransferTiming_A, TransferLat + TransferDelay + 1 == COUNT_LAT)
  `BHR_ASSERT_KNOWN(RlsEventKnown_A, {rls_ev_i.update, rls_ev_i.skip_busy, rls_ev_i.skip_owner,
                                      rls_ev_i.skip_hold, rls_ev_i.diverge})
  `BHR_ASSERT(OneIssueCheck_A, $onehot0({rls_ev_i.update, rls_ev_i.skip_busy, rls_ev_i.skip_owner,
                                         rls_ev_i.skip_hold}))
  `BHR_ASSERT(PatternKnown_A, pattern_event.valid |-> !$isunknown(rls_ev_i.pattern))
  `BHR_ASSERT(DiscardRange_A, coef_ev_i.discarded <= DiscardStepWidth'(NPAT))
  `BHR_ASSERT(PatternEventLatency_A, pattern_event.valid |-> ##RlsEventDelay pattern_hit[$past
                                     (pattern_event.index, RlsEventDelay)])

  // Check the per-pattern counts
`ifndef SYNTHESIS
  logic [CountWidth:0] pattern_exact_sum;
  logic [CountWidth-1:0] pattern_exact_q;
  logic [PATTERN_COUNT_IDX_W-1:0] pattern_index_q;
  logic pattern_check_q;
  logic pattern_zero_q;

  logic pattern_repeat;

  assign pattern_exact_sum = {1'b0, pattern_selected_q} + 1'b1;
  assign pattern_repeat = pattern_event_q[RlsEventDelay].valid &&
      pattern_event_q[RlsEventDelay].index == pattern_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pattern_check_q <= 1'b0;
    end else begin
      pattern_check_q <= pattern_event_q[RlsEventDelay].valid;
    end
  end

  always_ff @(posedge clk_i) begin
    pattern_index_q <= pattern_event_q[RlsEventDelay].index;
    pattern_zero_q  <= clear_i && !pattern_hit[0];
    if (clear_i) begin
      pattern_exact_q <= CountWidth'(1);
    end else begin
      pattern_exact_q <= pattern_exact_sum[CountWidth] ? '1 : pattern_exact_sum[CountWidth-1:0];
    end
  end
`endif

  `BHR_ASSERT(PatternStep_A,
              pattern_check_q |-> pattern_count_q[pattern_index_q] == pattern_exact_q)
  `BHR_ASSERT(PatternCleared_A, pattern_zero_q |-> pattern_count_q[0] == '0)
  `BHR_COVER(PatternBackToBack_C, pattern_check_q && pattern_repeat)

  // Read the next count a cycle ahead
  logic [PATTERN_COUNT_IDX_W-1:0] pattern_ahead;
  pattern_event_t pattern_current;
  logic pattern_forward;

  assign pattern_ahead   = pattern_event_q[RlsEventDelay-1].index;
  assign pattern_current = pattern_event_q[RlsEventDelay];
  assign pattern_forward = pattern_current.valid && pattern_current.index == pattern_ahead;

  always_comb begin
    if (clear_i) begin
      pattern_selected_d = CountWidth'(pattern_forward);
    end else if (pattern_forward) begin
      pattern_selected_d = pattern_next;
    end else begin
      pattern_selected_d = pattern_count_q[pattern_ahead];
    end
  end

  always_ff @(posedge clk_i) begin
    pattern_selected_q <= pattern_selected_d;
  end

  `BHR_ASSERT_INIT(ReadAhead_A, RlsEventDelay >= 1)
  `BHR_ASSERT(
      PatternReadAhead_A,
      pattern_current.valid |-> pattern_selected_q == pattern_count_q[pattern_current.index])

endmodule
