// Output beats from two related framing streams

module m065_output
  import bhr_jeq_pkg::*;
  import bhr_jeq_frame_pkg::*;
  import m065_relations::*;
(
    input logic clk_i,
    input logic rst_ni,

    input frame_rec_t orig_i,
    input frame_rec_t mutant_i,
    input logic m_axis_tready_i
);

  logic orig_valid;
  logic mutant_valid;
  logic [M_TDATA_W-1:0] orig_data;
  logic [M_TDATA_W-1:0] mutant_data;
  logic [LANES-1:0] orig_keep;
  logic [LANES-1:0] mutant_keep;
  logic [M_TUSER_W-1:0] orig_user;
  logic [M_TUSER_W-1:0] mutant_user;
  logic orig_last;
  logic mutant_last;
  logic orig_taken;
  logic mutant_taken;
  logic [SLOT_W-1:0] orig_slot;
  logic [SLOT_W-1:0] mutant_slot;
  frame_rec_t orig_rec;
  frame_rec_t mutant_rec;

  bhr_jeq_frame_out u_orig (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rec_i          (orig_i),
      .m_axis_tvalid_o(orig_valid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (orig_data),
      .m_axis_tkeep_o (orig_keep),
      .m_axis_tuser_o (orig_user),
      .m_axis_tlast_o (orig_last),
      .close_taken_o  (orig_taken),
      .close_slot_o   (orig_slot),
      .rec_o          (orig_rec)
  );

  bhr_jeq_frame_out u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rec_i          (mutant_i),
      .m_axis_tvalid_o(mutant_valid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (mutant_data),
      .m_axis_tkeep_o (mutant_keep),
      .m_axis_tuser_o (mutant_user),
      .m_axis_tlast_o (mutant_last),
      .close_taken_o  (mutant_taken),
      .close_slot_o   (mutant_slot),
      .rec_o          (mutant_rec)
  );

  // Compare the assembly state and both queues
  logic state_equal;

  always_comb begin
    state_equal = u_orig.held_q == u_mutant.held_q &&
        u_orig.held_count_q == u_mutant.held_count_q &&
        u_orig.pending_q == u_mutant.pending_q &&
        u_orig.pending_valid_q == u_mutant.pending_valid_q &&
        u_orig.overflow_q == u_mutant.overflow_q &&
        u_orig.out_valid_q == u_mutant.out_valid_q && u_orig.out_last_q == u_mutant.out_last_q &&
        u_orig.out_slot_q == u_mutant.out_slot_q && u_orig.out_data_q == u_mutant.out_data_q &&
        u_orig.out_keep_q == u_mutant.out_keep_q && u_orig.out_user_q == u_mutant.out_user_q &&
        u_orig.u_data_fifo.write_ptr_q == u_mutant.u_data_fifo.write_ptr_q &&
        u_orig.u_data_fifo.read_ptr_q == u_mutant.u_data_fifo.read_ptr_q &&
        u_orig.u_data_fifo.count_q == u_mutant.u_data_fifo.count_q &&
        u_orig.u_close_fifo.write_ptr_q == u_mutant.u_close_fifo.write_ptr_q &&
        u_orig.u_close_fifo.read_ptr_q == u_mutant.u_close_fifo.read_ptr_q &&
        u_orig.u_close_fifo.count_q == u_mutant.u_close_fifo.count_q;
    for (int entry = 0; entry < OUT_FIFO_DEPTH; entry++) begin
      state_equal &= u_orig.u_data_fifo.mem_q[entry] == u_mutant.u_data_fifo.mem_q[entry];
    end
    for (int entry = 0; entry < SLOTS; entry++) begin
      state_equal &= u_orig.u_close_fifo.mem_q[entry] == u_mutant.u_close_fifo.mem_q[entry];
    end
  end

  // Keep the pointers inside the queues, where every read is defined
  logic pointers_held;

  assign pointers_held = int'(u_orig.u_data_fifo.write_ptr_q) < OUT_FIFO_DEPTH &&
      int'(u_orig.u_data_fifo.read_ptr_q) < OUT_FIFO_DEPTH;

  // Compare the outputs
  logic outputs_alike;

  always_comb begin
    outputs_alike = orig_valid == mutant_valid && orig_data == mutant_data &&
        orig_keep == mutant_keep && orig_user == mutant_user && orig_last == mutant_last &&
        orig_taken == mutant_taken && orig_slot == mutant_slot;
    outputs_alike &= record_alike(orig_rec, mutant_rec);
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

    // The two sync units give records that differ only in fields no later stage reads
    // (task sync).
    assume (record_alike(orig_i, mutant_i));

    if (!first_q) begin
      assert (state_equal);
      assert (pointers_held);
      assert (outputs_alike);
    end
  end

endmodule
