// Ingress window schedule

`include "bhr_assert.svh"

module bhr_ingress_sched
  import bhr_pkg::*;
#(
    parameter int unsigned PosWidth = 8,
    parameter int unsigned TableDepth = 16,
    parameter int unsigned FreeAhead = 2 * (PAD_POSITIONS + 1) + 1,
    parameter logic [PosWidth-1:0] FreeLimitReset = PosWidth'(2)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     [  PosWidth-1:0] wpos_i,
    input bhr_win_t [TableDepth-1:0] win_i,
    input logic     [TableDepth-1:0] win_parity_i,
    input logic                      sector_end_i,
    input logic     [  PosWidth-1:0] end_pos_i,
    input logic                      end_parity_i,

    input logic [1:0] buf_release_i,

    output logic [ PosWidth-1:0] free_limit_o,
    output logic [FreeAhead-1:0] free_ahead_o,
    output logic [          1:0] holdoff_o,

    output logic      slot_start_o[2],
    output bhr_slot_t slot_o      [2],

    output logic [NSTREAM-1:0]                 job_valid_o  [2],
    output logic [NSTREAM-1:0]                 job_context_o[2],
    output logic [NSTREAM-1:0][RING_POS_W-1:0] job_entry_o  [2],
    output logic [NSTREAM-1:0][ WIN_LEN_W-1:0] job_len_o    [2]
);

  localparam int unsigned TableIndexWidth = $clog2(TableDepth);
  localparam int unsigned AgeWidth = $clog2(SLOT_SPAN + 1);
  localparam logic [AgeWidth-1:0] AgeMax = '1;
  localparam logic [AgeWidth-1:0] StoreAge = AgeWidth'(REC_LAT + SLOT_CYCLES);
  localparam logic [AgeWidth-1:0] SnapAge = AgeWidth'(SLOT_SPAN);
  localparam logic [AgeWidth-1:0] StartAge = AgeWidth'(SLOT_CYCLES - 1);
  localparam int unsigned CreditWidth = $clog2(MERGE_BUFS + 1);
  localparam int unsigned Lanes = 2;
  // B of slot n reads window n - 4
  localparam int unsigned Reach = 4;

  // Two slots of a lane may be in flight, never three
  `BHR_ASSERT_INIT(TwoSlotsInFlight_A, SLOT_SPAN < 2 * SLOT_CYCLES)
  `BHR_ASSERT_INIT(TableCoversReaders_A, TableDepth >= 2 * RING_POSITIONS)
  // Lane 0 has finished with slot -2 after reset, which frees positions up to Reach - 2
  `BHR_ASSERT_INIT(FreeLimitReset_A, FreeLimitReset == PosWidth'(Reach) - PosWidth'(2))

  // Position a is at or before position b
  function automatic logic pos_le(logic [PosWidth-1:0] a, logic [PosWidth-1:0] b);
    logic [PosWidth-1:0] diff;
    diff = b - a;
    return !diff[PosWidth-1];
  endfunction

  // Lane state
  logic [PosWidth-1:0] next_pos_q[Lanes], next_pos_d[Lanes];
  logic [AgeWidth-1:0] age_q[Lanes], age_d[Lanes];
  logic [AgeWidth-1:0] prev_age_q[Lanes], prev_age_d[Lanes];
  logic [CreditWidth-1:0] credit_q[Lanes], credit_d[Lanes];
  logic [PosWidth-1:0] store_done_q[Lanes], store_done_d[Lanes];
  logic [PosWidth-1:0] snap_done_q[Lanes], snap_done_d[Lanes];

  logic start[Lanes];
  logic take_credit[Lanes];
  bhr_slot_t slot[Lanes];
  logic [NSTREAM-1:0] job_valid[Lanes];
  logic [NSTREAM-1:0] job_context[Lanes];
  logic [NSTREAM-1:0][RING_POS_W-1:0] job_entry[Lanes];
  logic [NSTREAM-1:0][WIN_LEN_W-1:0] job_len[Lanes];

  // Jobs and start condition of each lane's next slot
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [TableIndexWidth-1:0] index_fa;
      logic [TableIndexWidth-1:0] index_f;
      logic [TableIndexWidth-1:0] index_b;
      bhr_win_t win_b;

      index_fa = next_pos_q[lane][TableIndexWidth-1:0] - 1'b1;
      index_f = next_pos_q[lane][TableIndexWidth-1:0] - TableIndexWidth'(2);
      index_b = next_pos_q[lane][TableIndexWidth-1:0] - TableIndexWidth'(Reach);
      win_b = win_i[index_b];

      slot[lane].fa_valid = !win_i[index_fa].empty && !win_i[index_fa].last;
      slot[lane].fa_parity = win_parity_i[index_fa];
      slot[lane].f_valid = !win_i[index_f].empty;
      slot[lane].f_parity = win_parity_i[index_f];
      slot[lane].f_from_acq = !win_i[index_f].empty && !win_i[index_f].first;
      slot[lane].ba_valid = !win_i[index_fa].empty && !win_i[index_fa].first;
      slot[lane].ba_parity = win_parity_i[index_fa];
      slot[lane].b_valid = !win_b.empty;
      slot[lane].b_parity = win_parity_i[index_b];
      slot[lane].b_from_acq = !win_b.empty && !win_b.last;
      slot[lane].b_win = win_b;

      job_valid[lane][STR_FA] = slot[lane].fa_valid;
      job_context[lane][STR_FA] = !win_i[index_fa].first;
      job_entry[lane][STR_FA] = index_fa[RING_POS_W-1:0];
      job_len[lane][STR_FA] = win_i[index_fa].len;

      job_valid[lane][STR_F] = slot[lane].f_valid;
      job_context[lane][STR_F] = !win_i[index_f].first;
      job_entry[lane][STR_F] = index_f[RING_POS_W-1:0];
      job_len[lane][STR_F] = win_i[index_f].len;

      job_valid[lane][STR_BA] = slot[lane].ba_valid;
      job_context[lane][STR_BA] = !win_i[index_fa].first;
      job_entry[lane][STR_BA] = index_fa[RING_POS_W-1:0];
      job_len[lane][STR_BA] = win_i[index_fa].len;

      job_valid[lane][STR_B] = slot[lane].b_valid;
      job_context[lane][STR_B] = !win_b.first;
      job_entry[lane][STR_B] = index_b[RING_POS_W-1:0];
      job_len[lane][STR_B] = win_b.len;

      // Start once window n - 1 is written, the lane is free, and a B job has a merge buffer
      take_credit[lane] = slot[lane].b_valid;
      start[lane] = pos_le(next_pos_q[lane], wpos_i) && age_q[lane] >= StartAge &&
          (!take_credit[lane] || credit_q[lane] != '0);
    end
  end

  // Advance lane state
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      next_pos_d[lane] = next_pos_q[lane];
      age_d[lane] = (age_q[lane] == AgeMax) ? AgeMax : age_q[lane] + 1'b1;
      prev_age_d[lane] = (prev_age_q[lane] == AgeMax) ? AgeMax : prev_age_q[lane] + 1'b1;
      credit_d[lane] = credit_q[lane];
      if (start[lane]) begin
        next_pos_d[lane] = next_pos_q[lane] + PosWidth'(2);
        age_d[lane] = '0;
        prev_age_d[lane] = (age_q[lane] == AgeMax) ? AgeMax : age_q[lane] + 1'b1;
        if (take_credit[lane]) begin
          credit_d[lane] = credit_d[lane] - 1'b1;
        end
      end
      if (buf_release_i[lane]) begin
        credit_d[lane] = credit_d[lane] + 1'b1;
      end
    end
  end

  // Find the last slot of each lane that is done with the store and with the snapshot
  // The slot before the previous one started at least two periods ago, so it is always done.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [PosWidth-1:0] last;
      last = next_pos_q[lane] - PosWidth'(2);
      if (age_q[lane] >= StoreAge) begin
        store_done_d[lane] = last;
      end else if (prev_age_q[lane] >= StoreAge) begin
        store_done_d[lane] = last - PosWidth'(2);
      end else begin
        store_done_d[lane] = last - PosWidth'(4);
      end
      if (age_q[lane] >= SnapAge) begin
        snap_done_d[lane] = last;
      end else if (prev_age_q[lane] >= SnapAge) begin
        snap_done_d[lane] = last - PosWidth'(2);
      end else begin
        snap_done_d[lane] = last - PosWidth'(4);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        next_pos_q[lane] <= PosWidth'(lane);
        age_q[lane] <= AgeMax;
        prev_age_q[lane] <= AgeMax;
        credit_q[lane] <= CreditWidth'(MERGE_BUFS);
        store_done_q[lane] <= PosWidth'(lane) - PosWidth'(2);
        snap_done_q[lane] <= PosWidth'(lane) - PosWidth'(2);
      end
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        next_pos_q[lane] <= next_pos_d[lane];
        age_q[lane] <= age_d[lane];
        prev_age_q[lane] <= prev_age_d[lane];
        credit_q[lane] <= credit_d[lane];
        store_done_q[lane] <= store_done_d[lane];
        snap_done_q[lane] <= snap_done_d[lane];
      end
    end
  end

  // Register the slot outputs
  logic start_q[Lanes];
  bhr_slot_t slot_q[Lanes];
  logic [NSTREAM-1:0] job_valid_q[Lanes];
  logic [NSTREAM-1:0] job_context_q[Lanes];
  logic [NSTREAM-1:0][RING_POS_W-1:0] job_entry_q[Lanes];
  logic [NSTREAM-1:0][WIN_LEN_W-1:0] job_len_q[Lanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        start_q[lane] <= 1'b0;
        slot_q[lane] <= '0;
        job_valid_q[lane] <= '0;
        job_context_q[lane] <= '0;
        job_entry_q[lane] <= '0;
        job_len_q[lane] <= '0;
      end
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        start_q[lane] <= start[lane];
        if (start[lane]) begin
          slot_q[lane] <= slot[lane];
          job_valid_q[lane] <= job_valid[lane];
          job_context_q[lane] <= job_context[lane];
          job_entry_q[lane] <= job_entry[lane];
          job_len_q[lane] <= job_len[lane];
        end
      end
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_out
    assign slot_start_o[lane] = start_q[lane];
    assign slot_o[lane] = slot_q[lane];
    assign job_valid_o[lane] = job_valid_q[lane];
    assign job_context_o[lane] = job_context_q[lane];
    assign job_entry_o[lane] = job_entry_q[lane];
    assign job_len_o[lane] = job_len_q[lane];
  end

  // Free the ring up to four positions past the slower lane
  // Entry w is free once slots w + 4 and w + 5 are done, and the lanes hold one each.
  logic [PosWidth-1:0] free_limit_q, free_limit_d;
  logic [PosWidth-1:0] store_frontier;
  logic frontier_lane0;

  assign frontier_lane0 = pos_le(store_done_q[0], store_done_q[1]);
  assign store_frontier = frontier_lane0 ? store_done_q[0] : store_done_q[1];
  assign free_limit_d   = store_frontier + PosWidth'(Reach);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_limit_q <= FreeLimitReset;
    end else begin
      free_limit_q <= free_limit_d;
    end
  end

  assign free_limit_o = free_limit_q;

  // Tell the intake which positions ahead of the writer are free in the next cycle
  // Each lane's limit is compared on its own and the frontier comparison only selects, which
  // keeps the adder of the limit off the intake's registered checks. The results are kept as
  // nets, because synthesis otherwise shares one comparator among the positions that the
  // intake selects from and puts the late accept in front of it.
  (* keep *) logic [FreeAhead-1:0] free_ahead;

  always_comb begin
    for (int offset = 0; offset < FreeAhead; offset++) begin
      logic [PosWidth-1:0] pos;
      pos = wpos_i + PosWidth'(offset);
      free_ahead[offset] = frontier_lane0 ? pos_le(pos, store_done_q[0] + PosWidth'(Reach)) :
          pos_le(pos, store_done_q[1] + PosWidth'(Reach));
    end
  end

  assign free_ahead_o = free_ahead;

  // Track sectors whose slots still read their snapshot
  // Slots Q + 3 and Q + 4 are the last of each lane to run a job of a sector that ends at Q.
  logic [1:0] retire_pending_q, retire_pending_d;
  logic [PosWidth-1:0] retire_pos_q[2], retire_pos_d[2];
  logic [1:0] retired;

  always_comb begin
    retire_pending_d = retire_pending_q;
    retire_pos_d = retire_pos_q;
    for (int parity = 0; parity < 2; parity++) begin
      logic [PosWidth-1:0] last_b;
      logic [PosWidth-1:0] last_other;
      last_b = retire_pos_q[parity] + PosWidth'(Reach);
      last_other = retire_pos_q[parity] + PosWidth'(Reach - 1);
      retired[parity] = pos_le(last_b, snap_done_q[last_b[0]]) &&
          pos_le(last_other, snap_done_q[last_other[0]]);
      if (retired[parity]) begin
        retire_pending_d[parity] = 1'b0;
      end
    end
    if (sector_end_i) begin
      retire_pending_d[end_parity_i] = 1'b1;
      retire_pos_d[end_parity_i] = end_pos_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_pending_q <= '0;
      retire_pos_q <= '{default: '0};
    end else begin
      retire_pending_q <= retire_pending_d;
      retire_pos_q <= retire_pos_d;
    end
  end

  assign holdoff_o = retire_pending_q;

  // Check credits, spacing and order
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_check
    logic [AgeWidth-1:0] spacing_q;
    logic [PosWidth-1:0] lane_pos;
    logic [PosWidth-1:0] lane_pos_q;

    assign lane_pos = next_pos_q[lane];

    always_ff @(posedge clk_i) begin
      lane_pos_q <= lane_pos;
    end

    // Count independently of the age registers
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        spacing_q <= AgeMax;
      end else if (start_q[lane]) begin
        spacing_q <= AgeWidth'(1);
      end else if (spacing_q != AgeMax) begin
        spacing_q <= spacing_q + 1'b1;
      end
    end

    `BHR_ASSERT(SlotSpacing_A, start_q[lane] |-> spacing_q >= AgeWidth'(SLOT_CYCLES))
    `BHR_ASSERT(CreditOverflow_A,
                buf_release_i[lane] |-> credit_q[lane] < CreditWidth'(MERGE_BUFS) ||
                                        (start[lane] && take_credit[lane]))
    `BHR_ASSERT(PositionStep_A, start_q[lane] |-> lane_pos == lane_pos_q + PosWidth'(2))
    `BHR_ASSERT(PositionLane_A, lane_pos[0] == lane[0])
    `BHR_ASSERT(LaneAtInput_A, pos_le(next_pos_q[lane], wpos_i + PosWidth'(2)))
    `BHR_ASSERT_KNOWN(ReleaseKnown_A, buf_release_i[lane])

    // Show a credit that was short starts its slot CREDIT_LAT cycles after the release
    `BHR_COVER(CreditReturnStart_C,
               buf_release_i[lane] && credit_q[lane] == '0 ##1 start[lane] && take_credit[lane])
  end

  `BHR_ASSERT_INIT(CreditLatency_A, CREDIT_LAT == 2)

  for (genvar offset = 0; offset < FreeAhead; offset++) begin : g_ahead_check
    `BHR_ASSERT(FreeAheadExact_A, free_ahead[offset] == pos_le(
                wpos_i + PosWidth'(offset), free_limit_d))
  end

  `BHR_ASSERT(RetireOnce_A, sector_end_i |-> !retire_pending_q[end_parity_i])
  `BHR_ASSERT(WriterInRange_A, pos_le(wpos_i, store_frontier + PosWidth'(2 * RING_POSITIONS)))

endmodule
