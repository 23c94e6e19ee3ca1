// Framing beside its m064 mutant

module m064_frame_check
  import bhr_jeq_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input jeq_decision_t              decision_i,
    input jeq_cfg_t                   cfg_i,
    input logic                       take_i,
    input logic          [SLOT_W-1:0] take_slot_i,
    input logic                       m_axis_tready_i
);

  // Ports of one framing unit
  typedef struct packed {
    logic [SLOT_W-1:0] cfg_slot;
    logic slot_free;
    logic [SLOT_W-1:0] slot_next;
    logic mark_valid;
    logic [SLOT_W-1:0] mark_slot;
    logic [GROUP_W-1:0] mark_group;
    jeq_lms_err_t lms_err;
    logic report_valid;
    jeq_report_t report;
    logic tvalid;
    logic [M_TDATA_W-1:0] tdata;
    logic [LANES-1:0] tkeep;
    logic [M_TUSER_W-1:0] tuser;
    logic tlast;
  } frame_ports_t;

  frame_ports_t orig;
  frame_ports_t mutant;

  // Same inputs to both
  bhr_jeq_frame u_orig (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .decision_i     (decision_i),
      .cfg_slot_o     (orig.cfg_slot),
      .cfg_i          (cfg_i),
      .take_i         (take_i),
      .take_slot_i    (take_slot_i),
      .slot_free_o    (orig.slot_free),
      .slot_next_o    (orig.slot_next),
      .mark_valid_o   (orig.mark_valid),
      .mark_slot_o    (orig.mark_slot),
      .mark_group_o   (orig.mark_group),
      .lms_err_o      (orig.lms_err),
      .report_valid_o (orig.report_valid),
      .report_o       (orig.report),
      .m_axis_tvalid_o(orig.tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (orig.tdata),
      .m_axis_tkeep_o (orig.tkeep),
      .m_axis_tuser_o (orig.tuser),
      .m_axis_tlast_o (orig.tlast)
  );

  bhr_jeq_frame_mutant u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .decision_i     (decision_i),
      .cfg_slot_o     (mutant.cfg_slot),
      .cfg_i          (cfg_i),
      .take_i         (take_i),
      .take_slot_i    (take_slot_i),
      .slot_free_o    (mutant.slot_free),
      .slot_next_o    (mutant.slot_next),
      .mark_valid_o   (mutant.mark_valid),
      .mark_slot_o    (mutant.mark_slot),
      .mark_group_o   (mutant.mark_group),
      .lms_err_o      (mutant.lms_err),
      .report_valid_o (mutant.report_valid),
      .report_o       (mutant.report),
      .m_axis_tvalid_o(mutant.tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (mutant.tdata),
      .m_axis_tkeep_o (mutant.tkeep),
      .m_axis_tuser_o (mutant.tuser),
      .m_axis_tlast_o (mutant.tlast)
  );

  // Compare every register of the two units
  // Each register is compared, so that one step of induction closes the proof.
  localparam int unsigned SseStages = 6;

  logic [2:0] sync_same;
  logic [3:0] out_same;
  logic [1:0] queue_same;
  logic [2:0] sse_same;
  logic slots_same;
  logic state_same;
  logic close_slot_same;

  assign sync_same[0] = {u_orig.u_sync.ranged_q, u_orig.u_sync.history_q,
                         u_orig.u_sync.matched_q} == {u_mutant.u_sync.ranged_q,
                                                      u_mutant.u_sync.history_q,
                                                      u_mutant.u_sync.matched_q};
  assign sync_same[1] = {u_orig.u_sync.state_q, u_orig.u_sync.remaining_q,
                         u_orig.u_sync.sync_pos_q, u_orig.u_sync.closed_q, u_orig.u_sync.open_q} ==
      {u_mutant.u_sync.state_q, u_mutant.u_sync.remaining_q, u_mutant.u_sync.sync_pos_q,
       u_mutant.u_sync.closed_q, u_mutant.u_sync.open_q};
  assign sync_same[2] = {u_orig.u_sync.rec_q, u_orig.u_sync.lms_err_q, u_orig.u_sync.mark_valid_o,
                         u_orig.u_sync.mark_slot_o, u_orig.u_sync.mark_group_o} ==
      {u_mutant.u_sync.rec_q, u_mutant.u_sync.lms_err_q, u_mutant.u_sync.mark_valid_o,
       u_mutant.u_sync.mark_slot_o, u_mutant.u_sync.mark_group_o};

  assign out_same[0] = {u_orig.u_out.held_q, u_orig.u_out.held_count_q, u_orig.u_out.pending_q,
                        u_orig.u_out.pending_valid_q, u_orig.u_out.overflow_q} ==
      {u_mutant.u_out.held_q, u_mutant.u_out.held_count_q, u_mutant.u_out.pending_q,
       u_mutant.u_out.pending_valid_q, u_mutant.u_out.overflow_q};
  assign out_same[1] = {u_orig.u_out.out_valid_q, u_orig.u_out.out_last_q,
                        u_orig.u_out.out_data_q, u_orig.u_out.out_keep_q,
                        u_orig.u_out.out_user_q} == {u_mutant.u_out.out_valid_q,
                                                     u_mutant.u_out.out_last_q,
                                                     u_mutant.u_out.out_data_q,
                                                     u_mutant.u_out.out_keep_q,
                                                     u_mutant.u_out.out_user_q};
  assign out_same[2] = u_orig.u_out.rec_o == u_mutant.u_out.rec_o;
  assign out_same[3] = {u_orig.u_out.u_data_fifo.write_ptr_q, u_orig.u_out.u_data_fifo.read_ptr_q,
                        u_orig.u_out.u_data_fifo.count_q, u_orig.u_out.u_close_fifo.write_ptr_q,
                        u_orig.u_out.u_close_fifo.read_ptr_q, u_orig.u_out.u_close_fifo.count_q} ==
      {u_mutant.u_out.u_data_fifo.write_ptr_q, u_mutant.u_out.u_data_fifo.read_ptr_q,
       u_mutant.u_out.u_data_fifo.count_q, u_mutant.u_out.u_close_fifo.write_ptr_q,
       u_mutant.u_out.u_close_fifo.read_ptr_q, u_mutant.u_out.u_close_fifo.count_q};

  always_comb begin
    queue_same = '1;
    for (int entry = 0; entry < OUT_FIFO_DEPTH; entry++) begin
      if (u_orig.u_out.u_data_fifo.mem_q[entry] != u_mutant.u_out.u_data_fifo.mem_q[entry]) begin
        queue_same[0] = 1'b0;
      end
    end
    for (int entry = 0; entry < SLOTS; entry++) begin
      if (u_orig.u_out.u_close_fifo.mem_q[entry] != u_mutant.u_out.u_close_fifo.mem_q[entry]) begin
        queue_same[1] = 1'b0;
      end
    end
  end

  always_comb begin
    sse_same[0] = 1'b1;
    for (int stage = 0; stage < SseStages; stage++) begin
      if (u_orig.u_sse.carry_q[stage] != u_mutant.u_sse.carry_q[stage]) begin
        sse_same[0] = 1'b0;
      end
    end
  end

  assign sse_same[1] = {u_orig.u_sse.high_high_q, u_orig.u_sse.high_low_q, u_orig.u_sse.low_low_q,
                        u_orig.u_sse.square_q, u_orig.u_sse.pair_q, u_orig.u_sse.group_sum_q} ==
      {u_mutant.u_sse.high_high_q, u_mutant.u_sse.high_low_q, u_mutant.u_sse.low_low_q,
       u_mutant.u_sse.square_q, u_mutant.u_sse.pair_q, u_mutant.u_sse.group_sum_q};
  assign sse_same[2] = {u_orig.u_sse.low_q, u_orig.u_sse.low_part_q, u_orig.u_sse.low_carry_q,
                        u_orig.u_sse.high_addend_q, u_orig.u_sse.high_q, u_orig.u_sse.saturated_q,
                        u_orig.u_sse.report_valid_q, u_orig.u_sse.report_slot_q,
                        u_orig.u_sse.report_q} == {u_mutant.u_sse.low_q,
                                                   u_mutant.u_sse.low_part_q,
                                                   u_mutant.u_sse.low_carry_q,
                                                   u_mutant.u_sse.high_addend_q,
                                                   u_mutant.u_sse.high_q,
                                                   u_mutant.u_sse.saturated_q,
                                                   u_mutant.u_sse.report_valid_q,
                                                   u_mutant.u_sse.report_slot_q,
                                                   u_mutant.u_sse.report_q};

  assign slots_same = {u_orig.held_q, u_orig.next_q, u_orig.oldest_q, u_orig.taken_q,
                       u_orig.reported_q} == {u_mutant.held_q, u_mutant.next_q, u_mutant.oldest_q,
                                              u_mutant.taken_q, u_mutant.reported_q};

  assign state_same = &{sync_same, out_same, queue_same, sse_same, slots_same};

  // The fault sits in out_slot_q, which is free while the output holds no closing beat
  assign close_slot_same = u_orig.u_out.out_slot_q == u_mutant.u_out.out_slot_q;

  // Start both in one power-up state, in reset
  // Equivalence asks, for each power-up state of the mutant, for one of the unchanged unit that
  // acts alike, and the same state is taken. The reset of the first cycle stands for the reset
  // that the equivalence checker applies, and rst_ni is free from then on.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (state_same && close_slot_same);
      assume (!rst_ni);
    end
  end

  // Check the ports and the register relation
  // The data queue's pointers stay below its depth, so that its head is never read past the end.
  always_comb begin
    assert (orig == mutant);
    assert (state_same);
    assert (!u_orig.u_out.out_last_q || close_slot_same);
    assert (u_orig.u_out.u_data_fifo.read_ptr_q < OUT_FIFO_DEPTH &&
            u_orig.u_out.u_data_fifo.write_ptr_q < OUT_FIFO_DEPTH);
  end

endmodule
