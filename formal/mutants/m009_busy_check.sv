// Bank busy after reset, for mutant m009

module m009_busy_check
  import bhr_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input bhr_bank_cfg_t cfg_i,
    input bhr_bank_cmd_t cmd_i,

    input logic          req_valid_i,
    input bhr_bank_req_t req_i,
    input logic          bank_pending_i,

    input logic       snap_load_i,
    input logic       snap_parity_i,
    input bhr_dpctl_t dpctl_i,

    input logic        status_valid_i,
    input bhr_status_t status_i,

    input logic             start_valid_i,
    input logic [TAG_W-1:0] start_tag_i,
    input logic             end_valid_i,
    input logic [TAG_W-1:0] end_tag_i,
    input logic             inflight_i,

    input logic           src_read_i,
    input logic [PAT_W:0] src_addr_i,

    input logic                       wb_valid_i,
    input logic           [PAT_W-1:0] wb_pattern_i,
    input logic           [TAG_W-1:0] wb_tag_i,
    input bhr_rls_state_t             wb_state_i
);

  logic init_busy;

  bhr_coef u_coef (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .cmd_i         (cmd_i),
      .req_valid_i   (req_valid_i),
      .req_i         (req_i),
      .req_done_o    (),
      .req_err_o     (),
      .rdata_o       (),
      .bank_pending_i(bank_pending_i),
      .entry_dirty_o (),
      .entry_select_o(),
      .entry_owner_o (),
      .snap_load_i   (snap_load_i),
      .snap_parity_i (snap_parity_i),
      .dpctl_i       (dpctl_i),
      .snap_o        (),
      .status_valid_i(status_valid_i),
      .status_ready_o(),
      .status_i      (status_i),
      .status_level_o(),
      .start_valid_i (start_valid_i),
      .start_tag_i   (start_tag_i),
      .end_valid_i   (end_valid_i),
      .end_tag_i     (end_tag_i),
      .inflight_i    (inflight_i),
      .hold_o        (),
      .src_read_i    (src_read_i),
      .src_addr_i    (src_addr_i),
      .src_state_o   (),
      .wb_valid_i    (wb_valid_i),
      .wb_pattern_i  (wb_pattern_i),
      .wb_tag_i      (wb_tag_i),
      .wb_state_i    (wb_state_i),
      .init_busy_o   (init_busy),
      .init_done_o   (),
      .busy_o        (),
      .ev_o          ()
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
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Check the bank is busy in the first two cycles after reset
  // The property names only the cycles up to two after a reset, and every reset leads to the
  // same state, so the bounded run from one reset covers every trace.
  always_comb begin
    if (rst_ni && since_q < 2'd2) begin
      assert (init_busy);
    end
  end

endmodule
