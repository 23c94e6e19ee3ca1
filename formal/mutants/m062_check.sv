// Timing unit against its m062 mutant

module m062_check
  import bhr_jeq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input jeq_sector_t head_i,
    input logic        head_valid_i,
    input jeq_sector_t next_i,
    input logic        next_valid_i,

    input jeq_cfg_t cfg_i,

    input jeq_hdr_t     fir_hdr_i,
    input jeq_y_lanes_t fir_y_i,

    input jeq_decision_t dec_i,

    input logic               mark_valid_i,
    input logic [ SLOT_W-1:0] mark_slot_i,
    input logic [GROUP_W-1:0] mark_group_i
);

  typedef struct packed {
    logic pop;
    logic [READERS-1:0][WINDOW_ADDR_W-1:0] keep;
    logic [SLOT_W-1:0] cfg_slot;
    jeq_hdr_t place_hdr;
    jeq_instants_t [READERS-1:0] place_instants;
    jeq_end_t place_end;
  } ports_t;

  ports_t original, mutant;

  // Run both copies on the same inputs
  bhr_jeq_timing u_original (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .head_i          (head_i),
      .head_valid_i    (head_valid_i),
      .next_i          (next_i),
      .next_valid_i    (next_valid_i),
      .pop_o           (original.pop),
      .keep_o          (original.keep),
      .cfg_slot_o      (original.cfg_slot),
      .cfg_i           (cfg_i),
      .place_hdr_o     (original.place_hdr),
      .place_instants_o(original.place_instants),
      .place_end_o     (original.place_end),
      .fir_hdr_i       (fir_hdr_i),
      .fir_y_i         (fir_y_i),
      .dec_i           (dec_i),
      .mark_valid_i    (mark_valid_i),
      .mark_slot_i     (mark_slot_i),
      .mark_group_i    (mark_group_i)
  );

  bhr_jeq_timing_mutant u_mutant (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .head_i          (head_i),
      .head_valid_i    (head_valid_i),
      .next_i          (next_i),
      .next_valid_i    (next_valid_i),
      .pop_o           (mutant.pop),
      .keep_o          (mutant.keep),
      .cfg_slot_o      (mutant.cfg_slot),
      .cfg_i           (cfg_i),
      .place_hdr_o     (mutant.place_hdr),
      .place_instants_o(mutant.place_instants),
      .place_end_o     (mutant.place_end),
      .fir_hdr_i       (fir_hdr_i),
      .fir_y_i         (fir_y_i),
      .dec_i           (dec_i),
      .mark_valid_i    (mark_valid_i),
      .mark_slot_i     (mark_slot_i),
      .mark_group_i    (mark_group_i)
  );

  // Note the first sector start and the first placement record since reset
  logic started_q;
  logic placed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      placed_q  <= 1'b0;
    end else begin
      if (u_original.start) begin
        started_q <= 1'b1;
      end
      if (original.place_hdr.valid) begin
        placed_q <= 1'b1;
      end
    end
  end

  // Start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Power both copies up alike
  // The placement record has no reset, so both copies are compared from the same power-up state.
  always_comb begin
    if (first_q) begin
      assume (u_original.instants_q == u_mutant.instants_q);
    end
  end

  // Share the original's phase detectors
  // The mutant's phase detectors are the same unchanged unit, so the script cuts them out and
  // they return what the original's return. Their inputs are proved equal below, and their
  // registers without a reset are taken to power up as the original's.
  always_comb begin
    assume (u_mutant.read_error == u_original.read_error);
    assume (u_mutant.read_ready == u_original.read_ready);
  end

  // Take filtered groups only after a placement record
  // The filter returns the placement records through the interpolator's and its own header
  // registers, which reset with this unit, so no filtered group arrives before the first record.
  // The task fir proves this of the two units.
  always_comb begin
    if (fir_hdr_i.valid) begin
      assume (placed_q);
    end
  end

  // Compare the ports
  always_comb begin
    assert (original == mutant);
  end

  // Compare the state, the first period apart
  always_comb begin
    assert (u_original.active_q == u_mutant.active_q);
    assert (u_original.cur_q == u_mutant.cur_q);
    assert (u_original.step_q == u_mutant.step_q);
    assert (u_original.lead_q == u_mutant.lead_q);
    assert (u_original.t_q == u_mutant.t_q);
    assert (u_original.clamp_q == u_mutant.clamp_q);
    assert (u_original.freq_last_q == u_mutant.freq_last_q);
    assert (u_original.base_q == u_mutant.base_q);
    assert (u_original.found_q == u_mutant.found_q);
    assert (u_original.mark_group_q == u_mutant.mark_group_q);
    assert (u_original.carry_q == u_mutant.carry_q);
    assert (u_original.carry_freq_q == u_mutant.carry_freq_q);
    assert (u_original.start_q == u_mutant.start_q);
    assert (u_original.prev_slot_q == u_mutant.prev_slot_q);
    assert (u_original.prev_groups_q == u_mutant.prev_groups_q);
    assert (u_original.hdr_q == u_mutant.hdr_q);
    assert (u_original.instants_q == u_mutant.instants_q);
    assert (u_original.end_q == u_mutant.end_q);
    assert (u_original.keep_q == u_mutant.keep_q);
    assert (u_original.tap_first_q == u_mutant.tap_first_q);
  end

  always_comb begin
    assert (u_original.start == u_mutant.start);
    assert (u_original.read == u_mutant.read);
    assert (u_original.read_key == u_mutant.read_key);
  end

  always_comb begin
    assert (u_original.u_zps.sum_x_q == u_mutant.u_zps.sum_x_q);
    assert (u_original.u_zps.sum_y_q == u_mutant.u_zps.sum_y_q);
    assert (u_original.u_zps.rotor_q == u_mutant.u_zps.rotor_q);
    assert (u_original.u_zps.target_angle_q == u_mutant.u_zps.target_angle_q);
    assert (u_original.u_zps.target_ready_q == u_mutant.u_zps.target_ready_q);
    assert (u_original.u_zps.jump_q == u_mutant.u_zps.jump_q);
    assert (u_original.u_zps.jump_valid_q == u_mutant.u_zps.jump_valid_q);
  end

  // Check the first period from the first start on
  // Before the first start no rotor of the zero-phase start (one a stage of two CORDIC steps)
  // holds a measured vector, so the period is never read.
  always_comb begin
    if (started_q) begin
      assert (u_original.period_first_q == u_mutant.period_first_q);
    end else begin
      assert (!u_original.active_q);
      assert (!u_original.hdr_q.valid);
      assert (!placed_q);
      for (int stage = 0; stage <= CORDIC_STEPS / 2; stage++) begin
        assert (!u_original.u_zps.rotor_q[stage].measured);
      end
    end
  end

  // Reach the fault and the first placement after it
  always_comb begin
    if (rst_ni) begin
      cover (u_original.period_first_q != u_mutant.period_first_q);
      cover (started_q && u_original.place);
    end
  end

endmodule
