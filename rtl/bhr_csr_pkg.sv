// Register map

package bhr_csr_pkg;

  import bhr_pkg::*;

  // Identifier and version
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4248_5201;

  // Address regions
  // The register page holds 64 words at 0x000 and the pattern counters 64 words at 0x100,
  // UPDATE_COUNT below SKIP_COUNT. The bank windows fill 0x1000 to 0x1FFF, the active copy in
  // the upper half, and ENTRY_STATE holds one word per pattern at 0x2000.
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned REG_IDX_W = 6;
  localparam int unsigned REG_PAGE_W = WORD_LSB + REG_IDX_W;
  localparam int unsigned PATTERN_COUNT_IDX_W = PAT_W + 1;
  localparam int unsigned PATTERN_COUNT_PAGE_W = WORD_LSB + PATTERN_COUNT_IDX_W;
  localparam logic [APB_ADDR_W-1:0] PATTERN_COUNT_BASE = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] SKIP_COUNT_BASE = 16'h0180;
  localparam int unsigned NPATTERN_COUNT = 2 * NPAT;
  localparam int unsigned WINDOW_W = 12;
  localparam logic [APB_ADDR_W-1:0] WINDOW_BASE = 16'h1000;
  localparam int unsigned WINDOW_ACTIVE_BIT = 11;
  localparam int unsigned WINDOW_PATTERN_LSB = 6;
  localparam int unsigned ENTRY_STATE_W = WORD_LSB + PAT_W;
  localparam logic [APB_ADDR_W-1:0] ENTRY_STATE_BASE = 16'h2000;

  // Register words
  typedef enum logic [REG_IDX_W-1:0] {
    REG_ID                   = 6'h00,
    REG_CTRL                 = 6'h01,
    REG_LLR_SCALE            = 6'h02,
    REG_PR_TARGET            = 6'h03,
    REG_INIT_VAR             = 6'h04,
    REG_INIT_DELTA           = 6'h05,
    REG_CMD                  = 6'h06,
    REG_STATUS               = 6'h07,
    REG_ERROR                = 6'h08,
    REG_FRAMING_COUNT        = 6'h09,
    REG_DROPPED_STATUS_COUNT = 6'h0A,
    REG_FW_TOOK_COUNT        = 6'h0B,
    REG_ADAPT_CTRL           = 6'h0C,
    REG_P_LIMIT              = 6'h0D,
    REG_VAR_FLOOR            = 6'h0E,
    REG_VAR_CEIL             = 6'h0F,
    REG_QUALITY_CTRL         = 6'h10,
    REG_QUALITY              = 6'h11,
    REG_QUALITY_LOW          = 6'h12,
    REG_QUALITY_BITS         = 6'h13,
    REG_DIVERGE_COUNT        = 6'h14,
    REG_OWNER_SKIP_COUNT     = 6'h15,
    REG_HOLD_SKIP_COUNT      = 6'h16,
    REG_DISCARD_COUNT        = 6'h17,
    REG_ERASED_COUNT         = 6'h18,
    REG_CLIP_COUNT           = 6'h19,
    REG_SECTOR_COUNT         = 6'h1A
  } bhr_csr_reg_e;

  // Access of a register word
  typedef enum logic [2:0] {
    ACC_NONE = 3'd0,
    ACC_RO   = 3'd1,
    ACC_RW   = 3'd2,
    ACC_WO   = 3'd3,
    ACC_W1C  = 3'd4
  } bhr_csr_access_e;

  function automatic bhr_csr_access_e reg_access(logic [REG_IDX_W-1:0] index);
    bhr_csr_access_e access;
    case (index)
      REG_ID, REG_STATUS, REG_FRAMING_COUNT, REG_DROPPED_STATUS_COUNT, REG_FW_TOOK_COUNT,
          REG_QUALITY, REG_QUALITY_LOW, REG_QUALITY_BITS, REG_DIVERGE_COUNT, REG_OWNER_SKIP_COUNT,
          REG_HOLD_SKIP_COUNT, REG_DISCARD_COUNT, REG_ERASED_COUNT, REG_CLIP_COUNT,
          REG_SECTOR_COUNT: begin
        access = ACC_RO;
      end
      REG_CTRL, REG_LLR_SCALE, REG_PR_TARGET, REG_INIT_VAR, REG_INIT_DELTA, REG_ADAPT_CTRL,
          REG_P_LIMIT, REG_VAR_FLOOR, REG_VAR_CEIL, REG_QUALITY_CTRL: begin
        access = ACC_RW;
      end
      REG_CMD:   access = ACC_WO;
      REG_ERROR: access = ACC_W1C;
      default:   access = ACC_NONE;
    endcase
    return access;
  endfunction

  // Register layouts
  typedef struct packed {
    logic [APB_DATA_W-2:0] reserved;
    logic clip_erase;
  } bhr_csr_ctrl_t;

  typedef struct packed {
    logic [7:0] reserved1;
    logic [SO_W-1:0] so;
    logic [15-SA_W:0] reserved0;
    logic [SA_W-1:0] sa;
  } bhr_csr_llr_scale_t;

  typedef struct packed {
    logic [7:0] reserved;
    logic signed [SAMPLE_W-1:0] g2;
    logic signed [SAMPLE_W-1:0] g1;
    logic signed [SAMPLE_W-1:0] g0;
  } bhr_csr_pr_target_t;

  typedef struct packed {
    logic [APB_DATA_W-VAR_W-1:0] reserved;
    logic [VAR_W-1:0] init_var;
  } bhr_csr_init_var_t;

  typedef struct packed {
    logic [APB_DATA_W-5:0] reserved;
    logic clear_stats;
    logic fw_discard;
    logic fw_commit;
    logic init;
  } bhr_csr_cmd_t;

  typedef struct packed {
    logic [APB_DATA_W-7:0] reserved;
    logic busy;
    logic init_done;
    logic [2:0] level;
    logic init_busy;
  } bhr_csr_status_t;

  typedef struct packed {
    logic divergence;
    logic overlength;
    logic training_change;
    logic tag_change;
  } bhr_csr_errors_t;

  typedef struct packed {
    logic [APB_DATA_W-$bits(bhr_csr_errors_t)-1:0] reserved;
    bhr_csr_errors_t errors;
  } bhr_csr_error_t;

  typedef struct packed {
    logic [APB_DATA_W-TAG_W-4:0] reserved;
    logic [TAG_W-1:0] owner_tag;
    logic owner_fw;
    logic select;
    logic dirty;
  } bhr_csr_entry_state_t;

  typedef struct packed {
    logic [APB_DATA_W-MARGIN_W-17:0] reserved2;
    logic [MARGIN_W-1:0] margin;
    logic [15-APPMAG_W-8:0] reserved1;
    logic [APPMAG_W-1:0] threshold;
    logic [FORGET_K_W-1:0] forget_k;
    logic [1:0] reserved0;
    logic dd_en;
    logic train_en;
  } bhr_csr_adapt_ctrl_t;

  typedef struct packed {
    logic [APB_DATA_W-VAR_W-1:0] reserved;
    logic [VAR_W-1:0] value;
  } bhr_csr_var_limit_t;

  typedef struct packed {
    logic [APB_DATA_W-APPMAG_W-1:0] reserved;
    logic [APPMAG_W-1:0] low_thresh;
  } bhr_csr_quality_ctrl_t;

  typedef struct packed {
    logic [APB_DATA_W-QUALITY_MEAN_W-17:0] reserved1;
    logic [QUALITY_MEAN_W-1:0] mean;
    logic [15-TAG_W-1:0] reserved0;
    logic valid;
    logic [TAG_W-1:0] tag;
  } bhr_csr_quality_t;

  typedef struct packed {
    logic [APB_DATA_W-QUALITY_COUNT_W-1:0] reserved;
    logic [QUALITY_COUNT_W-1:0] count;
  } bhr_csr_quality_count_t;

  // One register word in any layout
  typedef union packed {
    logic [APB_DATA_W-1:0] raw;
    bhr_csr_ctrl_t ctrl;
    bhr_csr_llr_scale_t llr_scale;
    bhr_csr_pr_target_t pr_target;
    bhr_csr_init_var_t init_var;
    bhr_csr_cmd_t cmd;
    bhr_csr_status_t status;
    bhr_csr_error_t error;
    bhr_csr_entry_state_t entry_state;
    bhr_csr_adapt_ctrl_t adapt_ctrl;
    bhr_csr_var_limit_t var_limit;
    bhr_csr_quality_ctrl_t quality_ctrl;
    bhr_csr_quality_t quality;
    bhr_csr_quality_count_t quality_count;
  } bhr_csr_word_u;

  // Reset values
  localparam logic CTRL_CLIP_ERASE_RESET = 1'b0;

  // Sector quality figures, as the three registers show them
  typedef struct packed {
    logic valid;
    logic [TAG_W-1:0] tag;
    logic [QUALITY_MEAN_W-1:0] mean;
    logic [QUALITY_COUNT_W-1:0] low;
    logic [QUALITY_COUNT_W-1:0] bits;
  } bhr_csr_quality_fig_t;

  // Statistics counters other than the per-pattern ones
  typedef struct packed {
    logic [APB_DATA_W-1:0] framing;
    logic [APB_DATA_W-1:0] dropped_status;
    logic [APB_DATA_W-1:0] fw_took;
    logic [APB_DATA_W-1:0] diverge;
    logic [APB_DATA_W-1:0] owner_skip;
    logic [APB_DATA_W-1:0] hold_skip;
    logic [APB_DATA_W-1:0] discard;
    logic [APB_DATA_W-1:0] erased;
    logic [APB_DATA_W-1:0] clip;
    logic [APB_DATA_W-1:0] sector;
  } bhr_csr_counts_t;

  // Decoded transfer
  typedef enum logic [2:0] {
    TGT_NONE   = 3'd0,
    TGT_REG    = 3'd1,
    TGT_ENTRY  = 3'd2,
    TGT_BANK   = 3'd3,
    TGT_PCOUNT = 3'd4
  } bhr_csr_target_e;

  typedef struct packed {
    bhr_csr_target_e target;
    logic write;
    logic [REG_IDX_W-1:0] index;
    logic active;
    logic [PAT_W-1:0] pattern;
    logic [FIELD_W-1:0] field;
  } bhr_csr_dec_t;

  // Decode an address
  // An unmapped address, a write to a read-only word and a field past P22 all decode to
  // TGT_NONE, which completes at once with an error.
  function automatic bhr_csr_dec_t csr_decode(logic [APB_ADDR_W-1:0] addr, logic write);
    bhr_csr_dec_t dec;
    bhr_csr_access_e access;

    dec.target = TGT_NONE;
    dec.write = write;
    dec.index = addr[WORD_LSB+:REG_IDX_W];
    dec.active = addr[WINDOW_ACTIVE_BIT];
    dec.pattern = addr[WINDOW_PATTERN_LSB+:PAT_W];
    dec.field = addr[WORD_LSB+:FIELD_W];
    access = reg_access(dec.index);

    if (addr[APB_ADDR_W-1:REG_PAGE_W] == '0) begin
      if (access != ACC_NONE && !(write && access == ACC_RO)) begin
        dec.target = TGT_REG;
      end
    end else if (addr[APB_ADDR_W-1:PATTERN_COUNT_PAGE_W] ==
                 PATTERN_COUNT_BASE[APB_ADDR_W-1:PATTERN_COUNT_PAGE_W]) begin
      if (!write) begin
        dec.target = TGT_PCOUNT;
      end
    end else if (addr[APB_ADDR_W-1:WINDOW_W] == WINDOW_BASE[APB_ADDR_W-1:WINDOW_W]) begin
      if (dec.field <= FLD_P22 && !(write && dec.active)) begin
        dec.target = TGT_BANK;
      end
    end else if (addr[APB_ADDR_W-1:ENTRY_STATE_W] ==
                 ENTRY_STATE_BASE[APB_ADDR_W-1:ENTRY_STATE_W]) begin
      dec.pattern = addr[WORD_LSB+:PAT_W];
      if (!write) begin
        dec.target = TGT_ENTRY;
      end
    end
    return dec;
  endfunction

endpackage
