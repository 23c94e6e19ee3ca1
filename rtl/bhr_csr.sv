// APB register block

`include "bhr_assert.svh"

module bhr_csr
  import bhr_pkg::*;
  import bhr_csr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,  // verilator lint_off SYNCASYNCNET // disable iff of the assertions samples the reset

    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    output logic          clip_erase_o,
    output bhr_dpctl_t    dpctl_o,
    output bhr_bank_cfg_t bank_cfg_o,
    output bhr_bank_cmd_t bank_cmd_o,
    output bhr_rls_cfg_t  rls_cfg_o,

    output logic                           bank_req_valid_o,
    output logic                           bank_pending_o,
    output bhr_bank_req_t                  bank_req_o,
    input  logic                           bank_req_done_i,
    input  logic                           bank_req_err_i,
    input  logic          [APB_DATA_W-1:0] bank_rdata_i,

    input logic         [NPAT-1:0] entry_dirty_i,
    input logic         [NPAT-1:0] entry_select_i,
    input bhr_owner_t   [NPAT-1:0] entry_owner_i,
    input logic                    init_busy_i,
    input logic                    init_done_i,
    input logic                    busy_i,
    input logic         [     2:0] status_level_i,
    input bhr_in_ev_t              in_ev_i,
    input bhr_coef_ev_t            coef_ev_i,
    input bhr_rls_ev_t             rls_ev_i,

    input logic      cand_valid_i,
    input bhr_cand_t cand_i
);

  localparam int unsigned StrobeWidth = APB_DATA_W / 8;

  typedef enum logic [1:0] {
    BANK_IDLE     = 2'd0,
    BANK_REQUEST  = 2'd1,
    BANK_COMPLETE = 2'd2
  } bank_state_e;

  typedef struct packed {
    logic train_en;
    logic dd_en;
    logic [FORGET_K_W-1:0] forget_k;
    logic [APPMAG_W-1:0] threshold;
    logic [MARGIN_W-1:0] margin;
  } adapt_ctrl_t;

  // Transfer
  bhr_csr_dec_t dec;
  logic access;
  logic complete;
  logic reg_write;
  logic [APB_DATA_W-1:0] strobe_mask;
  bhr_csr_word_u write_image;
  bhr_csr_word_u reg_image;
  bhr_csr_word_u entry_image;
  logic [APB_ADDR_W-1:0] read_addr_q;
  logic [REG_IDX_W-1:0] read_index;
  logic [PAT_W-1:0] read_pattern;

  // Bank window access
  bank_state_e bank_state_q;
  bank_state_e bank_state_d;
  logic bank_start;
  bhr_bank_req_t bank_req_q;
  bhr_bank_req_t bank_req_d;
  logic [APB_DATA_W-1:0] bank_rdata_q;
  logic bank_err_q;
  logic took_pending_q;
  logic fw_took;

  // Registers
  logic clip_erase_q;
  logic clip_erase_d;
  bhr_dpctl_t dpctl_q;
  bhr_dpctl_t dpctl_d;
  bhr_bank_cfg_t bank_cfg_q;
  bhr_bank_cfg_t bank_cfg_d;
  adapt_ctrl_t adapt_ctrl_q;
  adapt_ctrl_t adapt_ctrl_d;
  logic [RLS_P_W-1:0] p_limit_q;
  logic [RLS_P_W-1:0] p_limit_d;
  logic [VAR_W-1:0] var_floor_q;
  logic [VAR_W-1:0] var_floor_d;
  logic [VAR_W-1:0] var_ceil_q;
  logic [VAR_W-1:0] var_ceil_d;
  logic [APPMAG_W-1:0] low_thresh_q;
  logic [APPMAG_W-1:0] low_thresh_d;
  bhr_csr_errors_t errors_q;
  bhr_csr_errors_t errors_d;
  bhr_csr_errors_t errors_set;
  bhr_csr_errors_t errors_clear;

  // Statistics
  logic cmd_write;
  logic clear_stats;
  bhr_csr_counts_t counts;
  logic [APB_DATA_W-1:0] pattern_count;
  bhr_csr_quality_fig_t quality;

  // Ignore APB protection and events that no register counts
  logic unused_inputs;
  assign unused_inputs = ^{
      pprot_i,
      in_ev_i.tag,
      in_ev_i.sector_start,
      in_ev_i.sector_end,
      coef_ev_i.status_applied,
      read_addr_q[APB_ADDR_W-1:REG_PAGE_W],
      read_addr_q[WORD_LSB-1:0]
  };

  // Decode the transfer
  // The access phase is gated by the synchronized reset itself, not by a flop behind it, so that
  // an access whose setup phase fell in reset completes in the first cycle out of reset. The
  // path from the reset synchronizer to pready_o is therefore a data path.
  assign dec = csr_decode(paddr_i, pwrite_i);
  assign access = psel_i && penable_i && rst_ni;
  assign complete = access && (dec.target != TGT_BANK || bank_state_q == BANK_COMPLETE);

  // Capture the read address
  // APB holds the address from the setup phase, so the read multiplexers are steered by this
  // copy and only the data path runs through them in the access cycle. It has no reset, so that
  // an access whose setup phase fell in reset still reads the right word.
  always_ff @(posedge clk_i) begin
    read_addr_q <= paddr_i;
  end

  assign read_index   = read_addr_q[WORD_LSB+:REG_IDX_W];
  assign read_pattern = read_addr_q[WORD_LSB+:PAT_W];

  // Forward bank window accesses
  // The request is issued from the setup phase, or once the initialization pass ends, and held
  // until done. The transfer completes in the cycle after done.
  assign bank_start   = psel_i && dec.target == TGT_BANK && !init_busy_i;

  always_comb begin
    bank_state_d = bank_state_q;
    bank_req_d   = bank_req_q;
    unique case (bank_state_q)
      BANK_IDLE: begin
        if (bank_start) begin
          bank_state_d = BANK_REQUEST;
          bank_req_d = '{
              write: dec.write,
              active: dec.active,
              pattern: dec.pattern,
              field: dec.field,
              wdata: dec.write ? pwdata_i : '0,
              wstrb: dec.write ? pstrb_i : '0
          };
        end
      end
      BANK_REQUEST: begin
        if (bank_req_done_i) begin
          bank_state_d = BANK_COMPLETE;
        end
      end
      BANK_COMPLETE: begin
        if (complete || !psel_i) begin
          bank_state_d = BANK_IDLE;
        end
      end
      default: bank_state_d = BANK_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_state_q <= BANK_IDLE;
      bank_req_q   <= '0;
      bank_rdata_q <= '0;
      bank_err_q   <= 1'b0;
    end else begin
      bank_state_q <= bank_state_d;
      bank_req_q   <= bank_req_d;
      if (bank_state_q == BANK_REQUEST && bank_req_done_i) begin
        bank_rdata_q <= bank_rdata_i;
        bank_err_q   <= bank_req_err_i;
      end
    end
  end

  assign bank_req_valid_o = (bank_state_q == BANK_REQUEST);
  assign bank_req_o = bank_req_q;
  assign bank_pending_o = (bank_state_q != BANK_IDLE);

  // Hold a taken entry until the write completes
  // The bank reports the take in its read cycle, but FW_TOOK_COUNT counts the completing cycle of
  // the transfer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      took_pending_q <= 1'b0;
    end else if (complete && dec.target == TGT_BANK) begin
      took_pending_q <= 1'b0;
    end else if (coef_ev_i.fw_took_entry) begin
      took_pending_q <= 1'b1;
    end
  end

  assign fw_took = complete && dec.target == TGT_BANK && took_pending_q;

  // Read the addressed word
  always_comb begin
    reg_image = '0;
    case (read_index)
      REG_ID: reg_image.raw = ID_VALUE;
      REG_CTRL: reg_image.ctrl.clip_erase = clip_erase_q;
      REG_LLR_SCALE: begin
        reg_image.llr_scale.sa = dpctl_q.sa;
        reg_image.llr_scale.so = dpctl_q.so;
      end
      REG_PR_TARGET: begin
        reg_image.pr_target.g0 = bank_cfg_q.g0;
        reg_image.pr_target.g1 = bank_cfg_q.g1;
        reg_image.pr_target.g2 = bank_cfg_q.g2;
      end
      REG_INIT_VAR: reg_image.init_var.init_var = bank_cfg_q.init_var;
      REG_INIT_DELTA: reg_image.raw = bank_cfg_q.init_delta;
      REG_STATUS: begin
        reg_image.status.init_busy = init_busy_i;
        reg_image.status.level = status_level_i;
        reg_image.status.init_done = init_done_i;
        reg_image.status.busy = busy_i;
      end
      REG_ERROR: reg_image.error.errors = errors_q;
      REG_FRAMING_COUNT: reg_image.raw = counts.framing;
      REG_DROPPED_STATUS_COUNT: reg_image.raw = counts.dropped_status;
      REG_FW_TOOK_COUNT: reg_image.raw = counts.fw_took;
      REG_ADAPT_CTRL: begin
        reg_image.adapt_ctrl.train_en = adapt_ctrl_q.train_en;
        reg_image.adapt_ctrl.dd_en = adapt_ctrl_q.dd_en;
        reg_image.adapt_ctrl.forget_k = adapt_ctrl_q.forget_k;
        reg_image.adapt_ctrl.threshold = adapt_ctrl_q.threshold;
        reg_image.adapt_ctrl.margin = adapt_ctrl_q.margin;
      end
      REG_P_LIMIT: reg_image.raw = p_limit_q;
      REG_VAR_FLOOR: reg_image.var_limit.value = var_floor_q;
      REG_VAR_CEIL: reg_image.var_limit.value = var_ceil_q;
      REG_QUALITY_CTRL: reg_image.quality_ctrl.low_thresh = low_thresh_q;
      REG_QUALITY: begin
        reg_image.quality.tag   = quality.tag;
        reg_image.quality.valid = quality.valid;
        reg_image.quality.mean  = quality.mean;
      end
      REG_QUALITY_LOW: reg_image.quality_count.count = quality.low;
      REG_QUALITY_BITS: reg_image.quality_count.count = quality.bits;
      REG_DIVERGE_COUNT: reg_image.raw = counts.diverge;
      REG_OWNER_SKIP_COUNT: reg_image.raw = counts.owner_skip;
      REG_HOLD_SKIP_COUNT: reg_image.raw = counts.hold_skip;
      REG_DISCARD_COUNT: reg_image.raw = counts.discard;
      REG_ERASED_COUNT: reg_image.raw = counts.erased;
      REG_CLIP_COUNT: reg_image.raw = counts.clip;
      REG_SECTOR_COUNT: reg_image.raw = counts.sector;
      default: ;
    endcase
  end

  always_comb begin
    entry_image = '0;
    entry_image.entry_state.dirty = entry_dirty_i[read_pattern];
    entry_image.entry_state.select = entry_select_i[read_pattern];
    entry_image.entry_state.owner_fw = entry_owner_i[read_pattern].fw;
    entry_image.entry_state.owner_tag = entry_owner_i[read_pattern].tag;
  end

  // Merge write data by byte strobe
  always_comb begin
    for (int byte_idx = 0; byte_idx < StrobeWidth; byte_idx++) begin
      strobe_mask[byte_idx*8+:8] = {8{pstrb_i[byte_idx]}};
    end
  end

  assign write_image = (pwdata_i & strobe_mask) | (reg_image & ~strobe_mask);
  assign reg_write   = complete && dec.write && dec.target == TGT_REG;

  // Update control registers
  always_comb begin
    clip_erase_d = clip_erase_q;
    dpctl_d = dpctl_q;
    bank_cfg_d = bank_cfg_q;
    adapt_ctrl_d = adapt_ctrl_q;
    p_limit_d = p_limit_q;
    var_floor_d = var_floor_q;
    var_ceil_d = var_ceil_q;
    low_thresh_d = low_thresh_q;
    if (reg_write) begin
      case (dec.index)
        REG_CTRL: clip_erase_d = write_image.ctrl.clip_erase;
        REG_LLR_SCALE: begin
          dpctl_d.sa = write_image.llr_scale.sa;
          dpctl_d.so = write_image.llr_scale.so;
        end
        REG_PR_TARGET: begin
          bank_cfg_d.g0 = write_image.pr_target.g0;
          bank_cfg_d.g1 = write_image.pr_target.g1;
          bank_cfg_d.g2 = write_image.pr_target.g2;
        end
        REG_INIT_VAR: bank_cfg_d.init_var = write_image.init_var.init_var;
        REG_INIT_DELTA: bank_cfg_d.init_delta = write_image.raw;
        REG_ADAPT_CTRL: begin
          adapt_ctrl_d.train_en = write_image.adapt_ctrl.train_en;
          adapt_ctrl_d.dd_en = write_image.adapt_ctrl.dd_en;
          adapt_ctrl_d.forget_k = write_image.adapt_ctrl.forget_k;
          adapt_ctrl_d.threshold = write_image.adapt_ctrl.threshold;
          adapt_ctrl_d.margin = write_image.adapt_ctrl.margin;
        end
        REG_P_LIMIT: p_limit_d = write_image.raw;
        REG_VAR_FLOOR: var_floor_d = write_image.var_limit.value;
        REG_VAR_CEIL: var_ceil_d = write_image.var_limit.value;
        REG_QUALITY_CTRL: low_thresh_d = write_image.quality_ctrl.low_thresh;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_erase_q <= CTRL_CLIP_ERASE_RESET;
      dpctl_q <= '{sa: SA_RESET, so: SO_RESET};
      bank_cfg_q <= '{
          g0: PR_G0_RESET,
          g1: PR_G1_RESET,
          g2: PR_G2_RESET,
          init_var: INIT_VAR_RESET,
          init_delta: INIT_DELTA_RESET
      };
      adapt_ctrl_q <= '{
          train_en: TRAIN_EN_RESET,
          dd_en: DD_EN_RESET,
          forget_k: FORGET_K_RESET,
          threshold: THRESHOLD_RESET,
          margin: MARGIN_RESET
      };
      p_limit_q <= P_LIMIT_RESET;
      var_floor_q <= VAR_FLOOR_RESET;
      var_ceil_q <= VAR_CEIL_RESET;
      low_thresh_q <= LOW_THRESH_RESET;
    end else begin
      clip_erase_q <= clip_erase_d;
      dpctl_q <= dpctl_d;
      bank_cfg_q <= bank_cfg_d;
      adapt_ctrl_q <= adapt_ctrl_d;
      p_limit_q <= p_limit_d;
      var_floor_q <= var_floor_d;
      var_ceil_q <= var_ceil_d;
      low_thresh_q <= low_thresh_d;
    end
  end

  assign clip_erase_o = clip_erase_q;
  assign dpctl_o = dpctl_q;
  assign bank_cfg_o = bank_cfg_q;

  // Drive the adaptation controls
  // These are live values. The adaptation unit captures them at the first output transfer of a
  // sector.
  assign rls_cfg_o = '{
          train_en: adapt_ctrl_q.train_en,
          dd_en: adapt_ctrl_q.dd_en,
          forget_k: adapt_ctrl_q.forget_k,
          threshold: adapt_ctrl_q.threshold,
          margin: adapt_ctrl_q.margin,
          p_limit: p_limit_q,
          var_floor: var_floor_q,
          var_ceil: var_ceil_q,
          delta: bank_cfg_q.init_delta
      };

  // Pulse commands
  // A command acts in the cycle its write completes, so the pulses come from the access phase.
  // CMD reads as zero, so its write image is the strobed write data.
  assign cmd_write = reg_write && dec.index == REG_CMD;
  assign bank_cmd_o.init = cmd_write && write_image.cmd.init;
  assign bank_cmd_o.fw_commit = cmd_write && write_image.cmd.fw_commit;
  assign bank_cmd_o.fw_discard = cmd_write && write_image.cmd.fw_discard;
  assign clear_stats = cmd_write && write_image.cmd.clear_stats;

  // Hold sticky errors
  // A set in the cycle of its clear wins, so that no event is lost.
  assign errors_set = '{
          divergence: rls_ev_i.diverge,
          overlength: in_ev_i.overlength,
          training_change: in_ev_i.training_change,
          tag_change: in_ev_i.tag_change
      };

  assign errors_clear = pwdata_i[$bits(
      bhr_csr_errors_t
  )-1:0] & strobe_mask[$bits(
      bhr_csr_errors_t
  )-1:0];

  always_comb begin
    errors_d = errors_q;
    if (reg_write && dec.index == REG_ERROR) begin
      errors_d = errors_d & ~errors_clear;
    end
    errors_d = errors_d | errors_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      errors_q <= '0;
    end else begin
      errors_q <= errors_d;
    end
  end

  // Count events
  bhr_csr_stats u_stats (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_stats),
      .in_ev_i        (in_ev_i),
      .coef_ev_i      (coef_ev_i),
      .rls_ev_i       (rls_ev_i),
      .fw_took_i      (fw_took),
      .sector_end_i   (cand_valid_i && cand_i.last),
      .pattern_index_i(read_addr_q[WORD_LSB+:PATTERN_COUNT_IDX_W]),
      .pattern_count_o(pattern_count),
      .counts_o       (counts)
  );

  // Measure sector quality
  bhr_csr_quality u_quality (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cand_valid_i(cand_valid_i),
      .cand_i      (cand_i),
      .low_thresh_i(low_thresh_q),
      .quality_o   (quality)
  );

  // Drive the completion
  always_comb begin
    pready_o  = complete;
    pslverr_o = 1'b0;
    prdata_o  = '0;
    if (complete) begin
      unique case (dec.target)
        TGT_NONE:   pslverr_o = 1'b1;
        TGT_REG:    prdata_o = dec.write ? '0 : reg_image;
        TGT_ENTRY: prdata_o = entry_image;
        TGT_PCOUNT: prdata_o = pattern_count;
        TGT_BANK: begin
          pslverr_o = bank_err_q;
          prdata_o  = (dec.write || bank_err_q) ? '0 : bank_rdata_q;
        end
        default:    ;
      endcase
    end
  end

  // Check the map
  `BHR_ASSERT_INIT(SkipCountsFollow_A,
                   SKIP_COUNT_BASE == PATTERN_COUNT_BASE + APB_ADDR_W'(4 * NPAT))

  // Check the APB protocol
  `BHR_ASSERT_KNOWN(SelectKnown_A, psel_i)
  `BHR_ASSERT(ControlKnown_A, psel_i |-> !$isunknown({paddr_i, pwrite_i, penable_i}))
  `BHR_ASSERT(WriteDataKnown_A, psel_i && pwrite_i |-> !$isunknown({pwdata_i, pstrb_i}))
  `BHR_ASSERT(EnableSelected_A, penable_i |-> psel_i)
  `BHR_ASSERT(EnableAfterSetup_A, $rose(penable_i) |-> $past(psel_i && !penable_i))
  `BHR_ASSERT(SetupThenAccess_A, psel_i && !penable_i |=> psel_i && penable_i && $stable(paddr_i)
                                 && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i))
  `BHR_ASSERT(WaitHolds_A, psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable
                           (paddr_i) && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i))
  `BHR_ASSERT(EnableDropsAfterReady_A, penable_i && pready_o |=> !penable_i)

  // Check completion
  `BHR_ASSERT(RegisterNoWait_A, psel_i && penable_i && $past(psel_i && !penable_i)
                                && dec.target != TGT_BANK |-> pready_o)
  `BHR_ASSERT(ReadAddressHeld_A, access |-> read_addr_q == paddr_i)

  // Check the bank request handshake
  `BHR_ASSERT_KNOWN(DoneKnown_A, bank_req_done_i)
  `BHR_ASSERT(RequestHeld_A, bank_req_valid_o && !bank_req_done_i |=> bank_req_valid_o && $stable
                             (bank_req_o))
  `BHR_ASSERT(DoneWithRequest_A, bank_req_done_i |-> bank_req_valid_o)
  `BHR_ASSERT(ErrorWithDone_A, bank_req_err_i |-> bank_req_done_i)
  `BHR_ASSERT(NoBankError_A, bank_req_done_i |-> !bank_req_err_i)
  `BHR_ASSERT(RequestAfterInit_A, $rose(bank_req_valid_o) |-> !$past(init_busy_i))
  `BHR_ASSERT(RequestInTransfer_A, bank_req_valid_o |-> psel_i && dec.target == TGT_BANK)
  `BHR_ASSERT(
      RequestMapped_A,
      bank_req_valid_o |-> bank_req_o.field <= FLD_P22 && !(bank_req_o.write && bank_req_o.active))
  `BHR_ASSERT(PendingUntilComplete_A,
              bank_pending_o && !(complete && dec.target == TGT_BANK) |=> bank_pending_o)
  `BHR_ASSERT(PendingFromSetup_A, !bank_pending_o && bank_start |=> bank_pending_o)

  // Check the take of an entry
  `BHR_ASSERT_KNOWN(TookKnown_A, coef_ev_i.fw_took_entry)
  `BHR_ASSERT(
      TookInWrite_A,
      coef_ev_i.fw_took_entry |-> bank_state_q != BANK_IDLE && bank_req_q.write && !took_pending_q)
  `BHR_ASSERT(TookBeforeComplete_A,
              coef_ev_i.fw_took_entry |-> !(complete && dec.target == TGT_BANK))

  // Cover access kinds
  `BHR_COVER(BankWaitsForInit_C, access && dec.target == TGT_BANK && init_busy_i)
  `BHR_COVER(ErrorSetAndClear_C, |errors_set && reg_write && dec.index == REG_ERROR)
  `BHR_COVER(ClearStats_C, clear_stats)
  `BHR_COVER(FirmwareTook_C, fw_took)

endmodule
