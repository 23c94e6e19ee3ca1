// Equalizer Viterbi metric loop proof harness

`include "bhr_assert.svh"

module bhr_jeq_vit_check
  import bhr_jeq_pkg::*;
#(
    parameter int unsigned MetricWidth = 6,
    parameter int unsigned CostCap = 3,
    // Each group of properties is left out (0), taken as given (1) or proved (2), so that one
    // proof can stand on the other
    parameter int unsigned SpreadProof = 2,
    parameter int unsigned CompareProof = 2,
    localparam int unsigned BranchCap = 4 * CostCap,
    localparam int unsigned BranchWidth = $clog2(BranchCap + 1),
    localparam int unsigned GapWidth = BranchWidth + 1,
    localparam int unsigned Pairs = STATES * (STATES - 1) / 2
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic step_i,
    input logic start_i,
    input logic [STATES-1:0][STATES-1:0][BranchWidth-1:0] branch_i,

    output logic spread_reached_o,
    output logic compare_reached_o
);

  localparam int SpreadBound = 4 * CostCap;
  localparam int CompareBound = 8 * CostCap;

  // Check the bounds fit half the modulo range
  if (CompareBound >= (1 << (MetricWidth - 1))) begin : g_compare_range
    $error("compare bound %0d does not fit %0d-bit metrics", CompareBound, MetricWidth);
  end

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

  // Form the loop's inputs from the branch costs as the branch stage does
  logic [STATES-1:0][Pairs-1:0][GapWidth-1:0] gap;
  logic [STATES-1:0][Pairs-1:0] start_beats;

  always_comb begin
    for (int unsigned state = 0; state < STATES; state++) begin
      for (int unsigned low = 0; low < STATES; low++) begin
        for (int unsigned high = low + 1; high < STATES; high++) begin
          gap[state][pair_index(low, high)] =
              GapWidth'(branch_i[high][state]) - GapWidth'(branch_i[low][state]) + GapWidth'(1);
          start_beats[state][pair_index(low, high)] = branch_i[low][state] <= branch_i[high][state];
        end
      end
    end
  end

  // Loop under test
  logic [STATES-1:0][STATES-1:0] winner;
  logic [STATES-1:0][MetricWidth-1:0] metric;

  bhr_jeq_vit_acs #(
      .MetricWidth(MetricWidth),
      .BranchWidth(BranchWidth),
      .CostCap(CostCap)
  ) u_acs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .step_i       (step_i),
      .start_i      (start_i),
      .branch_i     (branch_i),
      .gap_i        (gap),
      .start_beats_i(start_beats),
      .winner_o     (winner),
      .metric_o     (metric)
  );

  // Exact winners
  // Every metric is lifted to an integer relative to state 0, which is exact while the spread
  // holds. The lowest candidate wins, the lowest source on a tie.
  localparam int unsigned LiftWidth = MetricWidth + 3;

  typedef logic signed [LiftWidth-1:0] lift_t;

  logic started_q;
  logic [STATES-1:0][STATES-1:0] exact_winner;

  always_comb begin
    for (int unsigned state = 0; state < STATES; state++) begin
      lift_t candidate[STATES];
      for (int unsigned source = 0; source < STATES; source++) begin
        logic [MetricWidth-1:0] relative;
        relative = start_i ? '0 : metric[source] - metric[0];
        candidate[source] = lift_t'($signed(relative)) + lift_t'(branch_i[source][state]);
      end
      for (int unsigned source = 0; source < STATES; source++) begin
        logic best;
        best = 1'b1;
        for (int unsigned other = 0; other < STATES; other++) begin
          if (other < source) begin
            best &= candidate[source] < candidate[other];
          end else if (other > source) begin
            best &= candidate[source] <= candidate[other];
          end
        end
        exact_winner[state][source] = best;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (step_i) begin
      started_q <= 1'b1;
    end
  end

  // Measure the spread and the gap of every compare
  logic spread_within;
  logic compare_within;
  logic spread_at_bound;
  logic compare_at_bound;

  always_comb begin
    spread_within = 1'b1;
    compare_within = 1'b1;
    spread_at_bound = 1'b0;
    compare_at_bound = 1'b0;
    for (int unsigned state = 0; state < STATES; state++) begin
      for (int unsigned other = 0; other < STATES; other++) begin
        logic [MetricWidth-1:0] modular;
        modular = metric[state] - metric[other];
        spread_within &= int'($signed(
            modular
        )) <= SpreadBound && int'($signed(
            modular
        )) >= -SpreadBound;
        spread_at_bound |= int'($signed(modular)) == SpreadBound;
      end
      for (int unsigned source = 0; source < STATES; source++) begin
        for (int unsigned other = 0; other < STATES; other++) begin
          logic [MetricWidth-1:0] modular;
          modular = metric[source] + MetricWidth'(branch_i[source][state]) - metric[other] -
              MetricWidth'(branch_i[other][state]);
          compare_within &= int'($signed(
              modular
          )) <= CompareBound && int'($signed(
              modular
          )) >= -CompareBound;
          compare_at_bound |= int'($signed(modular)) == CompareBound;
        end
      end
    end
  end

  assign spread_reached_o  = started_q && spread_at_bound;
  assign compare_reached_o = started_q && step_i && !start_i && compare_at_bound;

`ifdef FORMAL
  // Start from reset, from a sector's first group and from branch costs of four capped symbols
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    for (int unsigned source = 0; source < STATES; source++) begin
      for (int unsigned state = 0; state < STATES; state++) begin
        assume (int'(branch_i[source][state]) <= int'(BranchCap));
      end
    end
    if (!started_q) begin
      assume (!step_i || start_i);
    end
  end

  // Prove a group, take it as given, or leave it out
  localparam int unsigned Assumed = 1;
  localparam int unsigned Proved = 2;

  `define BHR_JEQ_VIT_CHECK(proof, expr) \
  if ((proof) == Proved) assert (expr); \
  else if ((proof) == Assumed) assume (expr);

  // Check the spread, and that the modulo compares pick the exact winners within it
  always_comb begin
    if (rst_ni && started_q) begin
      `BHR_JEQ_VIT_CHECK(SpreadProof, spread_within)
      if (step_i && !start_i) begin
        `BHR_JEQ_VIT_CHECK(CompareProof, compare_within)
      end
    end
    if (rst_ni && step_i) begin
      `BHR_JEQ_VIT_CHECK(CompareProof, winner == exact_winner)
    end
  end

  // Reach both bounds, so that neither holds by being out of reach
  always_comb begin
    if (rst_ni) begin
      cover (spread_reached_o);
      cover (compare_reached_o);
    end
  end
`endif

endmodule
