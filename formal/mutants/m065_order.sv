// Sector order of the placement records

module m065_order
  import bhr_jeq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input jeq_sector_t                 head_i,
    input logic                        head_valid_i,
    input jeq_sector_t                 next_i,
    input logic                        next_valid_i,
    input jeq_cfg_t                    cfg_i,
    input jeq_hdr_t                    fir_hdr_i,
    input jeq_y_lanes_t                fir_y_i,
    input jeq_decision_t               dec_i,
    input logic                        mark_valid_i,
    input logic          [ SLOT_W-1:0] mark_slot_i,
    input logic          [GROUP_W-1:0] mark_group_i
);

  logic pop;
  logic [READERS-1:0][WINDOW_ADDR_W-1:0] keep;
  logic [SLOT_W-1:0] cfg_slot;
  jeq_hdr_t place_hdr;
  jeq_instants_t [READERS-1:0] place_instants;
  jeq_end_t place_end;

  // Timing unit, whose detectors, zero-phase start and test of held samples the script cuts
  // out, so that groups may be placed at any rate
  bhr_jeq_timing u_timing (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .head_i          (head_i),
      .head_valid_i    (head_valid_i),
      .next_i          (next_i),
      .next_valid_i    (next_valid_i),
      .pop_o           (pop),
      .keep_o          (keep),
      .cfg_slot_o      (cfg_slot),
      .cfg_i           (cfg_i),
      .place_hdr_o     (place_hdr),
      .place_instants_o(place_instants),
      .place_end_o     (place_end),
      .fir_hdr_i       (fir_hdr_i),
      .fir_y_i         (fir_y_i),
      .dec_i           (dec_i),
      .mark_valid_i    (mark_valid_i),
      .mark_slot_i     (mark_slot_i),
      .mark_group_i    (mark_group_i)
  );

  // Sector order of the placement records
  logic open_q;
  logic [SLOT_W-1:0] slot_q;
  logic [2:0] groups_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= 1'b0;
      slot_q   <= '0;
      groups_q <= '0;
    end else if (place_hdr.valid) begin
      open_q <= !place_hdr.last;
      slot_q <= place_hdr.slot;
      if (place_hdr.last) begin
        groups_q <= '0;
      end else if (groups_q != 3'd4) begin
        groups_q <= groups_q + 1'b1;
      end
    end
  end

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    // Start in reset
    if (first_q) assume (!rst_ni);

    // A sector holds fewer than 65,536 groups, so the group index never wraps. The unit checks
    // this in simulation (GroupRoom_A).
    if (u_timing.place) assume (u_timing.step_q.index != '1);

    if (rst_ni && !first_q) begin
      assert (!place_hdr.valid || !open_q || place_hdr.slot == slot_q);
      assert (!place_hdr.valid || place_hdr.last ||
              (place_hdr.index >= GROUP_W'(DECISION_GROUPS)) == (open_q && groups_q == 3'd4));
    end
  end

endmodule
