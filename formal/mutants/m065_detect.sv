// Phase detectors on two related decision streams

module m065_detect
  import bhr_jeq_pkg::*;
  import m065_relations::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic active_i,
    input logic clear_i,
    input logic [SLOT_W-1:0] slot_i,
    input logic [GROUP_W-1:0] acq_end_i,
    input jeq_ideal_t [3:0] table_i,
    input jeq_hdr_t fir_hdr_i,
    input jeq_y_lanes_t fir_y_i,
    input jeq_decision_t orig_i,
    input jeq_decision_t mutant_i,
    input logic read_i,
    input logic [4:0] read_key_i
);

  logic signed [PD_W-1:0] orig_error;
  logic signed [PD_W-1:0] mutant_error;
  logic orig_ready;
  logic mutant_ready;

  bhr_jeq_pd #(
      .QueueDepth(32)
  ) u_orig (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .active_i    (active_i),
      .clear_i     (clear_i),
      .slot_i      (slot_i),
      .acq_end_i   (acq_end_i),
      .table_i     (table_i),
      .fir_hdr_i   (fir_hdr_i),
      .fir_y_i     (fir_y_i),
      .dec_i       (orig_i),
      .read_i      (read_i),
      .read_key_i  (read_key_i),
      .read_error_o(orig_error),
      .read_ready_o(orig_ready)
  );

  bhr_jeq_pd #(
      .QueueDepth(32)
  ) u_mutant (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .active_i    (active_i),
      .clear_i     (clear_i),
      .slot_i      (slot_i),
      .acq_end_i   (acq_end_i),
      .table_i     (table_i),
      .fir_hdr_i   (fir_hdr_i),
      .fir_y_i     (fir_y_i),
      .dec_i       (mutant_i),
      .read_i      (read_i),
      .read_key_i  (read_key_i),
      .read_error_o(mutant_error),
      .read_ready_o(mutant_ready)
  );

  // Record taken by the detectors, and the state of both units
  logic taken;
  logic state_equal;
  logic products_equal;

  assign taken = active_i && orig_i.hdr.valid && !orig_i.hdr.last && orig_i.hdr.slot == slot_i;

  assign state_equal = u_orig.fir_prev_q == u_mutant.fir_prev_q &&
      u_orig.dec_prev_y_q == u_mutant.dec_prev_y_q &&
      u_orig.dec_prev_ideal_q == u_mutant.dec_prev_ideal_q &&
      u_orig.product_valid_q == u_mutant.product_valid_q &&
      u_orig.product_group_q == u_mutant.product_group_q &&
      u_orig.product_slot_q == u_mutant.product_slot_q &&
      u_orig.errors_q == u_mutant.errors_q && u_orig.ready_q == u_mutant.ready_q;

  assign products_equal = u_orig.early_q == u_mutant.early_q && u_orig.late_q == u_mutant.late_q;

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    // Start both units from one state, held in reset
    if (first_q) begin
      assume (!rst_ni);
      assume (state_equal);
    end

    // The two Viterbi units give records that differ only in the fields they leave unset
    // (task vit), and every record that the detectors take is decided (task taken).
    assume (decision_alike(orig_i, mutant_i));
    assume (!taken || orig_i.decided);

    // Both units load the product registers through the same multipliers, from operands that
    // are asserted equal in every loading cycle below. A solver cannot match two multipliers
    // whose operands are equal only in value, so the products are assumed equal.
    assume (products_equal);

    if (!first_q) begin
      assert (state_equal);
      assert (u_orig.acq_group == u_mutant.acq_group && u_orig.trk_group == u_mutant.trk_group);
      assert (!(u_orig.acq_group || u_orig.trk_group) ||
              u_orig.y_seq == u_mutant.y_seq && u_orig.d_seq == u_mutant.d_seq);
      assert (orig_error == mutant_error && orig_ready == mutant_ready);
    end
  end

endmodule
