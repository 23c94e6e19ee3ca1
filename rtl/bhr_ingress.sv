// Stream intake and window schedule

`include "bhr_assert.svh"

module bhr_ingress
  import bhr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         s_valid_i,
    output logic         s_ready_o,
    input  bhr_in_data_t s_data_i,
    input  bhr_in_user_t s_user_i,
    input  logic         s_last_i,

    input logic hold_i,
    input logic clip_erase_i,

    output logic snap_load_o,
    output logic snap_parity_o,

    output logic                    slot_start_o[2],
    output bhr_slot_t               slot_o      [2],
    output bhr_rec_t  [NSTREAM-1:0] rec_o       [2],

    input logic [1:0] buf_release_i,

    output bhr_in_ev_t ev_o
);

  // Positions are compared modulo 2^PosWidth and never lie further apart than a few rings
  localparam int unsigned PosWidth = 8;
  localparam int unsigned TableDepth = 2 * RING_POSITIONS;
  localparam int unsigned Lanes = 2;
  // Highest position the intake may claim after reset
  localparam logic [PosWidth-1:0] FreeLimitReset = PosWidth'(2);
  // Positions ahead of the writer that the intake checks, up to two sector ends
  localparam int unsigned FreeAhead = 2 * (PAD_POSITIONS + 1) + 1;

  logic [PosWidth-1:0] wpos;
  bhr_win_t [TableDepth-1:0] win;
  logic [TableDepth-1:0] win_parity;
  logic sector_end;
  logic [PosWidth-1:0] end_pos;
  logic end_parity;
  logic [PosWidth-1:0] free_limit;
  logic [FreeAhead-1:0] free_ahead;
  logic [1:0] holdoff;
  logic wr_en;
  logic [STORE_ADDR_W-1:0] wr_addr;
  logic [STORE_WORD_W-1:0] wr_data;

  logic [NSTREAM-1:0] job_valid[Lanes];
  logic [NSTREAM-1:0] job_context[Lanes];
  logic [NSTREAM-1:0][RING_POS_W-1:0] job_entry[Lanes];
  logic [NSTREAM-1:0][WIN_LEN_W-1:0] job_len[Lanes];
  logic rd_en[Lanes];
  logic [STORE_ADDR_W-1:0] rd_addr[Lanes];

  // Intake, framing and store writes
  bhr_ingress_intake #(
      .PosWidth      (PosWidth),
      .TableDepth    (TableDepth),
      .FreeAhead     (FreeAhead),
      .FreeLimitReset(FreeLimitReset)
  ) u_intake (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .s_valid_i    (s_valid_i),
      .s_ready_o    (s_ready_o),
      .s_data_i     (s_data_i),
      .s_user_i     (s_user_i),
      .s_last_i     (s_last_i),
      .hold_i       (hold_i),
      .clip_erase_i (clip_erase_i),
      .snap_load_o  (snap_load_o),
      .snap_parity_o(snap_parity_o),
      .ev_o         (ev_o),
      .free_limit_i (free_limit),
      .free_ahead_i (free_ahead),
      .holdoff_i    (holdoff),
      .wpos_o       (wpos),
      .win_o        (win),
      .win_parity_o (win_parity),
      .sector_end_o (sector_end),
      .end_pos_o    (end_pos),
      .end_parity_o (end_parity),
      .wr_en_o      (wr_en),
      .wr_addr_o    (wr_addr),
      .wr_data_o    (wr_data)
  );

  // Slot schedule
  bhr_ingress_sched #(
      .PosWidth      (PosWidth),
      .TableDepth    (TableDepth),
      .FreeAhead     (FreeAhead),
      .FreeLimitReset(FreeLimitReset)
  ) u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wpos_i       (wpos),
      .win_i        (win),
      .win_parity_i (win_parity),
      .sector_end_i (sector_end),
      .end_pos_i    (end_pos),
      .end_parity_i (end_parity),
      .buf_release_i(buf_release_i),
      .free_limit_o (free_limit),
      .free_ahead_o (free_ahead),
      .holdoff_o    (holdoff),
      .slot_start_o (slot_start_o),
      .slot_o       (slot_o),
      .job_valid_o  (job_valid),
      .job_context_o(job_context),
      .job_entry_o  (job_entry),
      .job_len_o    (job_len)
  );

  // Store copy and record streams of each lane
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    bhr_ingress_reader u_reader (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .slot_start_i (slot_start_o[lane]),
        .job_valid_i  (job_valid[lane]),
        .job_context_i(job_context[lane]),
        .job_entry_i  (job_entry[lane]),
        .job_len_i    (job_len[lane]),
        .job_seeded_i (slot_o[lane].b_from_acq),
        .wr_en_i      (wr_en),
        .wr_addr_i    (wr_addr),
        .wr_data_i    (wr_data),
        .rec_o        (rec_o[lane]),
        .rd_en_o      (rd_en[lane]),
        .rd_addr_o    (rd_addr[lane])
    );
  end

`ifndef SYNTHESIS
  // Check the ring against a model kept from the ports
  // The model follows positions from the accepted beats and slot positions from the slot
  // starts, and frees an entry only when both slots that read it last are done with the store.
  localparam int unsigned StartLog = 64;
  localparam int unsigned StoreCycles = REC_LAT + SLOT_CYCLES;

  int unsigned cycle_q;
  int model_wpos_q;
  int model_beat_q;
  int model_slot_q[Lanes];
  int start_pos_q[StartLog];
  int unsigned start_cycle_q[StartLog];
  int owner_q[RING_POSITIONS];
  logic [RING_POSITIONS-1:0] owned_q;

  function automatic logic slot_done(int pos);
    if (pos < 0) begin
      return 1'b1;
    end
    // A log entry already reused by a later slot means this one is long done
    return start_pos_q[pos%StartLog] > pos ||
        (start_pos_q[pos%StartLog] == pos && cycle_q >= start_cycle_q[pos%StartLog] + StoreCycles);
  endfunction

  function automatic logic released(int pos);
    return slot_done(pos + 4) && slot_done(pos + 5);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= 0;
      model_wpos_q <= 0;
      model_beat_q <= 0;
      model_slot_q <= '{0, 1};
      start_pos_q <= '{default: -1};
      start_cycle_q <= '{default: 0};
      owner_q <= '{default: 0};
      owned_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (s_valid_i && s_ready_o) begin
        if (model_beat_q == 0) begin
          owner_q[model_wpos_q%RING_POSITIONS] <= model_wpos_q;
          owned_q[model_wpos_q%RING_POSITIONS] <= 1'b1;
        end
        if (s_last_i) begin
          model_wpos_q <= model_wpos_q + PAD_POSITIONS + 1;
          model_beat_q <= 0;
        end else if (model_beat_q == WIN_BEATS - 1) begin
          model_wpos_q <= model_wpos_q + 1;
          model_beat_q <= 0;
        end else begin
          model_beat_q <= model_beat_q + 1;
        end
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        if (slot_start_o[lane]) begin
          model_slot_q[lane] <= model_slot_q[lane] + 2;
          start_pos_q[model_slot_q[lane]%StartLog] <= model_slot_q[lane];
          start_cycle_q[model_slot_q[lane]%StartLog] <= cycle_q;
        end
      end
    end
  end

  logic claim_ok;
  logic read_ok  [Lanes];

  always_comb begin
    logic [RING_POS_W-1:0] entry;
    entry = model_wpos_q[RING_POS_W-1:0];
    claim_ok = !(s_valid_i && s_ready_o && model_beat_q == 0) || !owned_q[entry] ||
        released(owner_q[entry]);
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [RING_POS_W-1:0] read_entry;
      read_entry = rd_addr[lane][STORE_ADDR_W-1-:RING_POS_W];
      read_ok[lane] = !rd_en[lane] || (owned_q[read_entry] && !released(owner_q[read_entry]) &&
                                       owner_q[read_entry] < model_wpos_q);
    end
  end

  `BHR_ASSERT(StoreWriteFree_A, claim_ok)
  `BHR_ASSERT(StoreReadHeld0_A, read_ok[0])
  `BHR_ASSERT(StoreReadHeld1_A, read_ok[1])
  `BHR_ASSERT(PositionAgrees_A, int'(wpos) == model_wpos_q % (1 << PosWidth))
`endif

endmodule
