// bihamr-DDNP equalizer top level

`include "bhr_assert.svh"

module bhr_jeq
  import bhr_jeq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                 s_axis_tvalid_i,
    output logic                 s_axis_tready_o,
    input  logic [S_TDATA_W-1:0] s_axis_tdata_i,
    input  logic [    TAG_W-1:0] s_axis_tuser_i,
    input  logic                 s_axis_tlast_i,

    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
    output logic [M_TDATA_W-1:0] m_axis_tdata_o,
    output logic [    LANES-1:0] m_axis_tkeep_o,
    output logic [M_TUSER_W-1:0] m_axis_tuser_o,
    output logic                 m_axis_tlast_o,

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

  logic rst_sync_n;
  logic rst_n;

  // Intake to the framing, configurations, registers and LMS
  logic take;
  logic [SLOT_W-1:0] take_slot;
  logic [TAG_W-1:0] take_tag;
  logic lost;
  logic slot_free;
  logic [SLOT_W-1:0] slot_next;

  // Intake to the timing loop and interpolators
  jeq_sector_t head;
  logic head_valid;
  jeq_sector_t next;
  logic next_valid;
  logic pop;
  logic [READERS-1:0][WINDOW_ADDR_W-1:0] keep;
  jeq_out_t [READERS-1:0][WINDOW_DEPTH-1:0] window;

  // Placement and interpolation
  jeq_hdr_t place_hdr;
  jeq_instants_t [READERS-1:0] place_instants;
  jeq_end_t place_end;
  jeq_hdr_t [READERS-1:0] interp_hdr;
  jeq_u_lanes_t [READERS-1:0] interp_u;
  jeq_end_t [READERS-1:0] interp_end;

  // Filter, LMS and Viterbi
  jeq_coefs_t coef;
  jeq_hdr_t fir_hdr;
  jeq_y_lanes_t fir_y;
  jeq_out_lanes_t fir_out;
  jeq_end_t fir_end;
  jeq_decision_t decision;
  jeq_lms_err_t lms_err;
  jeq_taps_t taps;

  // Framing to the timing loop and registers
  logic mark_valid;
  logic [SLOT_W-1:0] mark_slot;
  logic [GROUP_W-1:0] mark_group;
  logic report_valid;
  jeq_report_t report;

  // Registers to the configurations and LMS
  jeq_cfg_t live_cfg;
  logic tap_write;
  logic [$clog2(TAPS_TOTAL)-1:0] tap_index;
  jeq_tap_t tap_value;
  logic tap_wait;

  // Configuration read ports
  logic [SLOT_W-1:0] timing_cfg_slot;
  jeq_cfg_t timing_cfg;
  logic [SLOT_W-1:0] vit_cfg_slot;
  jeq_cfg_t vit_cfg;
  logic [SLOT_W-1:0] lms_cfg_slot;
  jeq_cfg_t lms_cfg;
  logic [SLOT_W-1:0] frame_cfg_slot;
  jeq_cfg_t frame_cfg;

  // Synchronize the reset release
  bhr_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // Hold the block in reset while the input is low
  // The synchronizer's flops take a reset only on an edge of rst_ni or of the clock, so an input
  // held low from power-up left them, and every check of the block, at an unknown value until
  // the first clock edge. The AND asserts the block's reset from the input itself, and the
  // release still comes through the synchronizer.
  assign rst_n = rst_sync_n && rst_ni;

  // Take the samples
  bhr_jeq_intake u_intake (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .s_valid_i   (s_axis_tvalid_i),
      .s_ready_o   (s_axis_tready_o),
      .s_data_i    (s_axis_tdata_i),
      .s_user_i    (s_axis_tuser_i),
      .s_last_i    (s_axis_tlast_i),
      .slot_free_i (slot_free),
      .slot_next_i (slot_next),
      .take_o      (take),
      .take_slot_o (take_slot),
      .take_tag_o  (take_tag),
      .lost_o      (lost),
      .head_o      (head),
      .head_valid_o(head_valid),
      .next_o      (next),
      .next_valid_o(next_valid),
      .pop_i       (pop),
      .keep_i      (keep),
      .window_o    (window)
  );

  // Place the symbol instants
  bhr_jeq_timing u_timing (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .head_i          (head),
      .head_valid_i    (head_valid),
      .next_i          (next),
      .next_valid_i    (next_valid),
      .pop_o           (pop),
      .keep_o          (keep),
      .cfg_slot_o      (timing_cfg_slot),
      .cfg_i           (timing_cfg),
      .place_hdr_o     (place_hdr),
      .place_instants_o(place_instants),
      .place_end_o     (place_end),
      .fir_hdr_i       (fir_hdr),
      .fir_y_i         (fir_y),
      .dec_i           (decision),
      .mark_valid_i    (mark_valid),
      .mark_slot_i     (mark_slot),
      .mark_group_i    (mark_group)
  );

  // Interpolate each reader
  for (genvar reader = 0; reader < READERS; reader++) begin : g_interp
    bhr_jeq_interp #(
        .Reader(reader)
    ) u_interp (
        .clk_i     (clk_i),
        .rst_ni    (rst_n),
        .hdr_i     (place_hdr),
        .instants_i(place_instants),
        .end_i     (place_end),
        .window_i  (window),
        .hdr_o     (interp_hdr[reader]),
        .u_o       (interp_u[reader]),
        .end_o     (interp_end[reader])
    );
  end

  // Filter both readers
  bhr_jeq_fir u_fir (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .hdr_i (interp_hdr[0]),
      .u_i   (interp_u),
      .end_i (interp_end[0]),
      .coef_i(coef),
      .hdr_o (fir_hdr),
      .y_o   (fir_y),
      .out_o (fir_out),
      .end_o (fir_end)
  );

  // Adapt the taps
  bhr_jeq_lms u_lms (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .hdr_i      (interp_hdr[0]),
      .u_i        (interp_u),
      .coef_o     (coef),
      .err_i      (lms_err),
      .cfg_slot_o (lms_cfg_slot),
      .cfg_i      (lms_cfg),
      .tap_write_i(tap_write),
      .tap_index_i(tap_index),
      .tap_value_i(tap_value),
      .tap_wait_o (tap_wait),
      .take_i     (take),
      .take_slot_i(take_slot),
      .taps_o     (taps)
  );

  // Decide the bits
  bhr_jeq_vit u_vit (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .hdr_i     (fir_hdr),
      .y_i       (fir_y),
      .out_i     (fir_out),
      .end_i     (fir_end),
      .cfg_slot_o(vit_cfg_slot),
      .cfg_i     (vit_cfg),
      .decision_o(decision)
  );

  // Find the mark and send the data
  bhr_jeq_frame u_frame (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .decision_i     (decision),
      .cfg_slot_o     (frame_cfg_slot),
      .cfg_i          (frame_cfg),
      .take_i         (take),
      .take_slot_i    (take_slot),
      .slot_free_o    (slot_free),
      .slot_next_o    (slot_next),
      .mark_valid_o   (mark_valid),
      .mark_slot_o    (mark_slot),
      .mark_group_o   (mark_group),
      .lms_err_o      (lms_err),
      .report_valid_o (report_valid),
      .report_o       (report),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tlast_o (m_axis_tlast_o)
  );

  // Hold the sector configurations
  bhr_jeq_cfg u_cfg (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .capture_i     (take),
      .capture_slot_i(take_slot),
      .capture_tag_i (take_tag),
      .live_i        (live_cfg),
      .timing_slot_i (timing_cfg_slot),
      .timing_cfg_o  (timing_cfg),
      .vit_slot_i    (vit_cfg_slot),
      .vit_cfg_o     (vit_cfg),
      .lms_slot_i    (lms_cfg_slot),
      .lms_cfg_o     (lms_cfg),
      .frame_slot_i  (frame_cfg_slot),
      .frame_cfg_o   (frame_cfg)
  );

  // Serve the registers
  bhr_jeq_csr u_csr (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .paddr_i       (paddr_i),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .take_i        (take),
      .lost_i        (lost),
      .live_o        (live_cfg),
      .report_valid_i(report_valid),
      .report_i      (report),
      .tap_write_o   (tap_write),
      .tap_index_o   (tap_index),
      .tap_value_o   (tap_value),
      .tap_wait_i    (tap_wait),
      .taps_i        (taps)
  );

  // Reader 2's interpolator runs in step with reader 1's, so its records are not used
  logic unused_records;
  assign unused_records = ^{interp_hdr[1], interp_end[1]};

  // Check the two readers stay in step
  `BHR_ASSERT(ReadersInStep_A, interp_hdr[1] == interp_hdr[0] && interp_end[1] == interp_end[0],
              clk_i, rst_n)

endmodule
