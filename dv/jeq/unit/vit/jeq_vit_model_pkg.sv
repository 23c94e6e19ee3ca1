// Tentative Viterbi reference

package jeq_vit_model_pkg;

  localparam int States = 4;
  localparam int Paths = 4;
  localparam int Lanes = 4;
  localparam int CostCap = 255;
  localparam int Delay = 4;

  // Decisions of one group, as the specification gives them
  typedef struct {
    bit decided;
    bit [Lanes-1:0] bits;
    int ideal[Lanes];
  } vit_result_t;

  // Sector-wide search with exact metrics and whole paths
  // Metrics are unbounded integers compared directly, and each state keeps every bit of its path
  // from b[-2] on, so neither the modulo compare nor the survivor length of the design is
  // assumed.
  class vit_model;
    int g[3];

    function new(int g0, int g1, int g2);
      g = '{g0, g1, g2};
    endfunction

    // Ideal value of b[k], b[k-1], b[k-2]
    function int ideal(bit newest, bit middle, bit oldest);
      return g[0] * (newest ? 1 : -1) + g[1] * (middle ? 1 : -1) + g[2] * (oldest ? 1 : -1);
    endfunction

    function int cost(int y, bit newest, bit middle, bit oldest);
      int difference;
      difference = y - 16 * ideal(newest, middle, oldest);
      if (difference < 0) difference = -difference;
      difference = difference >> 2;
      return difference > CostCap ? CostCap : difference;
    endfunction

    // Decide every group of a sector from its y, four a group
    function void run(int y[], output vit_result_t results[]);
      int groups;
      longint metric[States];
      bit path[States][$];

      groups  = y.size() / Lanes;
      results = new[groups];
      foreach (results[group]) begin
        results[group].decided = 1'b0;
        results[group].bits = '0;
        results[group].ideal = '{default: 0};
      end

      // Start from equal metrics, each state holding b[-2], b[-1]
      for (int state = 0; state < States; state++) begin
        metric[state] = 0;
        path[state]   = {};
        path[state].push_back(state[0]);
        path[state].push_back(state[1]);
      end

      for (int group = 0; group < groups; group++) begin
        longint next_metric[States];
        bit next_path[States][$];
        for (int state = 0; state < States; state++) begin
          longint best;
          int best_source;
          int best_path;
          best = -1;
          best_source = 0;
          best_path = 0;
          for (int source = 0; source < States; source++) begin
            int branch;
            int branch_path;
            branch = -1;
            branch_path = 0;
            for (int route = 0; route < Paths; route++) begin
              bit b[6];
              int total;
              // b[-2], b[-1], b[0], b[1], b[2], b[3]
              b = '{source[0], source[1], route[0], route[1], state[0], state[1]};
              total = 0;
              for (int lane = 0; lane < Lanes; lane++) begin
                total += cost(y[Lanes*group+lane], b[lane+2], b[lane+1], b[lane]);
              end
              if (branch < 0 || total < branch) begin
                branch = total;
                branch_path = route;
              end
            end
            if (best < 0 || metric[source] + branch < best) begin
              best = metric[source] + branch;
              best_source = source;
              best_path = branch_path;
            end
          end
          next_metric[state] = best;
          next_path[state]   = path[best_source];
          next_path[state].push_back(best_path[0]);
          next_path[state].push_back(best_path[1]);
          next_path[state].push_back(state[0]);
          next_path[state].push_back(state[1]);
        end
        metric = next_metric;
        foreach (path[state]) path[state] = next_path[state];

        // Decide the group four back along the path of state 0
        if (group >= Delay) begin
          int decided_group;
          decided_group = group - Delay;
          results[decided_group].decided = 1'b1;
          for (int lane = 0; lane < Lanes; lane++) begin
            int position;
            position = Lanes * decided_group + lane + 2;
            results[decided_group].bits[lane] = path[0][position];
            results[decided_group].ideal[lane] =
                ideal(path[0][position], path[0][position-1], path[0][position-2]);
          end
        end
      end
    endfunction
  endclass

endpackage
