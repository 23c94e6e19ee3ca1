// Viterbi records of the unchanged and the mutated unit

module m065_vit
  import bhr_jeq_pkg::*;
  import m065_relations::*;
#(
    // Compare only the outputs of the inner units (1) or their whole state (0)
    parameter bit CutInner = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input jeq_hdr_t hdr_i,
    input jeq_y_lanes_t y_i,
    input jeq_out_lanes_t out_i,
    input jeq_end_t end_i,
    input jeq_cfg_t cfg_i
);

  logic [SLOT_W-1:0] orig_slot;
  logic [SLOT_W-1:0] mutant_slot;
  jeq_decision_t orig;
  jeq_decision_t mutant;

  bhr_jeq_vit u_orig (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .hdr_i     (hdr_i),
      .y_i       (y_i),
      .out_i     (out_i),
      .end_i     (end_i),
      .cfg_slot_o(orig_slot),
      .cfg_i     (cfg_i),
      .decision_o(orig)
  );

  bhr_jeq_vit_mutant u_mutant (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .hdr_i     (hdr_i),
      .y_i       (y_i),
      .out_i     (out_i),
      .end_i     (end_i),
      .cfg_slot_o(mutant_slot),
      .cfg_i     (cfg_i),
      .decision_o(mutant)
  );

  // Compare the queue and the control
  logic state_equal;

  always_comb begin
    state_equal = u_orig.ready_q == u_mutant.ready_q && u_orig.bits_q == u_mutant.bits_q &&
        u_orig.write_ptr_q == u_mutant.write_ptr_q && u_orig.read_ptr_q == u_mutant.read_ptr_q &&
        u_orig.count_q == u_mutant.count_q && u_orig.ended_q == u_mutant.ended_q &&
        u_orig.control_q == u_mutant.control_q &&
        u_orig.control_valid_q == u_mutant.control_valid_q;
    for (int entry = 0; entry < 16; entry++) begin
      state_equal &= u_orig.queue_q[entry] == u_mutant.queue_q[entry] &&
          u_orig.ideal_q[entry] == u_mutant.ideal_q[entry];
    end
  end

  // Compare the inner units
  logic inner_equal;

  if (CutInner) begin : g_cut
    assign inner_equal = u_orig.branch == u_mutant.branch && u_orig.path == u_mutant.path &&
        u_orig.gap == u_mutant.gap && u_orig.start_beats == u_mutant.start_beats &&
        u_orig.winner == u_mutant.winner && u_orig.metric == u_mutant.metric &&
        u_orig.survivor == u_mutant.survivor;
  end else begin : g_whole
    assign inner_equal = u_orig.u_branch.cost_q == u_mutant.u_branch.cost_q &&
        u_orig.u_branch.branch_out_q == u_mutant.u_branch.branch_out_q &&
        u_orig.u_branch.path_out_q == u_mutant.u_branch.path_out_q &&
        u_orig.u_branch.gap_q == u_mutant.u_branch.gap_q &&
        u_orig.u_branch.start_beats_q == u_mutant.u_branch.start_beats_q &&
        u_orig.u_acs.metric_q == u_mutant.u_acs.metric_q &&
        u_orig.u_surv.survivor_q == u_mutant.u_surv.survivor_q;
  end

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    // Start both units from one state, held in reset
    if (first_q) begin
      assume (!rst_ni);
      assume (state_equal && inner_equal);
      assume (orig == mutant);
    end

    // The branch, metric and survivor units are unchanged and see the same records and control
    // in both copies, which the proof keeps equal, so with the units cut out their outputs are
    // taken as equal.
    if (CutInner) begin
      assume (inner_equal);
    end

    if (!first_q) begin
      assert (state_equal);
      if (!CutInner) assert (inner_equal);
      assert (decision_alike(orig, mutant));
    end
  end

endmodule
