// Recursion engine proof harness

`include "bhr_assert.svh"

module bhr_lane_acs_check
  import bhr_pkg::*;
#(
    parameter bit BACKWARD = 1'b0,
    parameter bit CHAINED = 1'b1,
    parameter int unsigned MetricWidth = 6,
    parameter int unsigned CostCap = 4,
    parameter int unsigned LogMax = 1,
    parameter int unsigned ApriCap = 2,
    // Each group of properties is left out (0), taken as given (1) or proved (2), so that one
    // proof can stand on another
    parameter int unsigned CompareProof = 2,
    parameter int unsigned EngineProof = 2,
    parameter int unsigned SpreadProof = 2,
    parameter int unsigned RelativeProof = 2,
    // A spread proof takes the pairs whose paths merge within this many steps, and stands on the
    // pairs that merge sooner
    parameter int unsigned PairSpan = STATE_W,
    // and of those, the pairs whose first state falls in one slice
    parameter int unsigned PairSlices = 1,
    parameter int unsigned PairSlice = 0,
    localparam int unsigned QuadraticWidth = $clog2(CostCap + 1) + 1,
    localparam int unsigned LogWidth = $clog2(LogMax + 1),
    localparam int unsigned ApriWidth = $clog2(ApriCap + 1)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic [     NPAT-1:0][QuadraticWidth-1:0] quadratic_i,
    input logic [     NPAT-1:0][      LogWidth-1:0] log_i,
    input logic [ApriWidth-1:0]                     apri_i,
    input logic                                     apri_bit_i,

    input logic start_i,
    input logic run_i,
    input logic load_i,
    input logic chain_i,

    output logic spread_reached_o,
    output logic compare_reached_o
);

  localparam int unsigned ChannelMax = CostCap + LogMax;
  localparam int unsigned GammaWidth = $clog2(ChannelMax + ApriCap + 1);
  localparam int unsigned RefWidth = MetricWidth + 2;
  localparam int unsigned MetricHalf = 1 << (MetricWidth - 1);

  // Bounds under test
  // The a-priori term of a step sits on every branch into a forward state, so forward metrics
  // carry up to four of them. Backward, the term belongs to the branch, not the state.
  localparam int unsigned SpreadBound = BACKWARD ? 4 * ChannelMax : 4 * (ChannelMax + ApriCap);
  localparam int unsigned CompareBound = 5 * ChannelMax + ApriCap;

  typedef logic [NSTATE-1:0][MetricWidth-1:0] metric_vec_t;
  typedef logic [RefWidth-1:0] ref_t;

  // Check the bounds fit half the modulo range
  if (SpreadBound >= MetricHalf) begin : g_spread_range
    $error("spread bound %0d does not fit %0d-bit metrics", SpreadBound, MetricWidth);
  end
  if (CompareBound >= MetricHalf) begin : g_compare_range
    $error("compare bound %0d does not fit %0d-bit metrics", CompareBound, MetricWidth);
  end

  // Steps back until every path into one state also reaches the other
  function automatic int unsigned pair_span(input int unsigned state, input int unsigned other);
    int unsigned differ;
    int unsigned span;
    differ = state ^ other;
    span   = 0;
    for (int unsigned bit_index = 0; bit_index < STATE_W; bit_index++) begin
      if (differ[bit_index]) begin
        span = BACKWARD ? STATE_W - bit_index : bit_index + 1;
        if (BACKWARD) begin
          break;
        end
      end
    end
    return span;
  endfunction

  // Largest difference between two reachable metrics
  // Forward, states that agree above bit j - 1 share every path older than j steps, and each
  // differing bit adds one a-priori term. Backward, states that agree in their low 4 - j bits
  // share every path longer than j steps, and the a-priori terms on it.
  function automatic int unsigned pair_bound(input int unsigned state, input int unsigned other);
    int unsigned differ;
    int unsigned span;
    int unsigned ones;
    int unsigned agree;
    differ = state ^ other;
    span   = 0;
    ones   = 0;
    agree  = STATE_W;
    for (int unsigned bit_index = 0; bit_index < STATE_W; bit_index++) begin
      if (differ[bit_index]) begin
        span = bit_index + 1;
        ones++;
        if (agree == STATE_W) begin
          agree = bit_index;
        end
      end
    end
    if (BACKWARD) begin
      return (STATE_W - agree) * ChannelMax;
    end
    return span * ChannelMax + ones * ApriCap;
  endfunction

  // States one bit apart, whose bounds alone carry the induction for the compares
  function automatic logic neighbours(input int unsigned state, input int unsigned other);
    int unsigned differ;
    differ = state ^ other;
    return differ != 0 && (differ & (differ - 1)) == 0;
  endfunction

  // Build the step costs from the capped quadratic term, the log term and a one-sided a-priori part
  function automatic logic [NPAT-1:0][GammaWidth-1:0] costs_of(
      input logic [NPAT-1:0][QuadraticWidth-1:0] quadratic,
      input logic [NPAT-1:0][LogWidth-1:0] log_term, input logic [ApriWidth-1:0] apri,
      input logic apri_bit);
    logic [NPAT-1:0][GammaWidth-1:0] costs;
    for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
      costs[pattern] = (int'(quadratic[pattern]) > int'(CostCap)) ? GammaWidth'(CostCap) :
          GammaWidth'(quadratic[pattern]);
      costs[pattern] = costs[pattern] + GammaWidth'(log_term[pattern]);
      if (pattern[0] == apri_bit) begin
        costs[pattern] = costs[pattern] + GammaWidth'(apri);
      end
    end
    return costs;
  endfunction

  logic [NPAT-1:0][GammaWidth-1:0] gamma;
  assign gamma = costs_of(quadratic_i, log_i, apri_i, apri_bit_i);

  // Engine under test
  // A chained engine copies the engine's own metrics, or zero, in the cycle before a start. They
  // stand for the end state of the source engine, which runs in the same direction on costs of
  // the same form. The engine does not step in the cycle of the copy, so a chained start steps
  // from the metrics it holds.
  logic [NPAT-1:0][GammaWidth-1:0] gamma_out;
  metric_vec_t enter_out;
  metric_vec_t metric_out;
  logic load;
  logic loaded_q;
  logic load_chain_q;
  logic chain;

  assign load = CHAINED && load_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else begin
      loaded_q <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      load_chain_q <= chain_i;
    end
  end

  assign chain = CHAINED && load_chain_q;

  bhr_lane_acs #(
      .BACKWARD(BACKWARD),
      .CHAINED(CHAINED),
      .MetricWidth(MetricWidth),
      .GammaWidth(GammaWidth),
      .CostCap(CostCap),
      .LogMax(LogMax),
      .ApriCap(ApriCap)
  ) u_acs (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .gamma_i (gamma),
      .start_i (start_i),
      .run_i   (run_i),
      .load_i  (load),
      .chain_i (chain_i),
      .init_i  (metric_out),
      .gamma_o (gamma_out),
      .enter_o (enter_out),
      .metric_o(metric_out)
  );

  // Reference recursion
  // The same recursion two bits wider, with each compare taken directly on the two sums. Its
  // differences stay far inside its own range, so it keeps the exact metrics modulo 2^(w + 2).
  // A fresh start is from equal metrics of zero.
  logic started_q;
  logic [NPAT-1:0][QuadraticWidth-1:0] quadratic_q;
  logic [NPAT-1:0][LogWidth-1:0] log_q;
  logic [ApriWidth-1:0] apri_q;
  logic apri_bit_q;
  logic [NPAT-1:0][GammaWidth-1:0] cost;
  ref_t ref_q[NSTATE];
  ref_t enter_ref[NSTATE];
  ref_t candidate_zero[NSTATE];
  ref_t candidate_one[NSTATE];
  ref_t best[NSTATE];
  logic fresh;

  // Keep the step inputs rather than the costs, so every kept state has legal costs
  always_ff @(posedge clk_i) begin
    quadratic_q <= quadratic_i;
    log_q       <= log_i;
    apri_q      <= apri_i;
    apri_bit_q  <= apri_bit_i;
  end

  assign cost  = costs_of(quadratic_q, log_q, apri_q, apri_bit_q);
  assign fresh = start_i && !chain;

  // Take the cheaper of the two branches into every state
  always_comb begin
    for (int unsigned state = 0; state < NSTATE; state++) begin
      logic [STATE_W-1:0] from_zero;
      logic [STATE_W-1:0] from_one;
      logic [  PAT_W-1:0] pattern_zero;
      logic [  PAT_W-1:0] pattern_one;
      if (BACKWARD) begin
        from_zero = STATE_W'(state << 1);
        from_one = {from_zero[STATE_W-1:1], 1'b1};
        pattern_zero = PAT_W'(state << 1);
        pattern_one = {pattern_zero[PAT_W-1:1], 1'b1};
      end else begin
        from_zero = STATE_W'(state >> 1);
        from_one = {1'b1, from_zero[STATE_W-2:0]};
        pattern_zero = PAT_W'(state);
        pattern_one = {1'b1, STATE_W'(state)};
      end
      enter_ref[state] = fresh ? '0 : ref_q[state];
      candidate_zero[state] = (fresh ? '0 : ref_q[from_zero]) + RefWidth'(cost[pattern_zero]);
      candidate_one[state] = (fresh ? '0 : ref_q[from_one]) + RefWidth'(cost[pattern_one]);
      best[state] = $signed(candidate_one[state] - candidate_zero[state]) < 0 ?
          candidate_one[state] : candidate_zero[state];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (run_i && (fresh || started_q)) begin
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_i) begin
      ref_q <= best;
    end
  end

  // Expected engine outputs
  metric_vec_t metric_expected;
  metric_vec_t enter_expected;

  always_comb begin
    for (int unsigned state = 0; state < NSTATE; state++) begin
      metric_expected[state] = ref_q[state][MetricWidth-1:0];
      enter_expected[state]  = enter_ref[state][MetricWidth-1:0];
    end
  end

  // Measure the compare range
  logic [NSTATE-1:0] compare_within;
  logic [NSTATE-1:0] compare_at_bound;

  always_comb begin
    for (int unsigned state = 0; state < NSTATE; state++) begin
      ref_t gap;
      gap = candidate_one[state] - candidate_zero[state];
      compare_within[state] = $signed(gap) <= $signed(RefWidth'(CompareBound)) &&
          $signed(gap) >= -$signed(RefWidth'(CompareBound));
      compare_at_bound[state] = gap == RefWidth'(CompareBound) || gap == -RefWidth'(CompareBound);
    end
  end

  // Compare every pair of states, and every state with state 0 as the LLR former does
  logic [NSTATE-1:0][NSTATE-1:0] neighbour_within;
  logic [NSTATE-1:0][NSTATE-1:0] pair_within;
  logic [NSTATE-1:0][NSTATE-1:0] spread_within;
  logic [NSTATE-1:0][NSTATE-1:0] spread_at_bound;
  logic [NSTATE-1:0] relative_exact;

  always_comb begin
    for (int unsigned state = 0; state < NSTATE; state++) begin
      logic [MetricWidth-1:0] modular;
      ref_t exact;
      for (int unsigned other = 0; other < NSTATE; other++) begin
        ref_t gap;
        logic wrapped;
        // Read a difference of 2^(w + 1) as out of range in both orders
        gap = ref_q[state] - ref_q[other];
        wrapped = gap == {1'b1, (RefWidth - 1)'(0)};
        pair_within[state][other] = !wrapped &&
            $signed(gap) <= $signed(RefWidth'(pair_bound(state, other)));
        neighbour_within[state][other] = !neighbours(state, other) || pair_within[state][other];
        spread_within[state][other] = !wrapped && $signed(gap) <= $signed(RefWidth'(SpreadBound));
        spread_at_bound[state][other] = gap == RefWidth'(SpreadBound);
      end
      modular = metric_out[state] - metric_out[0];
      exact = ref_q[state] - ref_q[0];
      relative_exact[state] = RefWidth'($signed(modular)) == exact;
    end
  end

  logic checking;
  logic stepping;
  assign checking = started_q;
  assign stepping = run_i && (fresh || started_q);

  // Report the bounds reached to a testbench
  assign spread_reached_o = checking && spread_at_bound != '0;
  assign compare_reached_o = stepping && compare_at_bound != '0;

`ifdef FORMAL
  // Start from reset and from legal costs
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    assume (apri_i <= ApriWidth'(ApriCap));
    for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
      assume (int'(log_i[pattern]) <= int'(LogMax));
    end
    if (rst_ni && !started_q) begin
      assume (!run_i || fresh);
      assume (!start_i || !chain);
    end
    if (rst_ni && CHAINED) begin
      assume (!start_i || loaded_q);
      assume (!load_i || !run_i);
    end
  end

  // Prove a group, take it as given, or leave it out
  localparam int unsigned Assumed = 1;
  localparam int unsigned Proved = 2;

  `define BHR_ACS_CHECK(proof, expr) \
  if ((proof) == Proved) assert (expr); \
  else if ((proof) == Assumed) assume (expr);

  // Check the kept a-priori and log terms, which every proof needs
  always_comb begin
    if (rst_ni) begin
      assert (apri_q <= ApriWidth'(ApriCap));
      for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
        assert (int'(log_q[pattern]) <= int'(LogMax));
      end
    end
  end

  // Check the compares through the bounds of neighbouring states
  // Forward, the two sources of a state differ in their oldest bit, and backward in their newest.
  always_comb begin
    if (rst_ni) begin
      if (checking) begin
        `BHR_ACS_CHECK(CompareProof, neighbour_within == '1)
      end
      if (stepping) begin
        `BHR_ACS_CHECK(CompareProof, compare_within == '1)
      end
    end
  end

  // Check the engine against the reference
  always_comb begin
    if (rst_ni) begin
      `BHR_ACS_CHECK(EngineProof, gamma_out == cost)
      if (checking || fresh) begin
        `BHR_ACS_CHECK(EngineProof, enter_out == enter_expected)
      end
      if (checking) begin
        `BHR_ACS_CHECK(EngineProof, metric_out == metric_expected)
      end
    end
  end

  // Proof of one pair bound within a spread proof
  function automatic int unsigned pair_proof(input int unsigned state, input int unsigned other);
    if (SpreadProof != Proved) begin
      return SpreadProof;
    end
    if (pair_span(state, other) < PairSpan) begin
      return Assumed;
    end
    if (pair_span(state, other) == PairSpan && state % PairSlices == PairSlice) begin
      return Proved;
    end
    return 0;
  endfunction

  // Check the spread over every pair, and the metrics relative to state 0
  always_comb begin
    if (rst_ni && checking) begin
      for (int unsigned state = 0; state < NSTATE; state++) begin
        for (int unsigned other = 0; other < NSTATE; other++) begin
          if (state != other) begin
            `BHR_ACS_CHECK(pair_proof(state, other),
                               pair_within[state][other] && spread_within[state][other])
          end
        end
      end
      `BHR_ACS_CHECK(RelativeProof, relative_exact == '1)
    end
  end

  `undef BHR_ACS_CHECK

  // Reach both bounds
  always_comb begin
    if (rst_ni && checking) begin
      cover (spread_at_bound != '0);
    end
    if (rst_ni && stepping) begin
      cover (compare_at_bound != '0);
    end
  end
`else
  // Check the stimulus is legal
  `BHR_ASSUME(ApriRange_M, apri_i <= ApriWidth'(ApriCap))
  `BHR_ASSUME(RunAfterStart_M, run_i && !started_q |-> fresh)
  `BHR_ASSUME(ChainAfterStart_M, start_i && chain |-> started_q)
  if (CHAINED) begin : g_load_rules
    `BHR_ASSUME(LoadBeforeStart_M, start_i |-> loaded_q)
    `BHR_ASSUME(LoadWithoutStep_M, load_i |-> !run_i)
  end
  for (genvar pattern = 0; pattern < NPAT; pattern++) begin : g_log_range
    `BHR_ASSUME(LogRange_M, int'(log_i[pattern]) <= int'(LogMax))
  end

  // Check exactness, spread and compare range
  `BHR_ASSERT(GammaExact_A, gamma_out == cost)
  `BHR_ASSERT(EnterExact_A, checking || fresh |-> enter_out == enter_expected)
  `BHR_ASSERT(MetricExact_A, checking |-> metric_out == metric_expected)
  `BHR_ASSERT(RelativeExact_A, checking |-> relative_exact == '1)
  `BHR_ASSERT(NeighbourBound_A, checking |-> neighbour_within == '1)
  `BHR_ASSERT(PairBound_A, checking |-> pair_within == '1)
  `BHR_ASSERT(Spread_A, checking |-> spread_within == '1)
  `BHR_ASSERT(CompareRange_A, stepping |-> compare_within == '1)

  `BHR_COVER(SpreadReached_C, checking && spread_at_bound != '0)
  `BHR_COVER(CompareReached_C, stepping && compare_at_bound != '0)
`endif

endmodule
