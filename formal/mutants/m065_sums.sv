// Squared error sums of two related framing streams

module m065_sums
  import bhr_jeq_pkg::*;
  import bhr_jeq_frame_pkg::*;
  import m065_relations::*;
(
    input logic clk_i,
    input logic rst_ni,

    input frame_rec_t orig_i,
    input frame_rec_t mutant_i
);

  logic orig_valid;
  logic mutant_valid;
  logic [SLOT_W-1:0] orig_slot;
  logic [SLOT_W-1:0] mutant_slot;
  jeq_report_t orig_report;
  jeq_report_t mutant_report;

  bhr_jeq_frame_sse u_orig (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rec_i         (orig_i),
      .report_valid_o(orig_valid),
      .report_slot_o (orig_slot),
      .report_o      (orig_report)
  );

  bhr_jeq_frame_sse u_mutant (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rec_i         (mutant_i),
      .report_valid_o(mutant_valid),
      .report_slot_o (mutant_slot),
      .report_o      (mutant_report)
  );

  // Partial products of both units
  logic products_equal;

  assign products_equal = u_orig.high_high_q == u_mutant.high_high_q &&
      u_orig.high_low_q == u_mutant.high_low_q && u_orig.low_low_q == u_mutant.low_low_q;

  // Relate the stages of the two units
  logic carry_alike;
  logic sums_equal;

  always_comb begin
    carry_alike = 1'b1;
    for (int stage = 0; stage < 6; stage++) begin
      carry_alike &= u_orig.carry_q[stage].valid == u_mutant.carry_q[stage].valid &&
          u_orig.carry_q[stage].last == u_mutant.carry_q[stage].last &&
          u_orig.carry_q[stage].first == u_mutant.carry_q[stage].first &&
          u_orig.carry_q[stage].slot == u_mutant.carry_q[stage].slot &&
          report_alike(u_orig.carry_q[stage].last, u_orig.carry_q[stage].report,
                       u_mutant.carry_q[stage].report);
    end
    sums_equal = u_orig.square_q == u_mutant.square_q && u_orig.pair_q == u_mutant.pair_q &&
        u_orig.group_sum_q == u_mutant.group_sum_q && u_orig.low_q == u_mutant.low_q &&
        u_orig.low_part_q == u_mutant.low_part_q && u_orig.low_carry_q == u_mutant.low_carry_q &&
        u_orig.high_addend_q == u_mutant.high_addend_q && u_orig.high_q == u_mutant.high_q &&
        u_orig.saturated_q == u_mutant.saturated_q &&
        u_orig.report_valid_q == u_mutant.report_valid_q &&
        u_orig.report_slot_q == u_mutant.report_slot_q &&
        report_alike(u_orig.report_valid_q, u_orig.report_q, u_mutant.report_q);
  end

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    // Start both units from one state, held in reset
    if (first_q) begin
      assume (!rst_ni);
      assume (carry_alike && sums_equal && products_equal);
    end

    // The two output units pass on records that differ only in fields no later stage reads
    // (task output).
    assume (record_alike(orig_i, mutant_i));

    // Both units form the partial products with the same multipliers from magnitudes that are
    // asserted equal in every cycle below. A solver cannot match two multipliers whose operands
    // are equal only in value, so the products are assumed equal.
    assume (products_equal);

    if (!first_q) begin
      assert (u_orig.magnitude == u_mutant.magnitude);
      assert (carry_alike);
      assert (sums_equal);
      assert (orig_valid == mutant_valid && orig_slot == mutant_slot);
      assert (report_alike(orig_valid, orig_report, mutant_report));
    end
  end

endmodule
