// Equalizer Viterbi survivors

`include "bhr_assert.svh"

module bhr_jeq_vit_surv
  import bhr_jeq_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic step_i,
    input logic start_i,
    input logic [STATES-1:0][STATES-1:0] winner_i,
    input logic [STATES-1:0][STATES-1:0][1:0] path_i,

    output logic [SURV_W-1:0] survivor_o
);

  localparam int unsigned KeepWidth = SURV_W - LANES;

  typedef logic [STATES-1:0][SURV_W-1:0] survivor_vec_t;

  survivor_vec_t survivor_q;
  survivor_vec_t survivor_d;

  // Extend the survivor of each winning source by the group's four bits
  // The survivor of state s ends b[4g], b[4g+1], b[4g+2], b[4g+3], with b[4g] and b[4g+1] from the
  // winning path and b[4g+2], b[4g+3] from s. A sector starts from survivors that hold only
  // their own state, b[-2] in bit 1 and b[-1] in bit 0.
  always_comb begin
    for (int unsigned state = 0; state < STATES; state++) begin
      logic [KeepWidth-1:0] kept;
      logic [1:0] path;
      kept = '0;
      path = '0;
      for (int unsigned source = 0; source < STATES; source++) begin
        logic [KeepWidth-1:0] source_kept;
        source_kept = start_i ? KeepWidth'({source[0], source[1]}) :
            survivor_q[source][KeepWidth-1:0];
        kept |= winner_i[state][source] ? source_kept : '0;
        path |= winner_i[state][source] ? path_i[source][state] : 2'd0;
      end
      survivor_d[state] = {kept, path[0], path[1], state[0], state[1]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      survivor_q <= '0;
    end else if (step_i) begin
      survivor_q <= survivor_d;
    end
  end

  // Decide from state 0
  assign survivor_o = survivor_q[0];

  `BHR_ASSERT_KNOWN(StepKnown_A, step_i)
  `BHR_ASSERT(WinnerKnown_A, step_i |-> !$isunknown(winner_i))

endmodule
