// Shared definitions

package bhr_pkg;

  // Port widths
  localparam int unsigned SAMPLE_W = 8;
  localparam int unsigned LLR_W = 6;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned S_TDATA_W = 32;
  localparam int unsigned S_TUSER_W = 9;
  localparam int unsigned M_TDATA_W = 16;
  localparam int unsigned M_TUSER_W = TAG_W;

  // Trellis
  localparam int unsigned NSTATE = 16;
  localparam int unsigned NPAT = 32;
  localparam int unsigned PAT_W = 5;
  localparam int unsigned STATE_W = 4;

  // Windows and sectors
  localparam int unsigned WIN_BITS = 64;
  localparam int unsigned WIN_IDX_W = 6;
  localparam int unsigned WIN_LEN_W = 7;
  localparam int unsigned WIN_BEATS = WIN_BITS / 2;
  localparam int unsigned MAX_SECTOR_BITS = 40960;
  localparam int unsigned PAD_POSITIONS = 3;
  localparam int unsigned RING_POSITIONS = 8;
  localparam int unsigned RING_POS_W = 3;
  localparam int unsigned DIST_W = 7;
  localparam int unsigned DIST_SAT = 64;

  // Sample store words: eight 16-bit records
  localparam int unsigned REC_PER_WORD = 8;
  localparam int unsigned STORE_REC_W = 16;
  localparam int unsigned STORE_WORD_W = REC_PER_WORD * STORE_REC_W;
  localparam int unsigned STORE_DEPTH = RING_POSITIONS * WIN_BITS / REC_PER_WORD;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_DEPTH);

  // Detector coefficient formats
  localparam int unsigned MEAN_W = 11;
  localparam int unsigned MEAN_FRAC = 2;
  localparam int unsigned TAP_W = 12;
  localparam int unsigned TAP_FRAC = 10;
  localparam int unsigned VAR_W = 24;
  localparam int unsigned VAR_FRAC = 8;
  localparam int unsigned RM_W = 8;
  localparam int unsigned RS_W = 5;
  localparam int unsigned LOG_W = 10;
  localparam int unsigned CONV_IDX_W = 7;
  localparam int unsigned CONV_LN_FRAC = 4;

  // Branch cost arithmetic, set by the fixed-point study
  localparam int unsigned NOISE_W = 12;
  localparam int unsigned ERR_FRAC = 5;
  localparam int unsigned ERR_MAG_W = 13;
  localparam int unsigned COST_D = 7;
  localparam int unsigned COST_CAP = 4095;
  localparam int unsigned LTERM_MAX = (1 << LOG_W) - 1;
  localparam int unsigned APRI_CAP = 2048;
  localparam int unsigned METRIC_W = 16;
  localparam int unsigned GAMMA_W = $clog2(COST_CAP + LTERM_MAX + APRI_CAP + 1);
  localparam int unsigned SA_W = 12;
  localparam int unsigned SA_FRAC = 4;
  localparam int unsigned SO_W = 8;
  localparam int unsigned SO_FRAC = 10;
  localparam int unsigned LLR_MAX = 31;
  localparam int unsigned APPMAG_W = 6;
  localparam int unsigned APPMAG_MAX = 63;

  // Reset values of the programmable datapath controls
  localparam logic [SA_W-1:0] SA_RESET = 12'd1024;
  localparam logic [SO_W-1:0] SO_RESET = 8'd16;
  localparam logic signed [SAMPLE_W-1:0] PR_G0_RESET = 8'sd16;
  localparam logic signed [SAMPLE_W-1:0] PR_G1_RESET = 8'sd32;
  localparam logic signed [SAMPLE_W-1:0] PR_G2_RESET = 8'sd16;
  localparam logic [VAR_W-1:0] INIT_VAR_RESET = 24'd33656;
  localparam logic [31:0] INIT_DELTA_RESET = 32'h0200_0000;

  // Full-precision RLS state formats
  localparam int unsigned RLS_TAP_W = 24;
  localparam int unsigned RLS_TAP_FRAC = 22;
  localparam int unsigned RLS_MEAN_W = 24;
  localparam int unsigned RLS_MEAN_FRAC = 14;
  localparam int unsigned RLS_P_W = 32;
  localparam int unsigned FIELD_W = 4;

  // Lane pipeline offsets from slot start, in cycles
  localparam int unsigned REC_LAT = 12;
  localparam int unsigned BMU_LAT = 9;
  localparam int unsigned SLOT_CYCLES = 64;
  // F and B step one cycle behind FA and BA, so that the end states of the acquisitions are
  // copied from a register rather than from the last step.
  localparam int unsigned CHAIN_LAG = 1;
  localparam int unsigned LLR_LAT = 10;
  localparam int unsigned SLOT_SPAN = REC_LAT + SLOT_CYCLES + BMU_LAT + CHAIN_LAG;
  localparam int unsigned WIN_LEAD = REC_LAT + BMU_LAT + CHAIN_LAG + LLR_LAT;

  // Merge buffers and their credits
  localparam int unsigned MERGE_BUFS = 3;
  localparam int unsigned CREDIT_LAT = 2;
  localparam int unsigned CREDIT_MARGIN = 32;

  // Status queue
  localparam int unsigned STATUS_DEPTH = 4;

  // Adaptation timing, in cycles from the event named
  localparam int unsigned ADAPT_ISSUE_LAT = 2;  // output transfer to issue check
  localparam int unsigned ADAPT_WB_LAT = 32;  // issue check to write-back
  localparam int unsigned ADAPT_FLIGHT = 36;  // issue check to the last cycle in flight
  localparam int unsigned SECTOR_END_LAT = 3;  // last output transfer to sector end
  localparam int unsigned INIT_DRAIN = 40;  // commanded pass, drain before the writes
  localparam int unsigned COUNT_LAT = 4;  // event to first read that sees it
  localparam int unsigned QUALITY_LAT = 32;  // last output transfer to quality figures
  localparam int unsigned LIVE_W = 4;  // sectors of one tag between start and end

  // Adaptation controls
  localparam int unsigned FORGET_K_W = 4;
  localparam int unsigned FORGET_K_MIN = 6;
  localparam int unsigned FORGET_K_MAX = 12;
  localparam int unsigned MARGIN_W = 6;
  localparam int unsigned RUN_W = 7;

  // Reset values of the adaptation and quality controls
  localparam logic TRAIN_EN_RESET = 1'b0;
  localparam logic DD_EN_RESET = 1'b0;
  localparam logic [FORGET_K_W-1:0] FORGET_K_RESET = 4'd8;
  localparam logic [APPMAG_W-1:0] THRESHOLD_RESET = 6'd8;
  localparam logic [MARGIN_W-1:0] MARGIN_RESET = 6'd4;
  localparam logic [RLS_P_W-1:0] P_LIMIT_RESET = 32'hFFFF_FFFF;
  localparam logic [VAR_W-1:0] VAR_FLOOR_RESET = 24'h00_0100;
  localparam logic [VAR_W-1:0] VAR_CEIL_RESET = 24'hFF_FFFF;
  localparam logic [APPMAG_W-1:0] LOW_THRESH_RESET = 6'd4;

  // RLS arithmetic formats
  localparam int unsigned RLS_X_FRAC = 4;
  localparam int unsigned RLS_NOISE_SHIFT = RLS_MEAN_FRAC - RLS_X_FRAC;
  localparam int unsigned RLS_PI_FRAC = 24;
  localparam int unsigned RLS_S_FRAC = 28;
  localparam int unsigned RLS_GAIN_FRAC = 32;
  localparam int unsigned RLS_P_FRAC = 32;

  // Quality figures
  localparam int unsigned QUALITY_COUNT_W = 20;
  localparam int unsigned QUALITY_SUM_W = QUALITY_COUNT_W + APPMAG_W;
  localparam int unsigned QUALITY_MEAN_FRAC = 4;
  localparam int unsigned QUALITY_MEAN_W = APPMAG_W + QUALITY_MEAN_FRAC;

  // Streams of a lane
  typedef enum logic [1:0] {
    STR_FA = 2'd0,
    STR_F  = 2'd1,
    STR_BA = 2'd2,
    STR_B  = 2'd3
  } bhr_stream_e;
  localparam int unsigned NSTREAM = 4;

  // Sample input beat fields
  typedef struct packed {
    logic [1:0] pad1;
    logic signed [LLR_W-1:0] apri1;
    logic [1:0] pad0;
    logic signed [LLR_W-1:0] apri0;
    logic signed [SAMPLE_W-1:0] y1;
    logic signed [SAMPLE_W-1:0] y0;
  } bhr_in_data_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic training;
    logic [1:0] known;
    logic [1:0] erase;
  } bhr_in_user_t;

  typedef struct packed {
    logic [1:0] pad1;
    logic signed [LLR_W-1:0] llr1;
    logic [1:0] pad0;
    logic signed [LLR_W-1:0] llr0;
  } bhr_out_data_t;

  // One bit as held in the sample store
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] y;
    logic signed [LLR_W-1:0] apri;
    logic erase;
    logic known;
  } bhr_store_rec_t;

  // One trellis step as seen by a branch metric unit
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] y0;
    logic signed [SAMPLE_W-1:0] y1;
    logic signed [SAMPLE_W-1:0] y2;
    logic ctx1;
    logic ctx2;
    logic flat;
    logic signed [LLR_W-1:0] apri;
    logic erase;
    logic known;
    logic [DIST_W-1:0] gap;
  } bhr_rec_t;

  // Window seen by the merge
  typedef struct packed {
    logic empty;
    logic [TAG_W-1:0] tag;
    logic training;
    logic first;
    logic last;
    logic [WIN_LEN_W-1:0] len;
  } bhr_win_t;

  // Jobs of one lane slot
  typedef struct packed {
    logic fa_valid;
    logic fa_parity;
    logic f_valid;
    logic f_parity;
    logic f_from_acq;
    logic ba_valid;
    logic ba_parity;
    logic b_valid;
    logic b_parity;
    logic b_from_acq;
    bhr_win_t b_win;
  } bhr_slot_t;

  // Per-bit result of the LLR former
  typedef struct packed {
    logic signed [LLR_W-1:0] ext;
    logic dec;
    logic [APPMAG_W-1:0] appmag;
    logic signed [SAMPLE_W-1:0] y;
    logic erase;
    logic known;
    logic [DIST_W-1:0] gap;
  } bhr_llr_t;

  // Per-transfer candidate record for adaptation
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic training;
    logic first;
    logic last;
    bhr_llr_t bit1;
    bhr_llr_t bit0;
  } bhr_cand_t;

  // Detector coefficients of one pattern
  typedef struct packed {
    logic [LOG_W-1:0] lterm;
    logic [RS_W-1:0] rs;
    logic [RM_W-1:0] rm;
    logic signed [TAP_W-1:0] t2;
    logic signed [TAP_W-1:0] t1;
    logic signed [MEAN_W-1:0] m2;
    logic signed [MEAN_W-1:0] m1;
    logic signed [MEAN_W-1:0] m0;
  } bhr_det_t;

  // Datapath controls captured per sector
  typedef struct packed {
    logic [SA_W-1:0] sa;
    logic [SO_W-1:0] so;
  } bhr_dpctl_t;

  // Detector snapshot of one sector parity
  typedef struct packed {
    bhr_dpctl_t ctl;
    bhr_det_t [NPAT-1:0] det;
  } bhr_snap_t;

  // Full-precision RLS state of one pattern copy
  typedef struct packed {
    logic [RLS_P_W-1:0] p22;
    logic signed [RLS_P_W-1:0] p12;
    logic [RLS_P_W-1:0] p11;
    logic [VAR_W-1:0] s2;
    logic signed [RLS_MEAN_W-1:0] m2;
    logic signed [RLS_MEAN_W-1:0] m1;
    logic signed [RLS_MEAN_W-1:0] m0;
    logic signed [RLS_TAP_W-1:0] t2;
    logic signed [RLS_TAP_W-1:0] t1;
  } bhr_rls_state_t;
  localparam int unsigned RLS_STATE_W = $bits(bhr_rls_state_t);
  localparam int unsigned COEF_RAM_W = 256;

  // Bank fields as addressed over APB
  typedef enum logic [FIELD_W-1:0] {
    FLD_T1  = 4'd0,
    FLD_T2  = 4'd1,
    FLD_M0  = 4'd2,
    FLD_M1  = 4'd3,
    FLD_M2  = 4'd4,
    FLD_VAR = 4'd5,
    FLD_P11 = 4'd6,
    FLD_P12 = 4'd7,
    FLD_P22 = 4'd8
  } bhr_field_e;

  // Entry owner: firmware, or the tag of a sector
  typedef struct packed {
    logic fw;
    logic [TAG_W-1:0] tag;
  } bhr_owner_t;

  // Bank access from the register block
  typedef struct packed {
    logic write;
    logic active;
    logic [PAT_W-1:0] pattern;
    logic [FIELD_W-1:0] field;
    logic [APB_DATA_W-1:0] wdata;
    logic [APB_DATA_W/8-1:0] wstrb;
  } bhr_bank_req_t;

  // Bank configuration from the register block
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] g0;
    logic signed [SAMPLE_W-1:0] g1;
    logic signed [SAMPLE_W-1:0] g2;
    logic [VAR_W-1:0] init_var;
    logic [RLS_P_W-1:0] init_delta;
  } bhr_bank_cfg_t;

  // Bank commands from the register block
  typedef struct packed {
    logic init;
    logic fw_commit;
    logic fw_discard;
  } bhr_bank_cmd_t;

  // Sector status from the decoder
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic pass;
  } bhr_status_t;

  // Adaptation controls, captured per sector at its first output beat
  typedef struct packed {
    logic train_en;
    logic dd_en;
    logic [FORGET_K_W-1:0] forget_k;
    logic [APPMAG_W-1:0] threshold;
    logic [MARGIN_W-1:0] margin;
    logic [RLS_P_W-1:0] p_limit;
    logic [VAR_W-1:0] var_floor;
    logic [VAR_W-1:0] var_ceil;
    logic [RLS_P_W-1:0] delta;
  } bhr_rls_cfg_t;

  // Adaptation events, one issue check and one write-back a cycle at most
  typedef struct packed {
    logic update;
    logic skip_busy;
    logic skip_owner;
    logic skip_hold;
    logic [PAT_W-1:0] pattern;
    logic diverge;
  } bhr_rls_ev_t;

  // Ingress events for statistics and sticky errors
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic sector_start;
    logic sector_end;
    logic tag_change;
    logic training_change;
    logic overlength;
    logic [1:0] clipped;
    logic [1:0] erased;
  } bhr_in_ev_t;

  // Coefficient bank events for statistics
  typedef struct packed {
    logic status_applied;
    logic status_dropped;
    logic fw_took_entry;
    logic [PAT_W:0] discarded;
  } bhr_coef_ev_t;

endpackage
