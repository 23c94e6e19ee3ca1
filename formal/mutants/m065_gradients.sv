// LMS gradients fed with two related error streams

module m065_gradients
  import bhr_jeq_pkg::*;
  import m065_relations::*;
(
    input logic clk_i,
    input logic rst_ni,

    input jeq_hdr_t hdr_i,
    input jeq_u_lanes_t [READERS-1:0] u_i,
    input jeq_lms_err_t orig_i,
    input jeq_lms_err_t mutant_i,
    input jeq_cfg_t cfg_i,
    input logic step_take_i
);

  localparam int unsigned StepWidth = TAP_W + 3;

  typedef struct packed {
    logic [SLOT_W-1:0] cfg_slot;
    logic step_valid;
    logic [SLOT_W-1:0] step_slot;
    logic [GROUP_W-1:0] step_due;
    logic signed [TAPS_TOTAL-1:0][StepWidth-1:0] step;
  } ports_t;

  ports_t orig;
  ports_t mutant;

  bhr_jeq_lms_grad u_orig (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .hdr_i       (hdr_i),
      .u_i         (u_i),
      .err_i       (orig_i),
      .cfg_slot_o  (orig.cfg_slot),
      .cfg_i       (cfg_i),
      .step_valid_o(orig.step_valid),
      .step_slot_o (orig.step_slot),
      .step_due_o  (orig.step_due),
      .step_o      (orig.step),
      .step_take_i (step_take_i)
  );

  bhr_jeq_lms_grad u_mutant (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .hdr_i       (hdr_i),
      .u_i         (u_i),
      .err_i       (mutant_i),
      .cfg_slot_o  (mutant.cfg_slot),
      .cfg_i       (cfg_i),
      .step_valid_o(mutant.step_valid),
      .step_slot_o (mutant.step_slot),
      .step_due_o  (mutant.step_due),
      .step_o      (mutant.step),
      .step_take_i (step_take_i)
  );

  // Gradients of both units, which the script cuts out
  logic grads_equal;

  assign grads_equal = u_orig.grad_3_q == u_mutant.grad_3_q;

  logic state_equal;

  always_comb begin
    state_equal = u_orig.ended_q == u_mutant.ended_q &&
        u_orig.write_ptr_q == u_mutant.write_ptr_q && u_orig.read_ptr_q == u_mutant.read_ptr_q &&
        u_orig.count_q == u_mutant.count_q && u_orig.valid_q == u_mutant.valid_q &&
        u_orig.control_1_q == u_mutant.control_1_q && u_orig.err_1_q == u_mutant.err_1_q &&
        u_orig.bank_1_q == u_mutant.bank_1_q && u_orig.first_1_q == u_mutant.first_1_q &&
        u_orig.control_2_q == u_mutant.control_2_q && u_orig.err_2_q == u_mutant.err_2_q &&
        u_orig.span_2_q == u_mutant.span_2_q && u_orig.control_3_q == u_mutant.control_3_q &&
        u_orig.control_4_q == u_mutant.control_4_q && u_orig.step_4_q == u_mutant.step_4_q;
    for (int entry = 0; entry < 16; entry++) begin
      state_equal &= u_orig.queue_q[entry] == u_mutant.queue_q[entry];
    end
    for (int row = 0; row < 8; row++) begin
      state_equal &=
          u_orig.g_bank[0].u_ring.g_registers.mem_q[row] ==
          u_mutant.g_bank[0].u_ring.g_registers.mem_q[row] &&
          u_orig.g_bank[1].u_ring.g_registers.mem_q[row] ==
          u_mutant.g_bank[1].u_ring.g_registers.mem_q[row] &&
          u_orig.g_bank[2].u_ring.g_registers.mem_q[row] ==
          u_mutant.g_bank[2].u_ring.g_registers.mem_q[row] &&
          u_orig.g_bank[3].u_ring.g_registers.mem_q[row] ==
          u_mutant.g_bank[3].u_ring.g_registers.mem_q[row];
    end
    state_equal &=
        u_orig.g_bank[0].u_ring.g_registers.rdata_q ==
        u_mutant.g_bank[0].u_ring.g_registers.rdata_q &&
        u_orig.g_bank[1].u_ring.g_registers.rdata_q ==
        u_mutant.g_bank[1].u_ring.g_registers.rdata_q &&
        u_orig.g_bank[2].u_ring.g_registers.rdata_q ==
        u_mutant.g_bank[2].u_ring.g_registers.rdata_q &&
        u_orig.g_bank[3].u_ring.g_registers.rdata_q ==
        u_mutant.g_bank[3].u_ring.g_registers.rdata_q;
  end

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

    // The two sync units give error records that differ only in the errors of records that
    // are not valid (task sync).
    assume (error_alike(orig_i, mutant_i));

    // The gradient registers are cut out of both units and taken as equal. Both units form
    // them with the same multipliers from error and history registers that are asserted equal
    // below, and a solver cannot match two multipliers whose operands are equal only in value.
    assume (grads_equal);

    if (!first_q) begin
      assert (state_equal);
      assert (orig == mutant);
    end
  end

endmodule
