// Sync search on two related decision streams

module m065_sync
  import bhr_jeq_pkg::*;
  import bhr_jeq_frame_pkg::*;
  import m065_relations::*;
(
    input logic clk_i,
    input logic rst_ni,

    input jeq_decision_t orig_i,
    input jeq_decision_t mutant_i,
    input jeq_cfg_t cfg_i
);

  logic [SLOT_W-1:0] orig_slot;
  logic [SLOT_W-1:0] mutant_slot;
  logic orig_mark_valid;
  logic mutant_mark_valid;
  logic [SLOT_W-1:0] orig_mark_slot;
  logic [SLOT_W-1:0] mutant_mark_slot;
  logic [GROUP_W-1:0] orig_mark_group;
  logic [GROUP_W-1:0] mutant_mark_group;
  jeq_lms_err_t orig_err;
  jeq_lms_err_t mutant_err;
  frame_rec_t orig_rec;
  frame_rec_t mutant_rec;

  bhr_jeq_frame_sync u_orig (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .decision_i  (orig_i),
      .cfg_slot_o  (orig_slot),
      .cfg_i       (cfg_i),
      .mark_valid_o(orig_mark_valid),
      .mark_slot_o (orig_mark_slot),
      .mark_group_o(orig_mark_group),
      .lms_err_o   (orig_err),
      .rec_o       (orig_rec)
  );

  bhr_jeq_frame_sync u_mutant (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .decision_i  (mutant_i),
      .cfg_slot_o  (mutant_slot),
      .cfg_i       (cfg_i),
      .mark_valid_o(mutant_mark_valid),
      .mark_slot_o (mutant_mark_slot),
      .mark_group_o(mutant_mark_group),
      .lms_err_o   (mutant_err),
      .rec_o       (mutant_rec)
  );

  // Relate the pipeline registers of the two units
  logic ranged_alike;
  logic matched_alike;
  logic control_equal;

  always_comb begin
    ranged_alike = u_orig.ranged_q.hdr == u_mutant.ranged_q.hdr &&
        u_orig.ranged_q.decided == u_mutant.ranged_q.decided &&
        u_orig.ranged_q.tag == u_mutant.ranged_q.tag &&
        u_orig.ranged_q.first_end == u_mutant.ranged_q.first_end &&
        u_orig.ranged_q.last_end == u_mutant.ranged_q.last_end &&
        u_orig.ranged_q.pattern == u_mutant.ranged_q.pattern &&
        u_orig.ranged_q.len_mask == u_mutant.ranged_q.len_mask &&
        u_orig.ranged_q.tol == u_mutant.ranged_q.tol &&
        u_orig.ranged_q.data_len == u_mutant.ranged_q.data_len &&
        (!u_orig.ranged_q.decided || u_orig.ranged_q.bits == u_mutant.ranged_q.bits &&
         u_orig.ranged_q.err == u_mutant.ranged_q.err) &&
        (u_orig.ranged_q.hdr.last || u_orig.ranged_q.out == u_mutant.ranged_q.out) &&
        (!u_orig.ranged_q.hdr.last || u_orig.ranged_q.end_state == u_mutant.ranged_q.end_state);
    matched_alike = u_orig.matched_q.hdr == u_mutant.matched_q.hdr &&
        u_orig.matched_q.decided == u_mutant.matched_q.decided &&
        u_orig.matched_q.tag == u_mutant.matched_q.tag &&
        u_orig.matched_q.match == u_mutant.matched_q.match &&
        u_orig.matched_q.range_done == u_mutant.matched_q.range_done &&
        u_orig.matched_q.data_len == u_mutant.matched_q.data_len &&
        (!u_orig.matched_q.decided || u_orig.matched_q.err == u_mutant.matched_q.err) &&
        (u_orig.matched_q.hdr.last || u_orig.matched_q.out == u_mutant.matched_q.out) &&
        (!u_orig.matched_q.hdr.last ||
         u_orig.matched_q.end_state == u_mutant.matched_q.end_state);
    control_equal = u_orig.history_q == u_mutant.history_q &&
        u_orig.state_q == u_mutant.state_q && u_orig.remaining_q == u_mutant.remaining_q &&
        u_orig.sync_pos_q == u_mutant.sync_pos_q && u_orig.closed_q == u_mutant.closed_q &&
        u_orig.open_q == u_mutant.open_q;
  end

  // Compare the outputs
  logic outputs_alike;

  always_comb begin
    outputs_alike = orig_slot == mutant_slot && orig_mark_valid == mutant_mark_valid &&
        orig_mark_slot == mutant_mark_slot && orig_mark_group == mutant_mark_group;
    outputs_alike &= error_alike(orig_err, mutant_err);
    outputs_alike &= record_alike(orig_rec, mutant_rec);
  end

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    // Start in reset, which clears every register of the unit
    if (first_q) assume (!rst_ni);

    // The two Viterbi units give records that differ only in the fields they leave unset
    // (task vit).
    assume (decision_alike(orig_i, mutant_i));

    if (!first_q) begin
      assert (ranged_alike);
      assert (matched_alike);
      assert (control_equal);
      assert (outputs_alike);
    end
  end

endmodule
