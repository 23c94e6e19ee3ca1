// Lane recursion engine

`include "bhr_assert.svh"

module bhr_lane_acs
  import bhr_pkg::*;
#(
    parameter bit BACKWARD = 1'b0,
    // Builds the start register that a job copies from init_i a cycle before its first step
    parameter bit CHAINED = 1'b0,
    // Reduced sizes are for the formal proofs only
    parameter int unsigned MetricWidth = METRIC_W,
    parameter int unsigned GammaWidth = GAMMA_W,
    parameter int unsigned CostCap = COST_CAP,
    parameter int unsigned LogMax = LTERM_MAX,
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
    // verilator lint_off UNUSEDSIGNAL
    // Only a chained engine copies the metrics it starts from.
    input logic                               load_i,
    input logic                               chain_i,
    input logic [NSTATE-1:0][MetricWidth-1:0] init_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic [  NPAT-1:0][ GammaWidth-1:0] gamma_o,
    output logic [NSTATE-1:0][MetricWidth-1:0] enter_o,
    output logic [NSTATE-1:0][MetricWidth-1:0] metric_o
);

  localparam int unsigned DiffW = GammaWidth + 1;

  typedef logic [NSTATE-1:0][MetricWidth-1:0] metric_vec_t;
  typedef logic [NPAT-1:0][GammaWidth-1:0] gamma_vec_t;
  typedef logic [NSTATE-1:0][DiffW-1:0] diff_vec_t;

  gamma_vec_t  gamma_q;
  diff_vec_t   diff_d;
  diff_vec_t   diff_q;
  metric_vec_t loop_next;
  metric_vec_t start_next;
  metric_vec_t start_metric;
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

  // Add, compare by the sign of the modular difference, select
  // The decision is one three-input sum, so it maps to a 3:2 row and one carry chain.
  function automatic metric_vec_t step(input metric_vec_t from, input gamma_vec_t costs,
                                       input diff_vec_t cost_diff);
    metric_vec_t next;
    for (int unsigned state = 0; state < NSTATE; state++) begin
      logic [MetricWidth-1:0] source_zero;
      logic [MetricWidth-1:0] source_one;
      logic [MetricWidth-1:0] sum_zero;
      logic [MetricWidth-1:0] sum_one;
      logic [MetricWidth-1:0] decision;

      source_zero = from[branch_source(state, 0)];
      source_one = from[branch_source(state, 1)];
      sum_zero = source_zero + MetricWidth'(costs[branch_pattern(state, 0)]);
      sum_one = source_one + MetricWidth'(costs[branch_pattern(state, 1)]);
      decision = source_one - source_zero + MetricWidth'($signed(cost_diff[state]));
      next[state] = decision[MetricWidth-1] ? sum_one : sum_zero;
    end
    return next;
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

  // Step from the register
  assign loop_next = step(metric_q, gamma_q, diff_q);

  // Start a chained engine from its own copy of the metrics, taken in the cycle before step 0
  // The copy is the source engine's end state, or equal metrics of zero without an acquisition.
  // Stepping from a register of its own keeps every path of the engine register, ACS, register.
  if (CHAINED) begin : g_chain
    metric_vec_t init_q;

    always_ff @(posedge clk_i) begin
      if (load_i) begin
        init_q <= chain_i ? init_i : '0;
      end
    end

    assign start_metric = init_q;
    assign start_next   = step(init_q, gamma_q, diff_q);
  end else begin : g_fresh
    // Step from equal metrics: the cheaper branch alone, as the ACS with zero inputs picks it
    assign start_metric = '0;
    always_comb begin
      for (int unsigned state = 0; state < NSTATE; state++) begin
        start_next[state] = diff_q[state][DiffW-1] ? MetricWidth
            '(gamma_q[branch_pattern(state, 1)]) : MetricWidth'(gamma_q[branch_pattern(state, 0)]);
      end
    end
  end

  // Pick the start after the adders
  // The start flag selects between finished results, so its fan-out settles while the sums
  // are formed.
  assign metric_d = start_i ? start_next : loop_next;

  // Hold while idle, so the acquisition end state waits for the next slot
  always_ff @(posedge clk_i) begin
    if (run_i) begin
      metric_q <= metric_d;
    end
  end

  // Give the metrics entering the step, for the alpha buffer and the LLR former
  assign enter_o  = start_i ? start_metric : metric_q;

  assign gamma_o  = gamma_q;
  assign metric_o = metric_q;

  // Check the metric range covers the spread and every compare
  // A channel cost reaches C + L, so forward metrics spread by up to 4(C + L + A), and the two
  // candidates of a compare differ by up to 5(C + L) + A. Both must stay below half the range.
  localparam int MetricHalf = 1 << (MetricWidth - 1);
  localparam int ChannelMax = CostCap + LogMax;

  `BHR_ASSERT_INIT(SpreadFits_A, 4 * (ChannelMax + ApriCap) < MetricHalf)
  `BHR_ASSERT_INIT(CompareFits_A, 5 * ChannelMax + ApriCap < MetricHalf)
  `BHR_ASSERT_INIT(GammaFits_A, ChannelMax + ApriCap < (1 << GammaWidth))

  // Check the start flags
  `BHR_ASSERT_KNOWN(StartKnown_A, start_i)
  if (CHAINED) begin : g_load_check
    `BHR_ASSERT_KNOWN(LoadKnown_A, load_i)
    `BHR_ASSERT(LoadBeforeStart_A, run_i && start_i |-> $past(load_i))
  end else begin : g_chain_check
    `BHR_ASSERT(ChainBuilt_A, !(load_i && chain_i))
  end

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
