// Lane recursion engine

`include "bhr_assert.svh"

module bhr_lane_acs
  import bhr_pkg::*;
#(
    parameter bit BACKWARD = 1'b0,
    // Reduced sizes are for the formal proofs only
    parameter int unsigned MetricWidth = METRIC_W,
    parameter int unsigned GammaWidth = GAMMA_W,
    parameter int unsigned CostCap = COST_CAP,
    parameter int unsigned ApriCap = APRI_CAP
) (
    input logic clk_i,
    // The assertion macros sample the reset in disable iff, which lint counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic [NPAT-1:0][GammaWidth-1:0] gamma_i,

    input logic                               start_i,
    input logic                               run_i,
    input logic [NSTATE-1:0][MetricWidth-1:0] init_i,

    output logic [  NPAT-1:0][ GammaWidth-1:0] gamma_o,
    output logic [NSTATE-1:0][MetricWidth-1:0] enter_o,
    output logic [NSTATE-1:0][MetricWidth-1:0] metric_o
);

  localparam int unsigned DiffW = GammaWidth + 1;

  typedef logic [NSTATE-1:0][MetricWidth-1:0] metric_vec_t;

  logic [NPAT-1:0][GammaWidth-1:0] gamma_q;
  logic [NSTATE-1:0][DiffW-1:0] diff_d;
  logic [NSTATE-1:0][DiffW-1:0] diff_q;
  metric_vec_t enter;
  metric_vec_t metric_d;
  metric_vec_t metric_q;

  // Pair the two branches into every state
  // Forward: pattern {x, s}, from state {x, s[3:1]}. Backward: pattern {s, y}, to state {s[2:0], y}.
  function automatic logic [PAT_W-1:0] branch_pattern(input int unsigned state,
                                                      input int unsigned bit_value);
    if (BACKWARD) begin
      return PAT_W'((state << 1) | bit_value);
    end
    return PAT_W'((bit_value << STATE_W) | state);
  endfunction

  function automatic logic [STATE_W-1:0] branch_source(input int unsigned state,
                                                       input int unsigned bit_value);
    logic [PAT_W-1:0] pattern;
    pattern = branch_pattern(state, bit_value);
    if (BACKWARD) begin
      return pattern[STATE_W-1:0];
    end
    return pattern[PAT_W-1:1];
  endfunction

  // Difference of the two branch costs into every state
  always_comb begin
    for (int unsigned state = 0; state < NSTATE; state++) begin
      diff_d[state] = $signed({1'b0, gamma_i[branch_pattern(state, 1)]}) -
          $signed({1'b0, gamma_i[branch_pattern(state, 0)]});
    end
  end

  // Register the step costs
  always_ff @(posedge clk_i) begin
    gamma_q <= gamma_i;
    diff_q  <= diff_d;
  end

  // Start from the given metrics at step 0
  assign enter = start_i ? init_i : metric_q;

  // Add, compare by the sign of the modular difference, select
  always_comb begin
    for (int unsigned state = 0; state < NSTATE; state++) begin
      logic [MetricWidth-1:0] source_zero;
      logic [MetricWidth-1:0] source_one;
      logic [MetricWidth-1:0] sum_zero;
      logic [MetricWidth-1:0] sum_one;
      logic [MetricWidth-1:0] decision;

      source_zero = enter[branch_source(state, 0)];
      source_one = enter[branch_source(state, 1)];
      sum_zero = source_zero + MetricWidth'(gamma_q[branch_pattern(state, 0)]);
      sum_one = source_one + MetricWidth'(gamma_q[branch_pattern(state, 1)]);
      decision = source_one - source_zero + MetricWidth'($signed(diff_q[state]));
      metric_d[state] = decision[MetricWidth-1] ? sum_one : sum_zero;
    end
  end

  // Hold while idle, so the acquisition end state waits for the next slot
  always_ff @(posedge clk_i) begin
    if (run_i) begin
      metric_q <= metric_d;
    end
  end

  assign gamma_o  = gamma_q;
  assign enter_o  = enter;
  assign metric_o = metric_q;

  // Check the metric range covers the spread and every compare
  // Forward metrics spread by up to 4(C + A), and the two candidates of a compare differ by up to
  // 5C + A. Both must stay below half the modulo range.
  localparam int MetricHalf = 1 << (MetricWidth - 1);

  `BHR_ASSERT_INIT(SpreadFits_A, 4 * (CostCap + ApriCap) < MetricHalf)
  `BHR_ASSERT_INIT(CompareFits_A, 5 * CostCap + ApriCap < MetricHalf)
  `BHR_ASSERT_INIT(GammaFits_A, CostCap + ApriCap < (1 << GammaWidth))

`ifndef SYNTHESIS
  logic ran_q;
  int   spread;

  // Measure the spread in the modular sense, from state 0
  always_comb begin
    int low;
    int high;
    int offset;
    low  = 0;
    high = 0;
    for (int unsigned state = 1; state < NSTATE; state++) begin
      offset = int'($signed(metric_q[state] - metric_q[0]));
      if (offset < low) begin
        low = offset;
      end
      if (offset > high) begin
        high = offset;
      end
    end
    spread = high - low;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ran_q <= 1'b0;
    end else if (run_i) begin
      ran_q <= 1'b1;
    end
  end

  // Check the bound that the modular compare relies on
  `BHR_ASSERT(MetricSpread_A, ran_q |-> spread < MetricHalf)
  `BHR_ASSERT_KNOWN(RunKnown_A, run_i)
  `BHR_ASSERT(MetricKnown_A, ran_q |-> !$isunknown(metric_q))
`endif

endmodule
