// bihamr-DDNP detector top level

`include "bhr_assert.svh"

module bhr_ddnp
  import bhr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                 s_axis_tvalid_i,
    output logic                 s_axis_tready_o,
    input  logic [S_TDATA_W-1:0] s_axis_tdata_i,
    input  logic [S_TUSER_W-1:0] s_axis_tuser_i,
    input  logic                 s_axis_tlast_i,

    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
    output logic [M_TDATA_W-1:0] m_axis_tdata_o,
    output logic [M_TUSER_W-1:0] m_axis_tuser_o,
    output logic                 m_axis_tlast_o,

    input  logic             status_valid_i,
    output logic             status_ready_o,
    input  logic [TAG_W-1:0] status_tag_i,
    input  logic             status_pass_i,

    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o
);

  logic                            rst_n;

  // Ingress to lanes
  logic                            slot_start       [2];
  bhr_slot_t                       slot             [2];
  bhr_rec_t       [   NSTREAM-1:0] rec              [2];

  // Lanes to merge
  logic                            win_valid        [2];
  bhr_win_t                        win              [2];
  logic                            llr_valid        [2];
  logic           [ WIN_IDX_W-1:0] llr_idx          [2];
  bhr_llr_t                        llr              [2];
  logic           [           1:0] buf_release;

  // Candidate records, adaptation and sector ends
  logic                            cand_valid;
  bhr_cand_t                       cand;
  bhr_rls_cfg_t                    rls_cfg;
  bhr_rls_ev_t                     rls_ev;
  logic                            update_hold;
  logic                            source_read;
  logic           [       PAT_W:0] source_addr;
  bhr_rls_state_t                  source_state;
  logic                            wb_valid;
  logic           [     PAT_W-1:0] wb_pattern;
  logic           [     TAG_W-1:0] wb_tag;
  bhr_rls_state_t                  wb_state;
  logic                            inflight;
  logic                            sector_end;
  logic           [     TAG_W-1:0] sector_end_tag;

  // Snapshots
  logic                            snap_load;
  logic                            snap_parity;
  bhr_snap_t                       snap             [2];

  // Registers to the datapath and bank
  logic                            clip_erase;
  bhr_dpctl_t                      dpctl;
  bhr_bank_cfg_t                   bank_cfg;
  bhr_bank_cmd_t                   bank_cmd;
  logic                            bank_req_valid;
  bhr_bank_req_t                   bank_req;
  logic                            bank_req_done;
  logic                            bank_req_err;
  logic           [APB_DATA_W-1:0] bank_rdata;
  logic           [      NPAT-1:0] entry_dirty;
  logic           [      NPAT-1:0] entry_select;
  bhr_owner_t     [      NPAT-1:0] entry_owner;
  logic                            init_busy;
  logic                            init_done;
  logic                            bank_busy;
  logic                            bank_pending;
  // verilator lint_off UNUSEDSIGNAL // the bank takes only the tag of a first beat
  bhr_in_user_t                    in_user;
  // verilator lint_on UNUSEDSIGNAL
  logic                            sector_start;
  logic           [     TAG_W-1:0] sector_start_tag;
  logic           [           2:0] status_level;
  bhr_in_ev_t                      in_ev;
  bhr_coef_ev_t                    coef_ev;
  bhr_status_t                     status;

  // Reset release
  bhr_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Register block
  bhr_csr u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .clip_erase_o    (clip_erase),
      .dpctl_o         (dpctl),
      .bank_cfg_o      (bank_cfg),
      .bank_cmd_o      (bank_cmd),
      .rls_cfg_o       (rls_cfg),
      .bank_req_valid_o(bank_req_valid),
      .bank_pending_o  (bank_pending),
      .bank_req_o      (bank_req),
      .bank_req_done_i (bank_req_done),
      .bank_req_err_i  (bank_req_err),
      .bank_rdata_i    (bank_rdata),
      .entry_dirty_i   (entry_dirty),
      .entry_select_i  (entry_select),
      .entry_owner_i   (entry_owner),
      .init_busy_i     (init_busy),
      .init_done_i     (init_done),
      .busy_i          (bank_busy),
      .status_level_i  (status_level),
      .in_ev_i         (in_ev),
      .coef_ev_i       (coef_ev),
      .rls_ev_i        (rls_ev),
      .cand_valid_i    (cand_valid),
      .cand_i          (cand)
  );

  // Coefficient bank
  assign status.tag = status_tag_i;
  assign status.pass = status_pass_i;
  assign sector_start = snap_load;
  assign in_user = s_axis_tuser_i;
  assign sector_start_tag = in_user.tag;

  bhr_coef u_coef (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cfg_i         (bank_cfg),
      .cmd_i         (bank_cmd),
      .req_valid_i   (bank_req_valid),
      .req_i         (bank_req),
      .req_done_o    (bank_req_done),
      .req_err_o     (bank_req_err),
      .rdata_o       (bank_rdata),
      .bank_pending_i(bank_pending),
      .entry_dirty_o (entry_dirty),
      .entry_select_o(entry_select),
      .entry_owner_o (entry_owner),
      .snap_load_i   (snap_load),
      .snap_parity_i (snap_parity),
      .dpctl_i       (dpctl),
      .snap_o        (snap),
      .status_valid_i(status_valid_i),
      .status_ready_o(status_ready_o),
      .status_i      (status),
      .status_level_o(status_level),
      .start_valid_i (sector_start),
      .start_tag_i   (sector_start_tag),
      .end_valid_i   (sector_end),
      .end_tag_i     (sector_end_tag),
      .inflight_i    (inflight),
      .hold_o        (update_hold),
      .src_read_i    (source_read),
      .src_addr_i    (source_addr),
      .src_state_o   (source_state),
      .wb_valid_i    (wb_valid),
      .wb_pattern_i  (wb_pattern),
      .wb_tag_i      (wb_tag),
      .wb_state_i    (wb_state),
      .init_busy_o   (init_busy),
      .init_done_o   (init_done),
      .busy_o        (bank_busy),
      .ev_o          (coef_ev)
  );

  // Stream intake and window schedule
  bhr_ingress u_ingress (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .s_valid_i    (s_axis_tvalid_i),
      .s_ready_o    (s_axis_tready_o),
      .s_data_i     (s_axis_tdata_i),
      .s_user_i     (s_axis_tuser_i),
      .s_last_i     (s_axis_tlast_i),
      .hold_i       (init_busy),
      .clip_erase_i (clip_erase),
      .snap_load_o  (snap_load),
      .snap_parity_o(snap_parity),
      .slot_start_o (slot_start),
      .slot_o       (slot),
      .rec_o        (rec),
      .buf_release_i(buf_release),
      .ev_o         (in_ev)
  );

  // Detection lanes
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    bhr_lane u_lane (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .slot_start_i(slot_start[lane]),
        .slot_i      (slot[lane]),
        .rec_i       (rec[lane]),
        .snap_i      (snap),
        .win_valid_o (win_valid[lane]),
        .win_o       (win[lane]),
        .llr_valid_o (llr_valid[lane]),
        .llr_idx_o   (llr_idx[lane]),
        .llr_o       (llr[lane])
    );
  end

  // Reorder and output
  bhr_merge u_merge (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .win_valid_i  (win_valid),
      .win_i        (win),
      .llr_valid_i  (llr_valid),
      .llr_idx_i    (llr_idx),
      .llr_i        (llr),
      .buf_release_o(buf_release),
      .m_valid_o    (m_axis_tvalid_o),
      .m_ready_i    (m_axis_tready_i),
      .m_data_o     (m_axis_tdata_o),
      .m_user_o     (m_axis_tuser_o),
      .m_last_o     (m_axis_tlast_o),
      .cand_valid_o (cand_valid),
      .cand_o       (cand)
  );

  // Adaptation
  bhr_rls u_rls (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .cand_valid_i(cand_valid),
      .cand_i      (cand),
      .cfg_i       (rls_cfg),
      .hold_i      (update_hold),
      .select_i    (entry_select),
      .dirty_i     (entry_dirty),
      .owner_i     (entry_owner),
      .src_read_o  (source_read),
      .src_addr_o  (source_addr),
      .src_state_i (source_state),
      .wb_valid_o  (wb_valid),
      .wb_pattern_o(wb_pattern),
      .wb_tag_o    (wb_tag),
      .wb_state_o  (wb_state),
      .inflight_o  (inflight),
      .end_valid_o (sector_end),
      .end_tag_o   (sector_end_tag),
      .ev_o        (rls_ev)
  );

endmodule
