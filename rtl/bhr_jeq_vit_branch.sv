// Equalizer Viterbi branch costs

`include "bhr_assert.svh"

module bhr_jeq_vit_branch
  import bhr_jeq_pkg::*;
#(
    localparam int unsigned Pairs = STATES * (STATES - 1) / 2,
    localparam int unsigned Patterns = 8,
    localparam int unsigned GapWidth = BRANCH_W + 1
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic valid_i,
    input jeq_y_lanes_t y_i,
    input logic signed [SAMPLE_W-1:0] g0_i,
    input logic signed [SAMPLE_W-1:0] g1_i,
    input logic signed [SAMPLE_W-1:0] g2_i,

    output logic [STATES-1:0][STATES-1:0][BRANCH_W-1:0] branch_o,
    output logic [STATES-1:0][STATES-1:0][1:0] path_o,
    output logic [STATES-1:0][Pairs-1:0][GapWidth-1:0] gap_o,
    output logic [STATES-1:0][Pairs-1:0] start_beats_o
);

  localparam int unsigned DiffWidth = Y_W + 2;
  localparam int unsigned PathWidth = BRANCH_W;

  typedef logic [COST_W-1:0] cost_t;
  typedef logic [PathWidth-1:0] path_sum_t;
  typedef logic signed [DiffWidth-1:0] diff_t;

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

  // Cap a difference to a symbol cost
  function automatic cost_t symbol_cost(input diff_t above, input diff_t below);
    // verilator lint_off UNUSEDSIGNAL // the sign and the two bits below the cost
    diff_t magnitude;
    // verilator lint_on UNUSEDSIGNAL
    magnitude = above[DiffWidth-1] ? below : above;
    if (magnitude[DiffWidth-2:COST_W+2] != '0) begin
      return cost_t'(COST_MAX);
    end
    return magnitude[COST_W+1:2];
  endfunction

  // Symbol costs
  // Pattern {b[k], b[k-1], b[k-2]} of each lane. Both signs of y - 16 id are formed at once, so
  // the magnitude is a select rather than a second carry chain.
  cost_t [LANES-1:0][Patterns-1:0] cost_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned pattern = 0; pattern < Patterns; pattern++) begin
        diff_t ideal;
        diff_t above;
        diff_t below;
        ideal = (pattern[2] ? diff_t'(g0_i) : -diff_t'(g0_i)) +
            (pattern[1] ? diff_t'(g1_i) : -diff_t'(g1_i)) +
            (pattern[0] ? diff_t'(g2_i) : -diff_t'(g2_i));
        above = diff_t'(y_i[lane]) - (ideal <<< 4);
        below = (ideal <<< 4) - diff_t'(y_i[lane]);
        cost_q[lane][pattern] <= symbol_cost(above, below);
      end
    end
  end

  // Path sums
  // From state p = {b[-1], b[-2]} over path i = {b[1], b[0]} to state s = {b[3], b[2]}.
  path_sum_t [STATES-1:0][STATES-1:0][STATES-1:0] path_sum;

  always_comb begin
    for (int unsigned source = 0; source < STATES; source++) begin
      for (int unsigned path = 0; path < STATES; path++) begin
        for (int unsigned state = 0; state < STATES; state++) begin
          logic [2:0] pattern0;
          logic [2:0] pattern1;
          logic [2:0] pattern2;
          logic [2:0] pattern3;
          pattern0 = {path[0], source[1], source[0]};
          pattern1 = {path[1], path[0], source[1]};
          pattern2 = {state[0], path[1], path[0]};
          pattern3 = {state[1], state[0], path[1]};
          path_sum[source][path][state] = PathWidth'(cost_q[0][pattern0]) +
              PathWidth'(cost_q[1][pattern1]) + PathWidth'(cost_q[2][pattern2]) +
              PathWidth'(cost_q[3][pattern3]);
        end
      end
    end
  end

  // Pair minima, the lowest path index on a tie, and the branch-cost differences
  // The path sums, their compares and the differences of the minima fit one cycle together.
  logic [STATES-1:0][STATES-1:0][BRANCH_W-1:0] branch;
  logic [STATES-1:0][STATES-1:0][1:0] best_path;

  always_comb begin
    for (int unsigned source = 0; source < STATES; source++) begin
      for (int unsigned state = 0; state < STATES; state++) begin
        logic [ Pairs-1:0] beats;
        logic [STATES-1:0] best;
        for (int unsigned low = 0; low < STATES; low++) begin
          for (int unsigned high = low + 1; high < STATES; high++) begin
            beats[pair_index(low, high)] = path_sum[source][low][state] <=
                path_sum[source][high][state];
          end
        end
        branch[source][state] = '0;
        best_path[source][state] = '0;
        for (int unsigned path = 0; path < STATES; path++) begin
          best[path] = 1'b1;
          for (int unsigned other = 0; other < STATES; other++) begin
            if (other < path) begin
              best[path] &= !beats[pair_index(other, path)];
            end else if (other > path) begin
              best[path] &= beats[pair_index(path, other)];
            end
          end
          branch[source][state] |= best[path] ? path_sum[source][path][state] : '0;
          best_path[source][state] |= best[path] ? 2'(path) : 2'd0;
        end
      end
    end
  end

  logic [STATES-1:0][STATES-1:0][BRANCH_W-1:0] branch_out_q;
  logic [STATES-1:0][STATES-1:0][1:0] path_out_q;
  logic [STATES-1:0][Pairs-1:0][GapWidth-1:0] gap_q;
  logic [STATES-1:0][Pairs-1:0] start_beats_q;

  always_ff @(posedge clk_i) begin
    branch_out_q <= branch;
    path_out_q   <= best_path;
    for (int unsigned state = 0; state < STATES; state++) begin
      for (int unsigned low = 0; low < STATES; low++) begin
        for (int unsigned high = low + 1; high < STATES; high++) begin
          gap_q[state][pair_index(
              low, high
          )] <= GapWidth'(branch[high][state]) - GapWidth'(branch[low][state]) + GapWidth'(1);
          start_beats_q[state][pair_index(low, high)] <= branch[low][state] <= branch[high][state];
        end
      end
    end
  end

  assign branch_o = branch_out_q;
  assign path_o = path_out_q;
  assign gap_o = gap_q;
  assign start_beats_o = start_beats_q;

  // Check the inputs of a group
  `BHR_ASSERT_KNOWN(ValidKnown_A, valid_i)
  `BHR_ASSERT(GroupKnown_A, valid_i |-> !$isunknown({y_i, g0_i, g1_i, g2_i}))

endmodule
