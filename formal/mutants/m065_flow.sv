// Viterbi record flow under the placement order

module m065_flow
  import bhr_jeq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input jeq_hdr_t hdr_i,
    input jeq_y_lanes_t y_i,
    input jeq_out_lanes_t out_i,
    input jeq_end_t end_i,
    input jeq_cfg_t cfg_i
);

  localparam int unsigned Entries = 16;
  localparam int unsigned Bound = 8;

  logic [SLOT_W-1:0] cfg_slot;
  jeq_decision_t decision;

  // Viterbi, whose branch, metric and survivor units the script cuts out
  bhr_jeq_vit u_vit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .hdr_i     (hdr_i),
      .y_i       (y_i),
      .out_i     (out_i),
      .end_i     (end_i),
      .cfg_slot_o(cfg_slot),
      .cfg_i     (cfg_i),
      .decision_o(decision)
  );

  // Sector order of the input
  logic open_q;
  logic [SLOT_W-1:0] slot_q;
  logic [2:0] groups_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= 1'b0;
      slot_q   <= '0;
      groups_q <= '0;
    end else if (hdr_i.valid) begin
      open_q <= !hdr_i.last;
      slot_q <= hdr_i.slot;
      if (hdr_i.last) begin
        groups_q <= '0;
      end else if (groups_q != 3'd4) begin
        groups_q <= groups_q + 1'b1;
      end
    end
  end

  // Queue seen from the write pointer: age 1 is the newest entry
  logic [3:0] write_ptr;
  logic [4:0] count;
  logic [Entries-1:0] last;
  logic [Entries-1:0] ready;
  logic [Entries-1:0][SLOT_W-1:0] slot;
  logic [2:0] stages;

  assign write_ptr = u_vit.write_ptr_q;
  assign count = u_vit.count_q;
  assign stages = 3'(u_vit.control_valid_q[1]) + 3'(u_vit.control_valid_q[2]) +
      3'(u_vit.control_valid_q[3]);

  always_comb begin
    for (int age = 1; age <= Entries; age++) begin
      last[age-1]  = u_vit.queue_q[write_ptr-4'(age)].hdr.last;
      ready[age-1] = u_vit.ready_q[write_ptr-4'(age)];
      slot[age-1]  = u_vit.queue_q[write_ptr-4'(age)].hdr.slot;
    end
  end

  function automatic logic held(int age);
    return 5'(age) <= count;
  endfunction

  // Invariants of the queue
  logic pointers_ok;
  logic ended_ok;
  logic stages_ok;
  logic ready_ok;
  logic targets_ok;
  logic input_ok;
  logic waiting_ok;
  logic sectors_ok;

  always_comb begin
    int ends;
    int stage_ends;
    int age;
    pointers_ok = count <= 5'(Bound) && u_vit.read_ptr_q == write_ptr - 4'(count);

    ends = 0;
    for (int entry = 1; entry <= Entries; entry++) begin
      if (held(entry) && last[entry-1]) ends++;
    end
    stage_ends = int'(u_vit.control_valid_q[1] && u_vit.control_q[1].ends) +
        int'(u_vit.control_valid_q[2] && u_vit.control_q[2].ends);
    ended_ok = int'(u_vit.ended_q) == ends - stage_ends;

    stages_ok = 1'b1;
    targets_ok = 1'b1;
    age = 1;
    for (int stage = 1; stage <= 3; stage++) begin
      if (u_vit.control_valid_q[stage]) begin
        stages_ok &= u_vit.control_q[stage].group == !u_vit.control_q[stage].ends;
        stages_ok &= u_vit.control_q[stage].decided_ptr == write_ptr - 4'(age) - 4'(DECISION_GROUPS);
        if (stage < 3 || !u_vit.control_q[stage].ends) begin
          stages_ok &= held(age) && last[age-1] == u_vit.control_q[stage].ends;
        end else if (held(age)) begin
          stages_ok &= last[age-1];
        end
        if (u_vit.control_q[stage].group && u_vit.control_q[stage].decides) begin
          for (int back = 1; back <= DECISION_GROUPS; back++) begin
            targets_ok &= held(age + back) && !last[age+back-1] && !ready[age+back-1];
          end
        end else if (u_vit.control_q[stage].group) begin
          logic broken;
          broken = 1'b0;
          for (int back = 1; back <= DECISION_GROUPS; back++) begin
            broken |= !held(age + back) || last[age+back-1];
          end
          targets_ok &= broken;
        end
        age++;
      end
    end

    ready_ok = 1'b1;
    for (int entry = 1; entry <= Entries; entry++) begin
      if (held(entry) && ready[entry-1]) begin
        ready_ok &= !last[entry-1] && entry > int'(stages) + DECISION_GROUPS;
      end
    end

    input_ok = open_q ? groups_q != '0 && groups_q <= 3'd4 : groups_q == '0;
    if (open_q) begin
      for (int back = 1; back <= DECISION_GROUPS; back++) begin
        if (back <= int'(groups_q)) input_ok &= held(back) && !last[back-1] && !ready[back-1];
      end
      if (groups_q < 3'd4 && held(int'(groups_q) + 1)) input_ok &= last[groups_q];
    end else if (count != '0) begin
      input_ok &= last[0];
    end

    // Groups carry the slot of their sector's end
    sectors_ok = !open_q || count == '0 || slot[0] == slot_q;
    for (int entry = 2; entry <= Entries; entry++) begin
      if (held(entry) && !last[entry-1]) sectors_ok &= slot[entry-2] == slot[entry-1];
    end

    // A group waits only for its fourth successor to pass the decision stage or for its end
    waiting_ok = 1'b1;
    for (int entry = DECISION_GROUPS + 1; entry <= Entries; entry++) begin
      logic groups_after;
      groups_after = 1'b1;
      for (int back = 1; back <= DECISION_GROUPS; back++) begin
        groups_after &= !last[entry-back-1];
      end
      if (held(entry) && !last[entry-1] && !ready[entry-1] && groups_after) begin
        waiting_ok &= entry <= int'(stages) + DECISION_GROUPS;
      end
    end
  end

  // End record of the head's sector behind the head
  logic end_behind;

  always_comb begin
    end_behind = 1'b0;
    for (int entry = 1; entry < Entries; entry++) begin
      if (5'(entry) < count && u_vit.queue_q[u_vit.read_ptr_q+4'(entry)].hdr.last &&
          u_vit.queue_q[u_vit.read_ptr_q+4'(entry)].hdr.slot == u_vit.head.hdr.slot) begin
        end_behind = 1'b1;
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

    // The timing unit places one sector at a time, its groups and then its end record, all with
    // the sector's slot, and numbers the groups from 0, so a group's index reaches 4 exactly
    // when four groups of its sector came before it. Tasks order and delay prove this for the
    // records that reach the unit, for sectors of fewer than 65,536 groups.
    if (hdr_i.valid && open_q) assume (hdr_i.slot == slot_q);
    if (hdr_i.valid && !hdr_i.last) begin
      assume ((hdr_i.index >= GROUP_W'(DECISION_GROUPS)) == (open_q && groups_q == 3'd4));
    end

    if (rst_ni && !first_q) begin
      assert (pointers_ok);
      assert (ended_ok);
      assert (stages_ok);
      assert (ready_ok);
      assert (targets_ok);
      assert (input_ok);
      assert (waiting_ok);
      assert (sectors_ok);
      assert (!hdr_i.valid || count < 5'(Entries) || u_vit.release_head);
      assert (!u_vit.release_head || !u_vit.head_group || u_vit.head_decided || end_behind);
    end
  end

endmodule
