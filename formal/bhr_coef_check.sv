// Bank status proof harness

`include "bhr_assert.svh"

module bhr_coef_check
  import bhr_pkg::*;
#(
    localparam int unsigned Parities = 2
) (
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
    input bhr_rls_state_t             wb_state_i,

    output logic                  status_ready_o,
    output logic                  hold_o,
    output logic                  req_done_o,
    output logic                  init_busy_o,
    output logic                  pass_writing_o,
    output logic       [NPAT-1:0] entry_dirty_o,
    output logic       [NPAT-1:0] entry_select_o,
    output bhr_owner_t [NPAT-1:0] entry_owner_o,

    output logic commit_o,
    output logic rollback_o,
    output logic fw_commit_o,
    output logic pass_override_o,
    output logic apply_after_end_o,
    output logic apply_next_o,
    output logic apply_waits_o,
    output logic queue_full_o
);

  localparam int unsigned Tags = 2 ** TAG_W;
  localparam int unsigned LevelW = $clog2(STATUS_DEPTH + 1);
  localparam int unsigned ConvStages = 4;
  localparam int unsigned SinceW = 3;
  localparam logic [SinceW-1:0] SinceIdle = '1;
  localparam logic [LIVE_W-1:0] LiveMax = '1;
  localparam int unsigned Entries = 2 * NPAT;

  // Encodings of the access and pass states
  localparam logic [2:0] AccIdle = 3'd0;
  localparam logic [2:0] AccRead = 3'd1;
  localparam logic [2:0] AccModify = 3'd2;
  localparam logic [2:0] AccWrite = 3'd3;
  localparam logic [2:0] AccConvert = 3'd4;
  localparam logic [2:0] AccRespond = 3'd5;
  localparam logic [2:0] AccRelease = 3'd6;
  localparam logic [1:0] PassIdle = 2'd0;
  localparam logic [1:0] PassDrain = 2'd2;
  localparam logic [1:0] PassIssue = 2'd3;

  // Conversion sideband, as the bank lays it out
  typedef struct packed {
    logic fw;
    logic [1:0] copies;
    logic [PAT_W-1:0] pattern;
  } side_t;

  // Unit under test
  logic req_err;
  logic [APB_DATA_W-1:0] rdata;
  bhr_snap_t snap[Parities];
  logic [2:0] status_level;
  bhr_rls_state_t src_state;
  logic init_done;
  logic busy;
  bhr_coef_ev_t ev;

  bhr_coef u_coef (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .cmd_i         (cmd_i),
      .req_valid_i   (req_valid_i),
      .req_i         (req_i),
      .req_done_o    (req_done_o),
      .req_err_o     (req_err),
      .rdata_o       (rdata),
      .bank_pending_i(bank_pending_i),
      .entry_dirty_o (entry_dirty_o),
      .entry_select_o(entry_select_o),
      .entry_owner_o (entry_owner_o),
      .snap_load_i   (snap_load_i),
      .snap_parity_i (snap_parity_i),
      .dpctl_i       (dpctl_i),
      .snap_o        (snap),
      .status_valid_i(status_valid_i),
      .status_ready_o(status_ready_o),
      .status_i      (status_i),
      .status_level_o(status_level),
      .start_valid_i (start_valid_i),
      .start_tag_i   (start_tag_i),
      .end_valid_i   (end_valid_i),
      .end_tag_i     (end_tag_i),
      .inflight_i    (inflight_i),
      .hold_o        (hold_o),
      .src_read_i    (src_read_i),
      .src_addr_i    (src_addr_i),
      .src_state_o   (src_state),
      .wb_valid_i    (wb_valid_i),
      .wb_pattern_i  (wb_pattern_i),
      .wb_tag_i      (wb_tag_i),
      .wb_state_i    (wb_state_i),
      .init_busy_o   (init_busy_o),
      .init_done_o   (init_done),
      .busy_o        (busy),
      .ev_o          (ev)
  );

  // Name the internal signals the properties speak of
  logic apply;
  logic pass_finish;
  logic pass_write;
  logic pass_convert;
  logic ram_we;
  logic [PAT_W:0] ram_waddr;
  logic [2:0] access_state;
  bhr_bank_req_t access_req;
  logic access_shadow;
  logic [1:0] pass_state;
  logic [PAT_W:0] pass_index;
  logic [PAT_W:0] pass_addr;
  logic pass_last;
  logic [ConvStages-1:0] conv_valid;
  side_t conv_side[ConvStages];

  assign apply = u_coef.status_apply;
  assign pass_finish = u_coef.pass_finish;
  assign pass_write = u_coef.pass_write;
  assign pass_convert = u_coef.pass_convert;
  assign pass_writing_o = u_coef.pass_writing;
  assign ram_we = u_coef.ram_we;
  assign ram_waddr = u_coef.ram_waddr;
  assign access_state = u_coef.u_access.state_q;
  assign access_req = u_coef.u_access.req_q;
  assign access_shadow = u_coef.u_access.shadow_q;
  assign pass_state = u_coef.u_init.state_q;
  assign pass_index = u_coef.u_init.index_q;
  assign pass_addr = u_coef.u_init.addr_q;
  assign pass_last = u_coef.u_init.last_q;

  always_comb begin
    for (int unsigned stage = 0; stage < ConvStages - 1; stage++) begin
      conv_valid[stage] = u_coef.u_conv.valid_q[stage];
      conv_side[stage]  = u_coef.u_conv.side_q[stage];
    end
    conv_valid[ConvStages-1] = u_coef.u_conv.valid_out_q;
    conv_side[ConvStages-1]  = u_coef.u_conv.side_out_q;
  end

  // Count the live sectors of each tag
  logic [LIVE_W-1:0] live_q[Tags];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '{default: '0};
    end else begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        live_q[tag] <= live_q[tag] + LIVE_W'(start_valid_i && start_tag_i == TAG_W'(tag)) -
            LIVE_W'(end_valid_i && end_tag_i == TAG_W'(tag));
      end
    end
  end

  // Queue the accepted statuses with the sectors each still waits for
  // A status waits for the sectors of its tag that started before it was accepted and had not
  // ended by then. Sectors of one tag end in the order they started, so these are the next ends
  // of the tag.
  logic accept;
  logic [LIVE_W-1:0] accept_owed;
  logic [LevelW-1:0] level_q;
  logic [LevelW-1:0] kept;
  bhr_status_t queued_q[STATUS_DEPTH];
  logic [LIVE_W-1:0] owed_q[STATUS_DEPTH];
  logic [LIVE_W-1:0] owed_now[STATUS_DEPTH];
  bhr_status_t head;
  logic head_clear;

  assign accept = status_valid_i && status_ready_o;
  assign accept_owed = live_q[status_i.tag] - LIVE_W'(end_valid_i && end_tag_i == status_i.tag);
  assign kept = level_q - LevelW'(apply);
  assign head = queued_q[0];
  assign head_clear = owed_q[0] == '0;

  always_comb begin
    for (int unsigned slot = 0; slot < STATUS_DEPTH; slot++) begin
      owed_now[slot] = owed_q[slot];
      if (end_valid_i && end_tag_i == queued_q[slot].tag && owed_q[slot] != '0) begin
        owed_now[slot] = owed_q[slot] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      level_q <= kept + LevelW'(accept);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < STATUS_DEPTH; slot++) begin
      if (apply && slot + 1 < STATUS_DEPTH) begin
        queued_q[slot] <= queued_q[slot+1];
        owed_q[slot]   <= owed_now[slot+1];
      end else begin
        queued_q[slot] <= queued_q[slot];
        owed_q[slot]   <= owed_now[slot];
      end
      if (accept && LevelW'(slot) == kept) begin
        queued_q[slot] <= status_i;
        owed_q[slot]   <= accept_owed;
      end
    end
  end

  // Count cycles since the last write-back, and follow the conversions of the pass
  logic [SinceW-1:0] since_wb_q;
  logic [ConvStages-1:0] pass_conv_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_wb_q  <= SinceIdle;
      pass_conv_q <= '0;
    end else begin
      if (wb_valid_i) begin
        since_wb_q <= SinceW'(1);
      end else if (since_wb_q != SinceIdle) begin
        since_wb_q <= since_wb_q + 1'b1;
      end
      pass_conv_q <= {pass_conv_q[ConvStages-2:0], pass_convert};
    end
  end

  // Keep the entry state and the request handshake of the last cycle
  logic checked_q;
  logic [NPAT-1:0] select_q;
  logic [NPAT-1:0] dirty_q;
  logic [NPAT-1:0] flip_allowed_q;
  logic [NPAT-1:0] clean_allowed_q;
  logic [NPAT-1:0] flip_allowed;
  logic [NPAT-1:0] clean_allowed;
  logic req_valid_q;
  logic req_done_q;
  logic apply_q;

  always_comb begin
    for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
      logic own_status;
      logic own_firmware;
      own_status = apply && !entry_owner_o[pattern].fw && entry_owner_o[pattern].tag == head.tag;
      own_firmware = entry_owner_o[pattern].fw;
      flip_allowed[pattern] = pass_finish || entry_dirty_o[pattern] &&
          (cmd_i.fw_commit && own_firmware || own_status && head.pass);
      clean_allowed[pattern] = pass_finish || entry_dirty_o[pattern] &&
          ((cmd_i.fw_commit || cmd_i.fw_discard) && own_firmware || own_status);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q <= 1'b0;
      req_valid_q <= 1'b0;
      req_done_q <= 1'b0;
      apply_q <= 1'b0;
    end else begin
      checked_q <= 1'b1;
      req_valid_q <= req_valid_i;
      req_done_q <= req_done_o;
      apply_q <= apply;
    end
  end

  always_ff @(posedge clk_i) begin
    select_q <= entry_select_o;
    dirty_q <= entry_dirty_o;
    flip_allowed_q <= flip_allowed;
    clean_allowed_q <= clean_allowed;
  end

  // Name the checks
  logic flip_owned;
  logic clean_owned;
  logic apply_clear;
  logic apply_ended;
  logic apply_in_order;
  logic ready_exact;
  logic events_exact;
  logic active_ram_by_pass;
  logic active_det_by_pass;
  logic head_ready;
  logic hold_exact;
  logic apply_exact;

  assign flip_owned = !checked_q || ((entry_select_o ^ select_q) & ~flip_allowed_q) == '0;
  assign clean_owned = !checked_q || ((dirty_q & ~entry_dirty_o) & ~clean_allowed_q) == '0;
  assign apply_clear = !apply || !inflight_i && !bank_pending_i;
  assign apply_ended = !apply || level_q != '0 && head_clear;
  assign apply_in_order = !apply || level_q != '0 && u_coef.status_head == head;
  assign ready_exact = status_ready_o == (level_q != LevelW'(STATUS_DEPTH) && !init_busy_o);
  assign events_exact = ev.status_applied || ev.status_dropped ? apply_q : !apply_q;
  assign head_ready = level_q != '0 && head_clear && !bank_pending_i;
  assign hold_exact = hold_o == (init_busy_o || bank_pending_i || head_ready);
  assign apply_exact = apply == (head_ready && !inflight_i);
  assign active_ram_by_pass = !ram_we ||
      ram_waddr[PAT_W] != entry_select_o[ram_waddr[PAT_W-1:0]] || pass_write;
  assign active_det_by_pass = !conv_valid[ConvStages-1] ||
      !conv_side[ConvStages-1].copies[entry_select_o[conv_side[ConvStages-1].pattern]] ||
      pass_conv_q[ConvStages-1];

  // Invariants behind the properties
  // The properties hold by induction once the queue, the live counts, the access, the pass and
  // the converter are tied to the harness. Each clause is an invariant of the unchanged RTL.
  logic queue_exact;
  logic live_exact;
  logic access_held;
  logic access_shadow_named;
  logic pass_consistent;
  logic pass_after_update;
  logic [ConvStages-1:0] conv_named;
  logic [2:0] firmware_conversions;

  always_comb begin
    queue_exact = u_coef.u_status.level_q == level_q && level_q <= LevelW'(STATUS_DEPTH);
    for (int unsigned slot = 0; slot < STATUS_DEPTH; slot++) begin
      if (LevelW'(slot) < level_q) begin
        queue_exact = queue_exact && u_coef.u_status.entry_q[slot] == queued_q[slot] &&
            u_coef.u_status.wait_q[slot] == owed_q[slot];
      end
    end

    live_exact = 1'b1;
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      live_exact = live_exact && u_coef.u_live.live_q[tag] == live_q[tag];
    end

    access_held = access_state <= AccRelease;
    if (access_state >= AccRead && access_state <= AccRespond) begin
      access_held = access_held && req_valid_q && !req_done_q &&
          pass_state == PassIdle && !u_coef.u_init.write_q;
    end
    if (access_state == AccWrite || access_state == AccConvert) begin
      access_held = access_held && access_req.write;
    end
    access_shadow_named = !(access_state >= AccModify && access_state <= AccConvert &&
        access_req.write) || access_shadow == !entry_select_o[access_req.pattern];

    pass_consistent = pass_last == (pass_addr == (PAT_W + 1)'(Entries - 1)) &&
        (pass_state != PassDrain || pass_index <= (PAT_W + 1)'(INIT_DRAIN - 1));
    if (u_coef.u_init.write_q) begin
      pass_consistent = pass_consistent && pass_index == pass_addr + 1'b1 &&
          pass_state == (pass_addr == (PAT_W + 1)'(Entries - 1) ? PassIdle : PassIssue);
    end
    pass_after_update = since_wb_q > SinceW'(ConvStages + 1) ||
        (pass_state != PassIssue || pass_index < (PAT_W + 1)'(since_wb_q)) &&
        (!u_coef.u_init.write_q || pass_addr < (PAT_W + 1)'(since_wb_q));

    firmware_conversions = '0;
    for (int unsigned stage = 0; stage < ConvStages; stage++) begin
      side_t side;
      side = conv_side[stage];
      firmware_conversions = firmware_conversions +
          3'(conv_valid[stage] && !pass_conv_q[stage] && side.fw);
      if (pass_conv_q[stage]) begin
        conv_named[stage] = conv_valid[stage] && side.copies == 2'b11 && !side.fw;
      end else if (conv_valid[stage]) begin
        conv_named[stage] = side.copies == (entry_select_o[side.pattern] ? 2'b01 : 2'b10);
        if (side.fw) begin
          conv_named[stage] = conv_named[stage] && access_state == AccConvert &&
              side.pattern == access_req.pattern;
        end else begin
          conv_named[stage] = conv_named[stage] && since_wb_q <= SinceW'(stage + 1) &&
              !entry_owner_o[side.pattern].fw;
        end
      end else begin
        conv_named[stage] = 1'b1;
      end
    end
  end

  // Report the corners to a testbench
  logic [NPAT-1:0] head_hits;
  logic [NPAT-1:0] firmware_owned;

  always_comb begin
    for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
      firmware_owned[pattern] = entry_owner_o[pattern].fw;
      head_hits[pattern] = entry_dirty_o[pattern] && !entry_owner_o[pattern].fw &&
          entry_owner_o[pattern].tag == head.tag;
    end
  end

  logic accept_q;
  logic end_clears_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b0;
      end_clears_q <= 1'b0;
    end else begin
      accept_q <= accept && level_q == '0;
      end_clears_q <= level_q != '0 && owed_q[0] == LIVE_W'(1) && owed_now[0] == '0 && !apply;
    end
  end

  assign commit_o = apply && head.pass && head_hits != '0;
  assign rollback_o = apply && !head.pass && head_hits != '0;
  assign fw_commit_o = cmd_i.fw_commit && (entry_dirty_o & firmware_owned) != '0;
  assign pass_override_o = pass_finish && entry_dirty_o != '0;
  assign apply_after_end_o = apply && end_clears_q;
  assign apply_next_o = apply && accept_q;
  assign apply_waits_o = level_q != '0 && head_clear && !bank_pending_i && inflight_i;
  assign queue_full_o = level_q == LevelW'(STATUS_DEPTH);

  // Contract of the rest of the block
  logic command_outside_access;
  logic request_pending;
  logic request_held;
  logic update_in_flight;
  logic update_outside_pass;
  logic update_owner;
  logic sector_started;
  logic live_room;

  assign command_outside_access = cmd_i == '0 || !bank_pending_i;
  assign request_pending = !req_valid_i || bank_pending_i;
  assign request_held = !req_valid_q || req_done_q || req_valid_i;
  assign update_in_flight = inflight_i || !wb_valid_i && since_wb_q > SinceW'(ConvStages);
  assign update_outside_pass = !wb_valid_i || !pass_writing_o;
  assign update_owner = !wb_valid_i || !entry_dirty_o[wb_pattern_i] ||
      !entry_owner_o[wb_pattern_i].fw && entry_owner_o[wb_pattern_i].tag == wb_tag_i;
  assign sector_started = !end_valid_i || live_q[end_tag_i] != '0;
  assign live_room = !start_valid_i || live_q[start_tag_i] != LiveMax ||
      end_valid_i && end_tag_i == start_tag_i;

`ifdef FORMAL
  // Start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (command_outside_access);
      assume (request_pending);
      assume (request_held);
      assume (update_in_flight);
      assume (update_outside_pass);
      assume (update_owner);
      assume (sector_started);
      assume (live_room);
    end
  end

  // Check the status and copy rules, and the invariants behind them
  always_comb begin
    if (rst_ni) begin
      assert (flip_owned);
      assert (clean_owned);
      assert (apply_clear);
      assert (apply_ended);
      assert (apply_in_order);
      assert (ready_exact);
      assert (events_exact);
      assert (hold_exact);
      assert (apply_exact);
      assert (active_ram_by_pass);
      assert (active_det_by_pass);
      assert (queue_exact);
      assert (live_exact);
      assert (access_held);
      assert (access_shadow_named);
      assert (pass_consistent);
      assert (pass_after_update);
      assert (conv_named == '1);
      assert (firmware_conversions <= 3'd1);
    end
  end

  // Reach each status outcome
  always_comb begin
    if (rst_ni) begin
      cover (commit_o);
      cover (rollback_o);
      cover (fw_commit_o);
      cover (pass_override_o);
      cover (apply_after_end_o);
      cover (apply_next_o);
      cover (apply_waits_o);
      cover (queue_full_o);
    end
  end
`else
  `BHR_ASSUME(CommandOutsideAccess_M, command_outside_access)
  `BHR_ASSUME(RequestPending_M, request_pending)
  `BHR_ASSUME(RequestHeld_M, request_held)
  `BHR_ASSUME(UpdateInFlight_M, update_in_flight)
  `BHR_ASSUME(UpdateOutsidePass_M, update_outside_pass)
  `BHR_ASSUME(UpdateOwner_M, update_owner)
  `BHR_ASSUME(SectorStarted_M, sector_started)
  `BHR_ASSUME(LiveRoom_M, live_room)

  `BHR_ASSERT(FlipOwned_A, flip_owned)
  `BHR_ASSERT(CleanOwned_A, clean_owned)
  `BHR_ASSERT(ApplyClear_A, apply_clear)
  `BHR_ASSERT(ApplyEnded_A, apply_ended)
  `BHR_ASSERT(ApplyInOrder_A, apply_in_order)
  `BHR_ASSERT(ReadyExact_A, ready_exact)
  `BHR_ASSERT(EventsExact_A, events_exact)
  `BHR_ASSERT(HoldExact_A, hold_exact)
  `BHR_ASSERT(ApplyExact_A, apply_exact)
  `BHR_ASSERT(ActiveRamByPass_A, active_ram_by_pass)
  `BHR_ASSERT(ActiveDetByPass_A, active_det_by_pass)
  `BHR_ASSERT(QueueExact_A, queue_exact)
  `BHR_ASSERT(LiveExact_A, live_exact)
  `BHR_ASSERT(AccessHeld_A, access_held)
  `BHR_ASSERT(AccessShadow_A, access_shadow_named)
  `BHR_ASSERT(PassConsistent_A, pass_consistent)
  `BHR_ASSERT(PassAfterUpdate_A, pass_after_update)
  `BHR_ASSERT(ConversionNamed_A, conv_named == '1)
  `BHR_ASSERT(OneAccessConversion_A, firmware_conversions <= 3'd1)

  `BHR_COVER(Commit_C, commit_o)
  `BHR_COVER(Rollback_C, rollback_o)
  `BHR_COVER(FirmwareCommit_C, fw_commit_o)
  `BHR_COVER(PassOverride_C, pass_override_o)
  `BHR_COVER(ApplyAfterEnd_C, apply_after_end_o)
  `BHR_COVER(ApplyNext_C, apply_next_o)
  `BHR_COVER(ApplyWaits_C, apply_waits_o)
  `BHR_COVER(QueueFull_C, queue_full_o)
`endif

endmodule
