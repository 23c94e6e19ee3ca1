// Equalizer Viterbi metric loop

`include "bhr_assert.svh"

module bhr_jeq_vit_acs
  import bhr_jeq_pkg::*;
#(
    // Reduced sizes are for the formal proof only
    parameter int unsigned MetricWidth = METRIC_W,
    parameter int unsigned BranchWidth = BRANCH_W,
    parameter int unsigned CostCap = COST_MAX,
    localparam int unsigned Pairs = STATES * (STATES - 1) / 2,
    localparam int unsigned GapWidth = BranchWidth + 1
) (
    input logic clk_i,
    // The assertion macros sample the reset in disable iff, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic step_i,
    input logic start_i,
    input logic [STATES-1:0][STATES-1:0][BranchWidth-1:0] branch_i,
    input logic [STATES-1:0][Pairs-1:0][GapWidth-1:0] gap_i,
    input logic [STATES-1:0][Pairs-1:0] start_beats_i,

    output logic [STATES-1:0][STATES-1:0] winner_o,
    output logic [STATES-1:0][MetricWidth-1:0] metric_o
);

  typedef logic [STATES-1:0][MetricWidth-1:0] metric_vec_t;
  typedef logic [STATES-1:0][STATES-1:0] winner_vec_t;
  typedef logic [Pairs-1:0] beats_t;

  // Pair p < q in the order (0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)
  function automatic int unsigned pair_index(input int unsigned low, input int unsigned high);
    int unsigned index;
    index = 0;
    for (int unsigned first = 0; first < STATES; first++) begin
      for (int unsigned second = first + 1; second < STATES; second++) begin
        if (first == low && second == high) begin
          return index;
        end
        index++;
      end
    end
    return 0;
  endfunction

  // Pick the source that beats the other three
  function automatic logic [STATES-1:0] pick(input beats_t beats);
    logic [STATES-1:0] winner;
    for (int unsigned source = 0; source < STATES; source++) begin
      winner[source] = 1'b1;
      for (int unsigned other = 0; other < STATES; other++) begin
        if (other < source) begin
          winner[source] &= !beats[pair_index(other, source)];
        end else if (other > source) begin
          winner[source] &= beats[pair_index(source, other)];
        end
      end
    end
    return winner;
  endfunction

  metric_vec_t metric_q;
  metric_vec_t loop_metric;
  metric_vec_t start_metric;
  winner_vec_t loop_winner;
  winner_vec_t start_winner;
  logic [STATES-1:0][STATES-1:0][MetricWidth-1:0] candidate;

  // Add every source metric to its branch
  always_comb begin
    for (int unsigned state = 0; state < STATES; state++) begin
      for (int unsigned source = 0; source < STATES; source++) begin
        candidate[state][source] = metric_q[source] + MetricWidth'(branch_i[source][state]);
      end
    end
  end

  // Compare every pair by the sign of one three-input sum
  // Source p beats q when cand(q) - cand(p) = M[q] - M[p] + B(q) - B(p) is not negative. The gap
  // input already holds B(q) - B(p) + 1, so the sum is M[q] + ~M[p] + gap, one carry chain that
  // runs beside the candidate adders.
  always_comb begin
    for (int unsigned state = 0; state < STATES; state++) begin
      beats_t beats;
      for (int unsigned low = 0; low < STATES; low++) begin
        for (int unsigned high = low + 1; high < STATES; high++) begin
          logic [MetricWidth-1:0] decision;
          int unsigned pair;
          pair = pair_index(low, high);
          decision = metric_q[high] + ~metric_q[low] + MetricWidth'($signed(gap_i[state][pair]));
          beats[pair] = !decision[MetricWidth-1];
        end
      end
      loop_winner[state]  = pick(beats);
      start_winner[state] = pick(start_beats_i[state]);
    end
  end

  // Select the winning candidate
  always_comb begin
    for (int unsigned state = 0; state < STATES; state++) begin
      loop_metric[state]  = '0;
      start_metric[state] = '0;
      for (int unsigned source = 0; source < STATES; source++) begin
        loop_metric[state] |= loop_winner[state][source] ? candidate[state][source] : '0;
        start_metric[state] |= start_winner[state][source] ?
            MetricWidth'(branch_i[source][state]) : '0;
      end
    end
  end

  // Step on every group, from zero metrics at a sector's first group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      metric_q <= '0;
    end else if (step_i) begin
      metric_q <= start_i ? start_metric : loop_metric;
    end
  end

  assign winner_o = start_i ? start_winner : loop_winner;
  assign metric_o = metric_q;

  // Check the modulo range covers the spread and every compare
  localparam int MetricHalf = 1 << (MetricWidth - 1);
  localparam int SpreadBound = 4 * CostCap;
  localparam int CompareBound = 8 * CostCap;

  `BHR_ASSERT_INIT(CompareFits_A, CompareBound < MetricHalf)
  `BHR_ASSERT_INIT(BranchFits_A, SpreadBound < (1 << BranchWidth))

  `BHR_ASSERT_KNOWN(StepKnown_A, step_i)
  `BHR_ASSERT(StartKnown_A, step_i |-> !$isunknown(start_i))

`ifndef SYNTHESIS
  logic stepped_q;
  logic spread_within;
  logic compare_within;
  logic branch_within;
  logic [STATES-1:0] winner_single;

  // Signed modulo difference of two metrics
  function automatic int metric_gap(input logic [MetricWidth-1:0] minuend,
                                    input logic [MetricWidth-1:0] subtrahend);
    logic [MetricWidth-1:0] difference;
    difference = minuend - subtrahend;
    return int'($signed(difference));
  endfunction

  // Measure the spread of the metrics and the gap of every compare
  always_comb begin
    spread_within  = 1'b1;
    compare_within = 1'b1;
    branch_within  = 1'b1;
    for (int unsigned state = 0; state < STATES; state++) begin
      winner_single[state] = $onehot(winner_o[state]);
      for (int unsigned source = 0; source < STATES; source++) begin
        int gap;
        gap = metric_gap(metric_q[state], metric_q[source]);
        spread_within &= gap <= SpreadBound && gap >= -SpreadBound;
        branch_within &= int'(branch_i[source][state]) <= SpreadBound;
        for (int unsigned other = source + 1; other < STATES; other++) begin
          gap = metric_gap(candidate[state][other], candidate[state][source]);
          compare_within &= gap <= CompareBound && gap >= -CompareBound;
          compare_within &= int'($signed(
              gap_i[state][pair_index(source, other)]
          )) == int'(branch_i[other][state]) - int'(branch_i[source][state]) + 1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stepped_q <= 1'b0;
    end else if (step_i && start_i) begin
      stepped_q <= 1'b1;
    end
  end

  // Check the bounds that the modulo compare relies on
  `BHR_ASSERT(MetricSpread_A, stepped_q |-> spread_within)
  `BHR_ASSERT(CompareBound_A, step_i && stepped_q && !start_i |-> compare_within)
  `BHR_ASSERT(BranchBound_A, step_i |-> branch_within)
  `BHR_ASSERT(WinnerOneHot_A, step_i |-> winner_single == '1)
  `BHR_ASSERT(FirstStepStarts_A, step_i && !stepped_q |-> start_i)
`endif

endmodule
