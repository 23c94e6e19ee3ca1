// Equalizer shared definitions

package bhr_jeq_pkg;

  // Ports
  localparam int unsigned SAMPLE_W = 8;
  localparam int unsigned LANES = 4;
  localparam int unsigned READERS = 2;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned FLAG_W = 3;
  localparam int unsigned S_TDATA_W = READERS * LANES * SAMPLE_W;
  localparam int unsigned M_TDATA_W = LANES * SAMPLE_W;
  localparam int unsigned M_TUSER_W = FLAG_W + TAG_W;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Sector slots, one per sector between its first beat and its closing beat
  localparam int unsigned SLOTS = 16;
  localparam int unsigned SLOT_W = 4;

  // Raw sample windows
  localparam int unsigned WINDOW_DEPTH = 128;
  localparam int unsigned WINDOW_ADDR_W = 7;
  localparam int unsigned SKEW_W = 6;
  localparam int unsigned COUNT_W = 20;
  localparam int unsigned SECTOR_QUEUE_DEPTH = 4;

  // NCO: positions in samples with 16 fraction bits, frequency term with 24
  localparam int unsigned POS_FRAC = 16;
  localparam int unsigned POS_INT_W = 20;
  localparam int unsigned POS_W = POS_INT_W + POS_FRAC;
  localparam int unsigned FREQ_W = 23;
  localparam int unsigned FREQ_FRAC = 24;
  localparam logic [FREQ_W-1:0] FREQ_MAX = 23'd4194304;
  localparam int unsigned PERIOD_W = POS_FRAC + 1;
  localparam int unsigned ADVANCE_W = POS_FRAC + 4;
  localparam logic [ADVANCE_W-1:0] ADVANCE_MIN = 20'd262144;
  localparam logic [ADVANCE_W-1:0] ADVANCE_MAX = 20'd327680;
  localparam int unsigned SHIFT_W = 5;

  // Interpolator
  localparam int unsigned PHASES = 64;
  localparam int unsigned PHASE_W = 6;
  localparam int unsigned INTERP_TAPS = 8;
  localparam int unsigned INTERP_LEAD = 3;
  localparam int unsigned COEF_W = 10;
  localparam int unsigned COEF_FRAC = 8;
  localparam int unsigned U_W = 12;
  localparam int unsigned U_FRAC = 2;

  // Joint FIR and LMS
  localparam int unsigned FIR_TAPS = 10;
  localparam int unsigned FIR_TAP_IDX_W = 4;
  localparam int unsigned TAPS_TOTAL = READERS * FIR_TAPS;
  localparam int unsigned TAP_W = 20;
  localparam int unsigned TAP_FRAC = 18;
  localparam int unsigned FIR_COEF_W = 10;
  localparam int unsigned FIR_COEF_FRAC = 8;
  localparam int unsigned Y_W = 16;
  localparam int unsigned Y_FRAC = 4;
  localparam int unsigned YPD_W = 14;
  localparam int unsigned ERR_W = 12;
  localparam int unsigned MU_W = 5;
  localparam int unsigned MAIN_RESET = 4;

  // Tentative Viterbi
  localparam int unsigned STATES = 4;
  localparam int unsigned METRIC_W = 12;
  localparam int unsigned COST_W = 8;
  localparam int unsigned COST_MAX = 255;
  localparam int unsigned BRANCH_W = 10;
  localparam int unsigned SURV_W = 22;
  localparam int unsigned IDEAL_W = 10;
  localparam int unsigned DECISION_GROUPS = 4;

  // Timing loop
  localparam int unsigned PD_W = 26;
  localparam int unsigned GROUP_W = 16;
  localparam int unsigned ZPS_FIRST = 4;
  localparam int unsigned ZPS_GROUPS = 4;
  localparam int unsigned ZPS_APPLY = 28;
  localparam int unsigned ACQ_MIN = 28;
  localparam int unsigned CORDIC_STEPS = 10;
  localparam int unsigned CORDIC_W = 32;
  localparam int unsigned ANGLE_W = 14;

  // Loop and LMS delays in groups
  localparam int unsigned DELAY_TRK = 24;
  localparam int unsigned DELAY_ACQ = 14;
  localparam int unsigned DELAY_LMS = 20;

  // Framing
  localparam int unsigned SYNC_MAX = 32;
  localparam int unsigned SYNC_MIN = 8;
  localparam int unsigned SYNC_LEN_W = 6;
  localparam int unsigned SYNC_TOL_W = 2;
  localparam int unsigned SYNC_WINDOW_W = 10;
  localparam int unsigned DATA_LEN_W = 16;
  localparam int unsigned DATA_LEN_MAX = 40960;
  localparam int unsigned SYMBOL_W = GROUP_W + 2;
  localparam int unsigned OUT_FIFO_DEPTH = 66;
  localparam int unsigned SSE_W = 32;

  // Output flags, on the last beat of a sector
  typedef struct packed {
    logic overflow;
    logic truncated;
    logic sync_miss;
  } jeq_flags_t;

  // Sector configuration, captured at each sector's first beat
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic ratio_written;
    logic freeze;
    logic signed [SAMPLE_W-1:0] g0;
    logic signed [SAMPLE_W-1:0] g1;
    logic signed [SAMPLE_W-1:0] g2;
    logic [FREQ_W-1:0] ratio;
    logic [SKEW_W-1:0] r1_delay;
    logic [SKEW_W-1:0] r2_delay;
    logic [PHASE_W-1:0] r2_frac;
    logic [SHIFT_W-1:0] kp_acq;
    logic [SHIFT_W-1:0] ki_acq;
    logic [SHIFT_W-1:0] kp_trk;
    logic [SHIFT_W-1:0] ki_trk;
    logic [7:0] acq_groups;
    logic [MU_W-1:0] mu;
    logic [FIR_TAP_IDX_W-1:0] main_tap;
    logic [SYNC_MAX-1:0] sync_pattern;
    logic [SYNC_LEN_W-1:0] sync_len;
    logic [SYNC_TOL_W-1:0] sync_tol;
    logic [SYNC_WINDOW_W-1:0] sync_window;
    logic [DATA_LEN_W-1:0] data_len;
  } jeq_cfg_t;

  // Sector held in the raw windows, oldest first
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [WINDOW_ADDR_W-1:0] base;
    logic [COUNT_W-1:0] count;
    logic ended;
  } jeq_sector_t;

  // Record header of the group streams
  // A record is a group of four symbols, or the end record that follows the last group of a
  // sector and carries its group count in index.
  typedef struct packed {
    logic valid;
    logic last;
    logic [SLOT_W-1:0] slot;
    logic [GROUP_W-1:0] index;
    logic acq;
  } jeq_hdr_t;

  // Timing state of a sector, carried by its end record
  typedef struct packed {
    logic clamp;
    logic [FREQ_W-1:0] freq;
    logic [POS_FRAC-1:0] phase;
  } jeq_end_t;

  // Interpolation instant of one reader: window address of tap 0, taps before the sector
  // start, phase
  typedef struct packed {
    logic [WINDOW_ADDR_W-1:0] addr;
    logic [3:0] zeros;
    logic [PHASE_W-1:0] phase;
  } jeq_instant_t;

  typedef jeq_instant_t [LANES-1:0] jeq_instants_t;

  // Lane vectors, lane 0 the oldest symbol
  typedef logic signed [U_W-1:0] jeq_u_t;
  typedef jeq_u_t [LANES-1:0] jeq_u_lanes_t;
  typedef logic signed [Y_W-1:0] jeq_y_t;
  typedef jeq_y_t [LANES-1:0] jeq_y_lanes_t;
  typedef logic signed [SAMPLE_W-1:0] jeq_out_t;
  typedef jeq_out_t [LANES-1:0] jeq_out_lanes_t;
  typedef logic signed [IDEAL_W-1:0] jeq_ideal_t;
  typedef jeq_ideal_t [LANES-1:0] jeq_ideal_lanes_t;
  typedef logic signed [ERR_W-1:0] jeq_err_t;
  typedef jeq_err_t [LANES-1:0] jeq_err_lanes_t;

  // Taps
  typedef logic signed [TAP_W-1:0] jeq_tap_t;
  typedef jeq_tap_t [TAPS_TOTAL-1:0] jeq_taps_t;
  typedef logic signed [FIR_COEF_W-1:0] jeq_coef_t;
  typedef jeq_coef_t [TAPS_TOTAL-1:0] jeq_coefs_t;

  // Viterbi output of one group: decided bits with lane 0 the oldest, and their ideal values
  typedef struct packed {
    jeq_hdr_t hdr;
    logic decided;
    logic [LANES-1:0] bits;
    jeq_ideal_lanes_t ideal;
    jeq_y_lanes_t y;
    jeq_out_lanes_t out;
    jeq_end_t end_state;
  } jeq_decision_t;

  // Error record of one group for the LMS
  typedef struct packed {
    jeq_hdr_t hdr;
    logic [LANES-1:0] data;
    jeq_err_lanes_t err;
  } jeq_lms_err_t;

  // Closing report of a sector for the registers
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    jeq_flags_t flags;
    logic found;
    logic [SYMBOL_W-1:0] sync_pos;
    logic [SSE_W-1:0] sse;
    jeq_end_t end_state;
  } jeq_report_t;

  // Register reset values
  localparam logic signed [SAMPLE_W-1:0] G0_RESET = 8'sd16;
  localparam logic signed [SAMPLE_W-1:0] G1_RESET = 8'sd32;
  localparam logic signed [SAMPLE_W-1:0] G2_RESET = 8'sd16;
  localparam logic [FREQ_W-1:0] RATIO_RESET = 23'd1124073;
  localparam logic signed [TAP_W-1:0] MAIN_TAP_RESET = 20'sd262144;

  // Zero-phase start angles, atan(2^-i) with a quarter turn as 4096
  localparam logic [ANGLE_W-1:0] CORDIC_ANGLE[CORDIC_STEPS] = '{
      14'd2048,
      14'd1209,
      14'd639,
      14'd324,
      14'd163,
      14'd81,
      14'd41,
      14'd20,
      14'd10,
      14'd5
  };

endpackage
