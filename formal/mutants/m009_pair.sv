// Intake and schedule of the ingress

module m009_pair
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

    output logic       snap_load_o,
    output logic       snap_parity_o,
    output bhr_in_ev_t ev_o,

    output logic                    wr_en_o,
    output logic [STORE_ADDR_W-1:0] wr_addr_o,
    output logic [STORE_WORD_W-1:0] wr_data_o,

    input logic [1:0] buf_release_i,

    output logic                                    slot_start_o [2],
    output bhr_slot_t                               slot_o       [2],
    output logic      [NSTREAM-1:0]                 job_valid_o  [2],
    output logic      [NSTREAM-1:0]                 job_context_o[2],
    output logic      [NSTREAM-1:0][RING_POS_W-1:0] job_entry_o  [2],
    output logic      [NSTREAM-1:0][ WIN_LEN_W-1:0] job_len_o    [2]
);

  // Parameters of bhr_ingress
  localparam int unsigned PosWidth = 8;
  localparam int unsigned TableDepth = 2 * RING_POSITIONS;
  localparam logic [PosWidth-1:0] FreeLimitReset = PosWidth'(2);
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
      .wr_en_o      (wr_en_o),
      .wr_addr_o    (wr_addr_o),
      .wr_data_o    (wr_data_o)
  );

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
      .job_valid_o  (job_valid_o),
      .job_context_o(job_context_o),
      .job_entry_o  (job_entry_o),
      .job_len_o    (job_len_o)
  );

endmodule
