// Coefficient bank

`include "bhr_assert.svh"

module bhr_coef
  import bhr_pkg::*;
#(
    localparam int unsigned Parities = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input bhr_bank_cfg_t cfg_i,
    input bhr_bank_cmd_t cmd_i,

    input  logic                           req_valid_i,
    input  bhr_bank_req_t                  req_i,
    output logic                           req_done_o,
    output logic                           req_err_o,
    output logic          [APB_DATA_W-1:0] rdata_o,

    input logic bank_pending_i,

    output logic       [NPAT-1:0] entry_dirty_o,
    output logic       [NPAT-1:0] entry_select_o,
    output bhr_owner_t [NPAT-1:0] entry_owner_o,

    input  logic       snap_load_i,
    input  logic       snap_parity_i,
    input  bhr_dpctl_t dpctl_i,
    output bhr_snap_t  snap_o       [Parities],

    input  logic              status_valid_i,
    output logic              status_ready_o,
    input  bhr_status_t       status_i,
    output logic        [2:0] status_level_o,

    input logic             start_valid_i,
    input logic [TAG_W-1:0] start_tag_i,
    input logic             end_valid_i,
    input logic [TAG_W-1:0] end_tag_i,
    input logic             inflight_i,

    output logic hold_o,

    input  logic                     src_read_i,
    input  logic           [PAT_W:0] src_addr_i,
    output bhr_rls_state_t           src_state_o,

    input logic                       wb_valid_i,
    input logic           [PAT_W-1:0] wb_pattern_i,
    input logic           [TAG_W-1:0] wb_tag_i,
    input bhr_rls_state_t             wb_state_i,

    output logic         init_busy_o,
    output logic         init_done_o,
    output logic         busy_o,
    output bhr_coef_ev_t ev_o
);

  localparam int unsigned Copies = 2;
  localparam int unsigned AddrW = PAT_W + 1;
  localparam int unsigned Tags = 2 ** TAG_W;
  localparam bhr_owner_t OwnerFirmware = '{fw: 1'b1, tag: '0};

  // Conversion sideband: destination and requester
  typedef struct packed {
    logic fw;
    logic [Copies-1:0] copies;
    logic [PAT_W-1:0] pattern;
  } conv_side_t;

  // Entry state
  logic [NPAT-1:0] select_q, select_d;
  logic [NPAT-1:0] dirty_q, dirty_d;
  bhr_owner_t [NPAT-1:0] owner_q, owner_d;
  logic [NPAT-1:0] firmware;

  // Detector coefficients of both copies, and the snapshots
  bhr_det_t [NPAT-1:0] det_q[Copies];
  bhr_det_t [NPAT-1:0] active_det;
  bhr_snap_t snap_q[Parities];

  // Initialization pass
  logic pass_busy;
  logic pass_writing;
  logic pass_finish;
  logic done_q;
  logic pass_write;
  logic [AddrW-1:0] pass_addr;
  bhr_rls_state_t pass_state;
  logic pass_convert;

  // Firmware access
  logic access_read;
  logic [AddrW-1:0] access_read_addr;
  logic access_take;
  logic [PAT_W-1:0] access_take_pattern;
  logic access_took;
  logic access_write;
  logic [AddrW-1:0] access_write_addr;
  bhr_rls_state_t access_write_state;
  logic access_converted;
  logic access_idle;

  // Sector updates
  logic [PAT_W-1:0] src_pattern;
  bhr_owner_t wb_owner;

  // RAM ports
  logic ram_we;
  logic [AddrW-1:0] ram_waddr;
  bhr_rls_state_t ram_wstate;
  logic ram_re;
  logic [AddrW-1:0] ram_raddr;
  // verilator lint_off UNUSEDSIGNAL // bits above the RLS state are padding
  logic [COEF_RAM_W-1:0] ram_rdata;
  // verilator lint_on UNUSEDSIGNAL
  bhr_rls_state_t ram_rstate;

  // Converter ports
  logic conv_valid;
  bhr_rls_state_t conv_state;
  conv_side_t conv_side;
  logic conv_out_valid;
  conv_side_t conv_out_side;
  bhr_det_t conv_out_det;
  logic [Tags-1:0] conv_tag_busy;
  logic conv_busy;
  logic conv_out_active;
  logic conv_out_sector;

  // Sectors in the block and the status queue
  logic [LIVE_W-1:0] status_wait;
  logic live_any;
  logic status_push;
  logic status_full;
  logic status_head_valid;
  logic status_head_waits;
  bhr_status_t status_head;
  logic status_ready;
  logic status_apply;
  logic [NPAT-1:0] status_hit;
  logic [NPAT-1:0] commit;
  logic [NPAT-1:0] clear;
  logic [NPAT-1:0] discard;
  bhr_coef_ev_t ev_d, ev_q;

  // Count the entries a pass discards
  function automatic logic [PAT_W:0] count_ones(input logic [NPAT-1:0] bits);
    logic [PAT_W:0] count;
    count = '0;
    for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
      count = count + (PAT_W + 1)'(bits[pattern]);
    end
    return count;
  endfunction

  // Load the bank after reset and on command
  bhr_coef_init u_init (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (cmd_i.init),
      .cfg_i        (cfg_i),
      .busy_o       (pass_busy),
      .writing_o    (pass_writing),
      .finish_o     (pass_finish),
      .write_o      (pass_write),
      .write_addr_o (pass_addr),
      .write_state_o(pass_state),
      .convert_o    (pass_convert)
  );

  // Serve bank window accesses
  always_comb begin
    for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
      firmware[pattern] = owner_q[pattern].fw;
    end
  end

  bhr_coef_access u_access (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (req_valid_i),
      .req_i         (req_i),
      .req_done_o    (req_done_o),
      .req_err_o     (req_err_o),
      .rdata_o       (rdata_o),
      .hold_i        (pass_busy),
      .select_i      (select_q),
      .dirty_i       (dirty_q),
      .firmware_i    (firmware),
      .inflight_i    (inflight_i),
      .read_o        (access_read),
      .read_addr_o   (access_read_addr),
      .read_state_i  (ram_rstate),
      .take_o        (access_take),
      .take_pattern_o(access_take_pattern),
      .took_o        (access_took),
      .write_o       (access_write),
      .write_addr_o  (access_write_addr),
      .write_state_o (access_write_state),
      .converted_i   (access_converted),
      .idle_o        (access_idle)
  );

  assign wb_owner = '{fw: 1'b0, tag: wb_tag_i};

  // Select the writer of the RAM and the converter
  // The rules of issue keep the three writers apart, which OneWriter_A checks.
  always_comb begin
    ram_we = pass_write || wb_valid_i || access_write;
    ram_waddr = access_write_addr;
    ram_wstate = access_write_state;
    conv_valid = access_write;
    conv_side = '{fw: 1'b1, copies: '0, pattern: access_write_addr[PAT_W-1:0]};
    conv_side.copies[access_write_addr[AddrW-1]] = 1'b1;

    if (pass_write) begin
      ram_waddr  = pass_addr;
      ram_wstate = pass_state;
      conv_valid = pass_convert;
      conv_side  = '{fw: 1'b0, copies: '1, pattern: pass_addr[PAT_W-1:0]};
    end else if (wb_valid_i) begin
      ram_waddr = {!select_q[wb_pattern_i], wb_pattern_i};
      ram_wstate = wb_state_i;
      conv_valid = 1'b1;
      conv_side = '{fw: 1'b0, copies: '0, pattern: wb_pattern_i};
      conv_side.copies[!select_q[wb_pattern_i]] = 1'b1;
    end
    conv_state = ram_wstate;
  end

  // Share the read port between update sources and firmware
  assign src_pattern = src_addr_i[PAT_W-1:0];
  assign ram_re = access_read || src_read_i;
  assign ram_raddr = src_read_i ? src_addr_i : access_read_addr;

  bhr_ram_1r1w #(
      .DEPTH(Copies * NPAT),
      .WIDTH(COEF_RAM_W)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(COEF_RAM_W'(ram_wstate)),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  assign ram_rstate  = ram_rdata[RLS_STATE_W-1:0];
  assign src_state_o = ram_rstate;

  // Convert written entries into detector coefficients
  bhr_coef_conv #(
      .SIDE_W($bits(conv_side_t))
  ) u_conv (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (conv_valid),
      .state_i   (conv_state),
      .side_i    (conv_side),
      .sector_i  (wb_valid_i),
      .tag_i     (wb_tag_i),
      .valid_o   (conv_out_valid),
      .side_o    (conv_out_side),
      .det_o     (conv_out_det),
      .tag_busy_o(conv_tag_busy),
      .busy_o    (conv_busy)
  );

  assign access_converted = conv_out_valid && conv_out_side.fw;
  assign conv_out_active  = conv_out_side.copies[select_q[conv_out_side.pattern]];
  assign conv_out_sector  = conv_out_valid && !conv_out_side.fw && conv_out_side.copies != '1;

  // Land converted coefficients in the named copies
  always_ff @(posedge clk_i) begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
        if (conv_out_valid && conv_out_side.copies[copy] &&
            conv_out_side.pattern == PAT_W'(pattern)) begin
          det_q[copy][pattern] <= conv_out_det;
        end
      end
    end
  end

  // Count the sectors of each tag between start and end
  bhr_coef_live u_live (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(start_valid_i),
      .start_tag_i  (start_tag_i),
      .end_valid_i  (end_valid_i),
      .end_tag_i    (end_tag_i),
      .query_tag_i  (status_i.tag),
      .query_wait_o (status_wait),
      .any_o        (live_any)
  );

  // Queue sector statuses with the sectors each must wait for
  assign status_ready_o = !status_full && !pass_busy;
  assign status_push = status_valid_i && status_ready_o;

  bhr_coef_status u_status (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (status_push),
      .status_i    (status_i),
      .wait_i      (status_wait),
      .full_o      (status_full),
      .end_valid_i (end_valid_i),
      .end_tag_i   (end_tag_i),
      .head_valid_o(status_head_valid),
      .head_waits_o(status_head_waits),
      .head_o      (status_head),
      .pop_i       (status_apply),
      .level_o     (status_level_o)
  );

  // Hold update issue while the head status is ready, and apply it once nothing is in flight
  assign status_ready = status_head_valid && !status_head_waits && !bank_pending_i;
  assign status_apply = status_ready && !inflight_i;
  assign hold_o = pass_busy || bank_pending_i || status_ready;

  // Apply statuses and commands, take entries for firmware, record sector updates
  always_comb begin
    for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
      status_hit[pattern] = status_apply && dirty_q[pattern] && !owner_q[pattern].fw &&
          owner_q[pattern].tag == status_head.tag;
      commit[pattern] = (status_hit[pattern] && status_head.pass) ||
          (cmd_i.fw_commit && dirty_q[pattern] && owner_q[pattern].fw);
      clear[pattern] = status_hit[pattern] ||
          ((cmd_i.fw_commit || cmd_i.fw_discard) && dirty_q[pattern] && owner_q[pattern].fw);

      select_d[pattern] = select_q[pattern] ^ commit[pattern];
      dirty_d[pattern] = dirty_q[pattern] && !clear[pattern];
      owner_d[pattern] = owner_q[pattern];

      if (access_take && access_take_pattern == PAT_W'(pattern)) begin
        dirty_d[pattern] = 1'b1;
        owner_d[pattern] = OwnerFirmware;
      end
      if (wb_valid_i && wb_pattern_i == PAT_W'(pattern)) begin
        dirty_d[pattern] = 1'b1;
        owner_d[pattern] = wb_owner;
      end
      if (pass_finish) begin
        select_d[pattern] = 1'b0;
        dirty_d[pattern]  = 1'b0;
        owner_d[pattern]  = OwnerFirmware;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
      dirty_q  <= '0;
      owner_q  <= {NPAT{OwnerFirmware}};
    end else begin
      select_q <= select_d;
      dirty_q  <= dirty_d;
      owner_q  <= owner_d;
    end
  end

  // Register the event pulses
  always_comb begin
    for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
      discard[pattern] = dirty_q[pattern] && !owner_q[pattern].fw;
    end
    ev_d.status_applied = status_apply && |status_hit;
    ev_d.status_dropped = status_apply && !(|status_hit);
    ev_d.fw_took_entry  = access_took;
    ev_d.discarded      = pass_finish ? count_ones(discard) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else begin
      ev_q <= ev_d;
    end
  end

  // Remember that a pass has ended since reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else if (pass_finish) begin
      done_q <= 1'b1;
    end
  end

  // Take a snapshot of the active coefficients
  always_comb begin
    for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
      active_det[pattern] = det_q[select_q[pattern]][pattern];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned parity = 0; parity < Parities; parity++) begin
      if (snap_load_i && snap_parity_i == parity[0]) begin
        snap_q[parity].ctl <= dpctl_i;
        snap_q[parity].det <= active_det;
      end
    end
  end

  assign snap_o = snap_q;
  assign entry_dirty_o = dirty_q;
  assign entry_select_o = select_q;
  assign entry_owner_o = owner_q;
  assign init_busy_o = pass_busy;
  assign init_done_o = done_q && !pass_busy;
  assign busy_o = live_any || inflight_i;
  assign ev_o = ev_q;

  // Check the bank rules
  `BHR_ASSERT_KNOWN(CommandKnown_A, cmd_i)
  `BHR_ASSERT_KNOWN(SnapLoadKnown_A, snap_load_i)
  `BHR_ASSERT_KNOWN(StatusValidKnown_A, status_valid_i)
  `BHR_ASSERT(ReadyLowDuringPass_A, pass_busy |-> !status_ready_o)
  `BHR_ASSERT(SnapshotOutsidePass_A, snap_load_i |-> !pass_busy)
  `BHR_ASSERT(CommandOutsideAccess_A, cmd_i != '0 |-> access_idle && !req_valid_i)
  `BHR_ASSERT_KNOWN(WriteBackKnown_A, wb_valid_i)
  `BHR_ASSERT_KNOWN(SourceReadKnown_A, src_read_i)
  `BHR_ASSERT_KNOWN(InFlightKnown_A, inflight_i)
  `BHR_ASSERT_KNOWN(PendingKnown_A, bank_pending_i)
  `BHR_ASSERT(UpdateOutsidePassWrites_A, wb_valid_i |-> !pass_writing)
  `BHR_ASSERT(UpdateNotTaken_A, !(wb_valid_i && access_take && wb_pattern_i == access_take_pattern))
  `BHR_ASSERT(OneWriter_A, $onehot0({pass_write, wb_valid_i, access_write}))
  `BHR_ASSERT(NoReadCollision_A, !(src_read_i && access_read))
  `BHR_ASSERT(SourceReadOnlyIssued_A, src_read_i |-> !hold_o)
  `BHR_ASSERT(SourceCopy_A,
              src_read_i |-> src_addr_i[PAT_W] == (select_q[src_pattern] ^ dirty_q[src_pattern]))
  `BHR_ASSERT(WriterOwnsEntry_A,
              wb_valid_i && dirty_q[wb_pattern_i] |-> owner_q[wb_pattern_i] == wb_owner)
  `BHR_ASSERT(StatusWithNothingInFlight_A, |status_hit |-> !inflight_i && !bank_pending_i)
  `BHR_ASSERT(StatusOutsideAccess_A, status_apply |-> access_idle && !access_take)
  `BHR_ASSERT(StatusAfterConversion_A,
              status_apply |-> !conv_tag_busy[status_head.tag] && !conv_out_sector && !wb_valid_i)
  `BHR_ASSERT(PassEndsDrained_A, pass_finish |-> !conv_busy)
  `BHR_ASSERT(NoRamCollision_A, !(ram_we && ram_re && ram_waddr == ram_raddr))
  `BHR_ASSERT(ActiveRamOnlyByPass_A,
              ram_we && !pass_write |-> ram_waddr[AddrW-1] != select_q[ram_waddr[PAT_W-1:0]])
  `BHR_ASSERT(ActiveDetOnlyByPass_A,
              conv_out_valid && conv_out_side.copies != '1 |-> !conv_out_active)
  `BHR_ASSERT(BothCopiesOnlyByPass_A, conv_out_valid && conv_out_side.copies == '1 |-> pass_busy)

  for (genvar pattern = 0; pattern < NPAT; pattern++) begin : g_entry_check
    // Check that commits and rollbacks touch only entries of the named owner
    `BHR_ASSERT(FlipOnlyByOwner_A,
                !pass_finish && select_d[pattern] != select_q[pattern] |->
                dirty_q[pattern] &&
                (cmd_i.fw_commit && owner_q[pattern].fw ||
                 status_apply && status_head.pass && !owner_q[pattern].fw &&
                 owner_q[pattern].tag == status_head.tag))
    `BHR_ASSERT(CleanOnlyByOwner_A,
                !pass_finish && dirty_q[pattern] && !dirty_d[pattern] |->
                (cmd_i.fw_commit || cmd_i.fw_discard) && owner_q[pattern].fw ||
                status_apply && !owner_q[pattern].fw && owner_q[pattern].tag == status_head.tag)
  end

`ifndef SYNTHESIS
  // Track written words so that no read returns reset garbage
  logic [Copies*NPAT-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (ram_we) begin
      written_q[ram_waddr] <= 1'b1;
    end
  end

  `BHR_ASSERT(ReadOnlyWritten_A, ram_re |-> written_q[ram_raddr])
`endif

endmodule
