// Mutant m009 equivalence harness

module m009_check
  import bhr_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic               s_valid_i,
    input bhr_in_data_t       s_data_i,
    input bhr_in_user_t       s_user_i,
    input logic               s_last_i,
    input logic               hold_i,
    input logic               clip_erase_i,
    input logic         [1:0] buf_release_i
);

  // Outputs of the unchanged and the mutated pair
  logic s_ready[2];
  logic snap_load[2];
  logic snap_parity[2];
  bhr_in_ev_t ev[2];
  logic wr_en[2];
  logic [STORE_ADDR_W-1:0] wr_addr[2];
  logic [STORE_WORD_W-1:0] wr_data[2];
  logic slot_start[2][2];
  bhr_slot_t slot[2][2];
  logic [NSTREAM-1:0] job_valid[2][2];
  logic [NSTREAM-1:0] job_context[2][2];
  logic [NSTREAM-1:0][RING_POS_W-1:0] job_entry[2][2];
  logic [NSTREAM-1:0][WIN_LEN_W-1:0] job_len[2][2];

  m009_pair u_unchanged (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .s_valid_i    (s_valid_i),
      .s_ready_o    (s_ready[0]),
      .s_data_i     (s_data_i),
      .s_user_i     (s_user_i),
      .s_last_i     (s_last_i),
      .hold_i       (hold_i),
      .clip_erase_i (clip_erase_i),
      .snap_load_o  (snap_load[0]),
      .snap_parity_o(snap_parity[0]),
      .ev_o         (ev[0]),
      .wr_en_o      (wr_en[0]),
      .wr_addr_o    (wr_addr[0]),
      .wr_data_o    (wr_data[0]),
      .buf_release_i(buf_release_i),
      .slot_start_o (slot_start[0]),
      .slot_o       (slot[0]),
      .job_valid_o  (job_valid[0]),
      .job_context_o(job_context[0]),
      .job_entry_o  (job_entry[0]),
      .job_len_o    (job_len[0])
  );

  m009_pair_mutant u_mutant (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .s_valid_i    (s_valid_i),
      .s_ready_o    (s_ready[1]),
      .s_data_i     (s_data_i),
      .s_user_i     (s_user_i),
      .s_last_i     (s_last_i),
      .hold_i       (hold_i),
      .clip_erase_i (clip_erase_i),
      .snap_load_o  (snap_load[1]),
      .snap_parity_o(snap_parity[1]),
      .ev_o         (ev[1]),
      .wr_en_o      (wr_en[1]),
      .wr_addr_o    (wr_addr[1]),
      .wr_data_o    (wr_data[1]),
      .buf_release_i(buf_release_i),
      .slot_start_o (slot_start[1]),
      .slot_o       (slot[1]),
      .job_valid_o  (job_valid[1]),
      .job_context_o(job_context[1]),
      .job_entry_o  (job_entry[1]),
      .job_len_o    (job_len[1])
  );

  // Count the cycles since reset, up to three
  logic [1:0] since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '0;
    end else if (since_q != 2'd3) begin
      since_q <= since_q + 1'b1;
    end
  end

  // Start from reset
  // A later reset puts both pairs back into this same state, so one reset covers every trace.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Hold the intake in the first two cycles after reset
  // In bhr_ddnp the hold is the bank's init_busy_o on the same reset, which the task busy proves
  // high in those cycles (the specification's initialization pass after reset).
  // The registers without a reset power up alike in both pairs, because each power-up state of
  // the mutant is compared with the same one of the unchanged design.
  always_comb begin
    assume (rst_ni == !first_q);
    if (rst_ni && since_q < 2'd2) begin
      assume (hold_i);
    end
    if (first_q) begin
      assume (u_mutant.u_intake.word_q == u_unchanged.u_intake.word_q);
      assume (u_mutant.u_intake.wr_addr_q == u_unchanged.u_intake.wr_addr_q);
    end
  end

  // Compare every output that leaves the pair
  // The readers and the rest of bhr_ddnp are the same RTL in both designs and take only these
  // outputs from the pair, so equal outputs here give equal ports of bhr_ddnp.
  always_comb begin
    if (rst_ni) begin
      assert (s_ready[1] == s_ready[0]);
      assert (snap_load[1] == snap_load[0]);
      assert (snap_parity[1] == snap_parity[0]);
      assert (ev[1] == ev[0]);
      assert (wr_en[1] == wr_en[0]);
      assert (wr_addr[1] == wr_addr[0]);
      assert (wr_data[1] == wr_data[0]);
      for (int lane = 0; lane < 2; lane++) begin
        assert (slot_start[1][lane] == slot_start[0][lane]);
        assert (slot[1][lane] == slot[0][lane]);
        assert (job_valid[1][lane] == job_valid[0][lane]);
        assert (job_context[1][lane] == job_context[0][lane]);
        assert (job_entry[1][lane] == job_entry[0][lane]);
        assert (job_len[1][lane] == job_len[0][lane]);
      end
    end
  end

  // Check the pairs hold the same state from the third cycle after reset on
  // The mutated store progress differs only in the first cycle after reset, and the intake acts
  // on the free flag it gives only with a beat accepted in the second, which the hold prevents.
  // These checks make the comparison of the outputs inductive.
  always_comb begin
    if (rst_ni && since_q >= 2'd2) begin
      assert (u_mutant.u_intake.in_sector_q == u_unchanged.u_intake.in_sector_q);
      assert (u_mutant.u_intake.wpos_q == u_unchanged.u_intake.wpos_q);
      assert (u_mutant.u_intake.beat_q == u_unchanged.u_intake.beat_q);
      assert (u_mutant.u_intake.first_window_q == u_unchanged.u_intake.first_window_q);
      assert (u_mutant.u_intake.next_parity_q == u_unchanged.u_intake.next_parity_q);
      assert (u_mutant.u_intake.parity_q == u_unchanged.u_intake.parity_q);
      assert (u_mutant.u_intake.tag_q == u_unchanged.u_intake.tag_q);
      assert (u_mutant.u_intake.training_q == u_unchanged.u_intake.training_q);
      assert (u_mutant.u_intake.clip_erase_q == u_unchanged.u_intake.clip_erase_q);
      assert (u_mutant.u_intake.beat_count_q == u_unchanged.u_intake.beat_count_q);
      assert (u_mutant.u_intake.free_q == u_unchanged.u_intake.free_q);
      assert (u_mutant.u_intake.ready_q == u_unchanged.u_intake.ready_q);
      assert (u_mutant.u_intake.word_q == u_unchanged.u_intake.word_q);
      assert (u_mutant.u_intake.wr_addr_q == u_unchanged.u_intake.wr_addr_q);
      assert (u_mutant.u_intake.wr_en_q == u_unchanged.u_intake.wr_en_q);
      assert (u_mutant.u_intake.win_q == u_unchanged.u_intake.win_q);
      assert (u_mutant.u_intake.win_parity_q == u_unchanged.u_intake.win_parity_q);
      assert (u_mutant.u_intake.ev_q == u_unchanged.u_intake.ev_q);
      for (int lane = 0; lane < 2; lane++) begin
        assert (u_mutant.u_sched.next_pos_q[lane] == u_unchanged.u_sched.next_pos_q[lane]);
        assert (u_mutant.u_sched.age_q[lane] == u_unchanged.u_sched.age_q[lane]);
        assert (u_mutant.u_sched.prev_age_q[lane] == u_unchanged.u_sched.prev_age_q[lane]);
        assert (u_mutant.u_sched.credit_q[lane] == u_unchanged.u_sched.credit_q[lane]);
        assert (u_mutant.u_sched.store_done_q[lane] == u_unchanged.u_sched.store_done_q[lane]);
        assert (u_mutant.u_sched.snap_done_q[lane] == u_unchanged.u_sched.snap_done_q[lane]);
        assert (u_mutant.u_sched.start_q[lane] == u_unchanged.u_sched.start_q[lane]);
        assert (u_mutant.u_sched.slot_q[lane] == u_unchanged.u_sched.slot_q[lane]);
        assert (u_mutant.u_sched.job_valid_q[lane] == u_unchanged.u_sched.job_valid_q[lane]);
        assert (u_mutant.u_sched.job_context_q[lane] == u_unchanged.u_sched.job_context_q[lane]);
        assert (u_mutant.u_sched.job_entry_q[lane] == u_unchanged.u_sched.job_entry_q[lane]);
        assert (u_mutant.u_sched.job_len_q[lane] == u_unchanged.u_sched.job_len_q[lane]);
        assert (u_mutant.u_sched.retire_pos_q[lane] == u_unchanged.u_sched.retire_pos_q[lane]);
      end
      assert (u_mutant.u_sched.free_limit_q == u_unchanged.u_sched.free_limit_q);
      assert (u_mutant.u_sched.retire_pending_q == u_unchanged.u_sched.retire_pending_q);
    end
  end

endmodule
