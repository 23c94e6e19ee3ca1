// Transaction model

package bhr_model_pkg;

  // Constants of the specification, kept apart from the design's package
  localparam int NPAT = 32;
  localparam int NSTATE = 16;
  localparam int WIN_BITS = 64;
  localparam int COST_D = 7;
  localparam int COST_CAP = 4095;
  localparam int LTERM_MAX = 1023;
  localparam int COST_MAX = COST_CAP + LTERM_MAX;
  localparam int APRI_CAP = 2048;
  localparam int METRIC_W = 16;
  localparam int ERROR_MAX = 8191;
  localparam int LLR_MAX = 31;
  localparam int APPMAG_MAX = 63;
  localparam int ERASURE_GAP_MAX = 64;

  // Field indices of a bank entry
  localparam int FIELD_T1 = 0;
  localparam int FIELD_T2 = 1;
  localparam int FIELD_M0 = 2;
  localparam int FIELD_M1 = 3;
  localparam int FIELD_M2 = 4;
  localparam int FIELD_VAR = 5;
  localparam int FIELD_P11 = 6;
  localparam int FIELD_P12 = 7;
  localparam int FIELD_P22 = 8;
  localparam int NUM_FIELDS = 9;

  // Register offsets
  localparam int REG_ID = 'h000;
  localparam int REG_CTRL = 'h004;
  localparam int REG_LLR_SCALE = 'h008;
  localparam int REG_PR_TARGET = 'h00C;
  localparam int REG_INIT_VAR = 'h010;
  localparam int REG_INIT_DELTA = 'h014;
  localparam int REG_CMD = 'h018;
  localparam int REG_STATUS = 'h01C;
  localparam int REG_ERROR = 'h020;
  localparam int REG_FRAMING_COUNT = 'h024;
  localparam int REG_DROPPED_COUNT = 'h028;
  localparam int REG_FW_TOOK_COUNT = 'h02C;
  localparam int REG_ADAPT_CTRL = 'h030;
  localparam int REG_P_LIMIT = 'h034;
  localparam int REG_VAR_FLOOR = 'h038;
  localparam int REG_VAR_CEIL = 'h03C;
  localparam int REG_QUALITY_CTRL = 'h040;
  localparam int REG_QUALITY = 'h044;
  localparam int REG_QUALITY_LOW = 'h048;
  localparam int REG_QUALITY_BITS = 'h04C;
  localparam int REG_DIVERGE_COUNT = 'h050;
  localparam int REG_OWNER_SKIP_COUNT = 'h054;
  localparam int REG_HOLD_SKIP_COUNT = 'h058;
  localparam int REG_DISCARD_COUNT = 'h05C;
  localparam int REG_ERASED_COUNT = 'h060;
  localparam int REG_CLIP_COUNT = 'h064;
  localparam int REG_SECTOR_COUNT = 'h068;
  localparam int UPDATE_COUNT_BASE = 'h100;
  localparam int SKIP_COUNT_BASE = 'h180;
  localparam int SHADOW_BASE = 'h1000;
  localparam int ACTIVE_BASE = 'h1800;
  localparam int ENTRY_STATE_BASE = 'h2000;
  localparam int WINDOW_STRIDE = 'h40;

  localparam logic [31:0] ID_VALUE = 32'h4248_5201;
  localparam logic [31:0] LLR_SCALE_RESET = 32'h0010_0400;
  localparam logic [31:0] PR_TARGET_RESET = 32'h0010_2010;
  localparam logic [31:0] INIT_VAR_RESET = 32'h0000_8378;
  localparam logic [31:0] INIT_DELTA_RESET = 32'h0200_0000;
  localparam logic [31:0] ADAPT_CTRL_RESET = 32'h0004_0880;
  localparam logic [31:0] P_LIMIT_RESET = 32'hFFFF_FFFF;
  localparam logic [31:0] VAR_FLOOR_RESET = 32'h0000_0100;
  localparam logic [31:0] VAR_CEIL_RESET = 32'h00FF_FFFF;
  localparam logic [31:0] QUALITY_CTRL_RESET = 32'h0000_0004;

  // Writable bits of each register
  localparam logic [31:0] CTRL_MASK = 32'h0000_0001;
  localparam logic [31:0] LLR_SCALE_MASK = 32'h00FF_0FFF;
  localparam logic [31:0] PR_TARGET_MASK = 32'h00FF_FFFF;
  localparam logic [31:0] INIT_VAR_MASK = 32'h00FF_FFFF;
  localparam logic [31:0] ERROR_MASK = 32'h0000_000F;
  localparam logic [31:0] ADAPT_CTRL_MASK = 32'h003F_3FF3;
  localparam logic [31:0] VAR_LIMIT_MASK = 32'h00FF_FFFF;
  localparam logic [31:0] QUALITY_CTRL_MASK = 32'h0000_003F;

  // Command and error bits
  localparam int CMD_INIT = 0;
  localparam int CMD_FW_COMMIT = 1;
  localparam int CMD_FW_DISCARD = 2;
  localparam int CMD_CLEAR_STATS = 3;
  localparam int ERROR_TAG_CHANGE = 0;
  localparam int ERROR_TRAINING_CHANGE = 1;
  localparam int ERROR_OVERLENGTH = 2;
  localparam int ERROR_DIVERGENCE = 3;

  // Adaptation timing, in cycles from the event named
  localparam int ADAPT_ISSUE_LAT = 2;
  localparam int ADAPT_WB_LAT = 32;
  localparam int ADAPT_FLIGHT = 36;
  localparam int SECTOR_END_LAT = 3;
  localparam int INIT_DRAIN = 40;
  localparam int INIT_RESET_CYCLES = 66;
  localparam int COUNT_LAT = 4;
  localparam int QUALITY_LAT = 32;
  localparam int ERROR_LAT = 4;
  localparam int BANK_WAIT_MAX = ADAPT_FLIGHT + 10;
  localparam int COEF_SHADOW_LAT = 5;

  // Adaptation limits
  localparam int FORGET_K_MIN = 6;
  localparam int FORGET_K_MAX = 12;
  localparam int QUALITY_COUNT_MAX = (1 << 20) - 1;
  localparam int STATUS_QUEUE_DEPTH = 4;
  localparam int SECTOR_BITS_LIMIT = 40960;

  // Address classes, as the covergroups and the checks see them
  typedef enum int {
    ADDR_ID,
    ADDR_CONTROL,
    ADDR_CMD,
    ADDR_STATUS,
    ADDR_ERROR,
    ADDR_COUNTER,
    ADDR_QUALITY,
    ADDR_SHADOW,
    ADDR_ACTIVE,
    ADDR_ENTRY_STATE,
    ADDR_WINDOW_HOLE,
    ADDR_UNMAPPED
  } addr_class_e;

  // Fate of a chosen candidate at its issue check
  typedef enum int {
    ISSUE_UPDATE,
    ISSUE_HOLD_SKIP,
    ISSUE_BUSY_SKIP,
    ISSUE_OWNER_SKIP
  } issue_outcome_e;

  // Ways a status is applied or held up
  typedef enum int {
    STATUS_PASSED,
    STATUS_FAILED,
    STATUS_DROPPED,
    STATUS_WAITED_SECTOR,
    STATUS_WAITED_FLIGHT
  } status_outcome_e;

  // Detector coefficients of one pattern
  typedef struct {
    int m0;
    int m1;
    int m2;
    int t1;
    int t2;
    int rm;
    int rs;
    int lterm;
  } det_coef_t;

  typedef int metric_vec_t[NSTATE];
  typedef int gamma_vec_t[NPAT];

  // Saturate to a signed width
  function automatic int saturate(longint value, int width);
    longint high = (longint'(1) <<< (width - 1)) - 1;
    longint low = -(longint'(1) <<< (width - 1));
    if (value > high) return int'(high);
    if (value < low) return int'(low);
    return int'(value);
  endfunction

  function automatic int clamp(longint value, longint low, longint high);
    if (value > high) return int'(high);
    if (value < low) return int'(low);
    return int'(value);
  endfunction

  // Round to nearest for positive reals
  function automatic int round_positive(real value);
    return int'($floor(value + 0.5));
  endfunction

  // Sign-extend the low bits of a word
  function automatic longint sign_extend(longint unsigned value, int width);
    longint unsigned mask = (longint'(1) <<< width) - 1;
    longint unsigned field = value & mask;
    if (field[width-1]) return longint'(field) - (longint'(1) <<< width);
    return longint'(field);
  endfunction

  // Variance conversion tables
  class bhr_conversion;

    static function int recip(int index);
      int divisor = 256 + 2 * index + 1;
      return (131072 + divisor) / (2 * divisor);
    endfunction

    static function int ln_entry(int index);
      real ratio = real'(256 + 2 * index + 1) / 256.0;
      return round_positive(real'(1 << (COST_D + 3)) * $ln(ratio));
    endfunction

    static function int kln2();
      return round_positive(real'(1 << (COST_D + 3)) * $ln(2.0));
    endfunction

    static function int msb_of(longint unsigned value);
      int msb = 0;
      for (int bit_index = 0; bit_index < 64; bit_index++) begin
        if (value[bit_index]) msb = bit_index;
      end
      return msb;
    endfunction

    // Seven bits below the msb, zero-filled
    static function int index_of(longint unsigned value);
      int msb = msb_of(value);
      if (value == 0) return 0;
      if (msb >= 7) return int'((value >> (msb - 7)) & 127);
      return int'((value << (7 - msb)) & 127);
    endfunction

    // Detector coefficients from the nine fields of one copy
    static function det_coef_t convert(longint unsigned fields[NUM_FIELDS]);
      det_coef_t coef;
      longint unsigned variance = fields[FIELD_VAR] & 'hFF_FFFF;
      int msb = msb_of(variance);
      int index = index_of(variance);
      longint log_sum;
      coef.m0 = saturate((sign_extend(fields[FIELD_M0], 24) + 2048) >>> 12, 11);
      coef.m1 = saturate((sign_extend(fields[FIELD_M1], 24) + 2048) >>> 12, 11);
      coef.m2 = saturate((sign_extend(fields[FIELD_M2], 24) + 2048) >>> 12, 11);
      coef.t1 = saturate((sign_extend(fields[FIELD_T1], 24) + 2048) >>> 12, 12);
      coef.t2 = saturate((sign_extend(fields[FIELD_T2], 24) + 2048) >>> 12, 12);
      coef.rm = recip(index);
      coef.rs = clamp(msb + 11 - COST_D, 0, 31);
      log_sum = longint'(ln_entry(index)) + longint'(msb - 8) * kln2() + 8;
      coef.lterm = clamp(log_sum >>> 4, 0, LTERM_MAX);
      return coef;
    endfunction

  endclass

  // Detector controls and coefficients captured at a sector's first beat
  class bhr_snapshot;
    det_coef_t coef[NPAT];
    int sa;
    int so;
    bit clip_erase;

    function bhr_snapshot copy();
      bhr_snapshot other = new();
      other.coef = coef;
      other.sa = sa;
      other.so = so;
      other.clip_erase = clip_erase;
      return other;
    endfunction

    function bit equals(bhr_snapshot other);
      if (sa != other.sa || so != other.so || clip_erase != other.clip_erase) return 0;
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        if (coef[pattern] != other.coef[pattern]) return 0;
      end
      return 1;
    endfunction
  endclass

  // Per-bit result of the detector
  class bhr_detect_result;
    int llr[$];
    int app[$];
    bit decision[$];
    int app_magnitude[$];
  endclass

  // Windowed max-log-MAP
  // Metrics are plain integers: the specified modulo arithmetic is exact, so no wrap is modelled.
  class bhr_detector;

    // Whitened error e of one pattern, before its magnitude is limited
    static function longint whitened_error(det_coef_t coef, int y0, int y1, int y2, bit context1,
                                           bit context2);
      longint n0 = 4 * longint'(y0) - coef.m0;
      longint n1 = context1 ? 4 * longint'(y1) - coef.m1 : 0;
      longint n2 = context2 ? 4 * longint'(y2) - coef.m2 : 0;
      longint prediction = longint'(coef.t1) * n1 + longint'(coef.t2) * n2;
      return 8 * n0 - ((prediction + 64) >>> 7);
    endfunction

    // Quadratic term (s * rm) >> rs of one pattern, before the cap
    static function longint quadratic_term(det_coef_t coef, int y0, int y1, int y2, bit context1,
                                           bit context2);
      longint error = whitened_error(coef, y0, y1, y2, context1, context2);
      longint magnitude = (error < 0) ? -error : error;
      if (magnitude > ERROR_MAX) magnitude = ERROR_MAX;
      return (magnitude * magnitude * coef.rm) >> coef.rs;
    endfunction

    // Channel cost of one pattern, before erasure and a-priori terms
    static function int channel_cost(det_coef_t coef, int y0, int y1, int y2, bit context1,
                                     bit context2);
      longint quadratic = quadratic_term(coef, y0, y1, y2, context1, context2);
      if (quadratic > COST_CAP) quadratic = COST_CAP;
      return int'(quadratic) + coef.lterm;
    endfunction

    // Capped a-priori magnitude
    static function int apri_term(int apri, int sa);
      int magnitude = (apri < 0) ? -apri : apri;
      int scaled = (magnitude * sa) >> 4;
      return (scaled > APRI_CAP) ? APRI_CAP : scaled;
    endfunction

    // Signed a-priori term removed from the APP
    static function int apri_signed(int apri, int sa);
      if (apri > 0) return apri_term(apri, sa);
      if (apri < 0) return -apri_term(apri, sa);
      return 0;
    endfunction

    // Branch costs of one step, indexed by pattern (bit 0 the newest bit)
    static function void step_gammas(bhr_snapshot snap, int y0, int y1, int y2, bit context1,
                                     bit context2, bit flat, int apri, output gamma_vec_t gamma);
      int term = apri_term(apri, snap.sa);
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        int cost = 0;
        if (!flat) cost = channel_cost(snap.coef[pattern], y0, y1, y2, context1, context2);
        if ((apri > 0 && pattern[0]) || (apri < 0 && !pattern[0])) cost += term;
        gamma[pattern] = cost;
      end
    endfunction

    // One forward step: alpha[k] to alpha[k+1]
    static function void forward_step(metric_vec_t alpha, gamma_vec_t gamma,
                                      output metric_vec_t next);
      for (int state = 0; state < NSTATE; state++) begin
        int from_zero = alpha[state>>1] + gamma[state];
        int from_one = alpha[(state>>1)|8] + gamma[state|16];
        next[state] = (from_one < from_zero) ? from_one : from_zero;
      end
    endfunction

    // One backward step: beta[k+1] to beta[k]
    static function void backward_step(metric_vec_t beta, gamma_vec_t gamma,
                                       output metric_vec_t previous);
      for (int state = 0; state < NSTATE; state++) begin
        int to_zero = beta[(state<<1)&15] + gamma[state<<1];
        int to_one = beta[((state<<1)&15)|1] + gamma[(state<<1)|1];
        previous[state] = (to_one < to_zero) ? to_one : to_zero;
      end
    endfunction

    // APP of one bit from alpha[k], the step's costs and beta[k+1]
    static function int app_of(metric_vec_t alpha, gamma_vec_t gamma, metric_vec_t beta);
      int best[2];
      best[0] = 32'h7FFF_FFFF;
      best[1] = 32'h7FFF_FFFF;
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        int total = (alpha[pattern>>1] - alpha[0]) + gamma[pattern] + (beta[pattern&15] - beta[0]);
        if (total < best[pattern&1]) best[pattern&1] = total;
      end
      return best[1] - best[0];
    endfunction

    // Output LLR of one bit from its APP
    static function int llr_of(int app, int apri, int sa, int so);
      int extrinsic = app - apri_signed(apri, sa);
      return clamp((longint'(extrinsic) * so + 512) >>> 10, -LLR_MAX, LLR_MAX);
    endfunction

    static function int app_magnitude_of(int app, int so);
      longint magnitude = (app < 0) ? -app : app;
      return clamp((magnitude * so + 512) >> 10, 0, APPMAG_MAX);
    endfunction

    // Erasure of each bit after clip erasure
    static function void erased_bits(bhr_snapshot snap, int y[$], bit erase[$],
                                     output bit erased[$]);
      erased = {};
      foreach (y[k]) begin
        bit clipped = (y[k] == -128) || (y[k] == 127);
        erased.push_back(erase[k] || (snap.clip_erase && clipped));
      end
    endfunction

    // Distance from every bit to the next erased bit of its sector, saturated
    static function void erasure_gaps(bit erased[$], output int gaps[$]);
      int count = erased.size();
      int distance[] = new[count];
      int next_erased = -1;
      for (int k = count - 1; k >= 0; k--) begin
        if (next_erased < 0 || next_erased - k > ERASURE_GAP_MAX) distance[k] = ERASURE_GAP_MAX;
        else distance[k] = next_erased - k;
        if (erased[k]) next_erased = k;
      end
      gaps = {};
      for (int k = 0; k < count; k++) gaps.push_back(distance[k]);
    endfunction

    // Detect one sector from its snapshot
    static function bhr_detect_result detect(bhr_snapshot snap, int y[$], int apri[$],
                                             bit erase[$]);
      bhr_detect_result result = new();
      int count = y.size();
      int windows = (count + WIN_BITS - 1) / WIN_BITS;
      int steps = windows * WIN_BITS;
      bit erased[$];
      int gamma[];
      int app[];
      int alpha_store[];
      metric_vec_t alpha;
      metric_vec_t beta;
      metric_vec_t next;
      gamma_vec_t step_gamma;

      erased_bits(snap, y, erase, erased);

      // Compute the branch costs of every step, padding included
      gamma = new[steps * NPAT];
      for (int k = 0; k < steps; k++) begin
        if (k < count) begin
          bit flat = 0;
          for (int age = 0; age < 5; age++) begin
            if (k - age >= 0 && erased[k-age]) flat = 1;
          end
          step_gammas(snap, y[k], (k >= 1) ? y[k-1] : 0, (k >= 2) ? y[k-2] : 0, k >= 1, k >= 2,
                      flat, apri[k], step_gamma);
        end else begin
          step_gamma = '{default: 0};
        end
        for (int pattern = 0; pattern < NPAT; pattern++) begin
          gamma[k*NPAT+pattern] = step_gamma[pattern];
        end
      end

      app = new[count];
      alpha_store = new[WIN_BITS * NSTATE];
      for (int window = 0; window < windows; window++) begin
        int start = window * WIN_BITS;

        // Acquire forward over the previous window
        alpha = '{default: 0};
        if (window > 0) begin
          for (int k = start - WIN_BITS; k < start; k++) begin
            for (int pattern = 0; pattern < NPAT; pattern++) begin
              step_gamma[pattern] = gamma[k*NPAT+pattern];
            end
            forward_step(alpha, step_gamma, next);
            alpha = next;
          end
        end

        // Run forward over the window and keep alpha[k]
        for (int k = start; k < start + WIN_BITS; k++) begin
          for (int state = 0; state < NSTATE; state++) begin
            alpha_store[(k-start)*NSTATE+state] = alpha[state];
          end
          for (int pattern = 0; pattern < NPAT; pattern++) begin
            step_gamma[pattern] = gamma[k*NPAT+pattern];
          end
          forward_step(alpha, step_gamma, next);
          alpha = next;
        end

        // Acquire backward over the next window
        beta = '{default: 0};
        if (window < windows - 1) begin
          for (int k = start + 2 * WIN_BITS - 1; k >= start + WIN_BITS; k--) begin
            for (int pattern = 0; pattern < NPAT; pattern++) begin
              step_gamma[pattern] = gamma[k*NPAT+pattern];
            end
            backward_step(beta, step_gamma, next);
            beta = next;
          end
        end

        // Run backward and form the APP of every bit
        for (int k = start + WIN_BITS - 1; k >= start; k--) begin
          for (int pattern = 0; pattern < NPAT; pattern++) begin
            step_gamma[pattern] = gamma[k*NPAT+pattern];
          end
          if (k < count) begin
            for (int state = 0; state < NSTATE; state++) begin
              alpha[state] = alpha_store[(k-start)*NSTATE+state];
            end
            app[k] = app_of(alpha, step_gamma, beta);
          end
          backward_step(beta, step_gamma, next);
          beta = next;
        end
      end

      for (int k = 0; k < count; k++) result.app.push_back(app[k]);

      foreach (result.app[k]) begin
        result.llr.push_back(llr_of(result.app[k], apri[k], snap.sa, snap.so));
        result.decision.push_back(result.app[k] < 0);
        result.app_magnitude.push_back(app_magnitude_of(result.app[k], snap.so));
      end
      return result;
    endfunction

  endclass

  // Register file, coefficient bank and status queue
  // Adaptation and quality controls of a sector, captured at its first output transfer
  typedef struct {
    bit train_en;
    bit dd_en;
    int forget_k;
    int threshold;
    int margin;
    longint p_limit;
    longint var_floor;
    longint var_ceil;
    longint delta;
    int low_thresh;
  } adapt_ctl_t;

  // RLS state of one entry as plain integers
  typedef struct {
    longint t1;
    longint t2;
    longint m0;
    longint m1;
    longint m2;
    longint variance;
    longint p11;
    longint p12;
    longint p22;
  } rls_entry_t;

  // RLS update of one entry, bit for bit
  class bhr_rls;

    static function longint sat(longint value, int width);
      longint high = (longint'(1) <<< (width - 1)) - 1;
      longint low = -(longint'(1) <<< (width - 1));
      if (value > high) return high;
      if (value < low) return low;
      return value;
    endfunction

    static function int clamp_k(int forget_k);
      if (forget_k < FORGET_K_MIN) return FORGET_K_MIN;
      if (forget_k > FORGET_K_MAX) return FORGET_K_MAX;
      return forget_k;
    endfunction

    static function int msb_of(longint value);
      int msb = 0;
      for (int bit_index = 0; bit_index < 63; bit_index++) begin
        if (value[bit_index]) msb = bit_index;
      end
      return msb;
    endfunction

    static function rls_entry_t from_fields(longint unsigned fields[NUM_FIELDS]);
      rls_entry_t entry;
      entry.t1 = sign_extend(fields[FIELD_T1], 24);
      entry.t2 = sign_extend(fields[FIELD_T2], 24);
      entry.m0 = sign_extend(fields[FIELD_M0], 24);
      entry.m1 = sign_extend(fields[FIELD_M1], 24);
      entry.m2 = sign_extend(fields[FIELD_M2], 24);
      entry.variance = longint'(fields[FIELD_VAR] & 'hFF_FFFF);
      entry.p11 = longint'(fields[FIELD_P11] & 'hFFFF_FFFF);
      entry.p12 = sign_extend(fields[FIELD_P12], 32);
      entry.p22 = longint'(fields[FIELD_P22] & 'hFFFF_FFFF);
      return entry;
    endfunction

    static function void to_fields(rls_entry_t entry, output longint unsigned fields[NUM_FIELDS]);
      fields[FIELD_T1]  = entry.t1 & 'hFF_FFFF;
      fields[FIELD_T2]  = entry.t2 & 'hFF_FFFF;
      fields[FIELD_M0]  = entry.m0 & 'hFF_FFFF;
      fields[FIELD_M1]  = entry.m1 & 'hFF_FFFF;
      fields[FIELD_M2]  = entry.m2 & 'hFF_FFFF;
      fields[FIELD_VAR] = entry.variance & 'hFF_FFFF;
      fields[FIELD_P11] = entry.p11 & 'hFFFF_FFFF;
      fields[FIELD_P12] = entry.p12 & 'hFFFF_FFFF;
      fields[FIELD_P22] = entry.p22 & 'hFFFF_FFFF;
    endfunction

    // Entry that the write-back stores, and whether the update diverged
    static function bit update(rls_entry_t source, int y0, int y1, int y2, int forget_k,
                               longint p_limit, longint var_floor, longint var_ceil, longint delta,
                               output rls_entry_t result);
      int k = clamp_k(forget_k);
      longint round_k = longint'(1) <<< (k - 1);
      longint y[3];
      longint mean[3];
      longint noise[3];
      longint x[3];
      longint error;
      longint pi1;
      longint pi2;
      longint quadratic;
      longint denominator;
      longint gain1;
      longint gain2;
      longint a1;
      longint b1;
      longint c1;
      int msb;
      int shift;
      longint recip;
      rls_entry_t next;
      bit diverged = 0;

      y = '{y0, y1, y2};
      mean = '{source.m0, source.m1, source.m2};

      // Noise, regressor and prediction error
      for (int j = 0; j < 3; j++) begin
        noise[j] = y[j] * 16384 - mean[j];
        x[j] = (noise[j] + 512) >>> 10;
      end
      error = x[0] - ((source.t1 * x[1] + source.t2 * x[2] + (longint'(1) <<< 21)) >>> 22);

      // P times x and the quadratic form
      pi1 = sat((source.p11 * x[1] + source.p12 * x[2] + 2048) >>> 12, 32);
      pi2 = sat((source.p12 * x[1] + source.p22 * x[2] + 2048) >>> 12, 32);
      quadratic = x[1] * pi1 + x[2] * pi2;

      next = source;
      if (quadratic < 0) begin
        diverged = 1;
      end else begin
        // Gain through the reciprocal table
        denominator = (longint'(1) <<< 28) - (longint'(1) <<< (28 - k)) + (quadratic >>> k);
        msb = msb_of(denominator);
        recip = bhr_conversion::recip(int'((denominator >> (msb - 7)) & 127));
        shift = msb + k - 28;
        gain1 = sat((pi1 * recip + (longint'(1) <<< (shift - 1))) >>> shift, 32);
        gain2 = sat((pi2 * recip + (longint'(1) <<< (shift - 1))) >>> shift, 32);

        // Taps, P, means and variance
        next.t1 = source.t1 + ((gain1 * error + 8192) >>> 14);
        next.t2 = source.t2 + ((gain2 * error + 8192) >>> 14);
        a1 = source.p11 - ((gain1 * pi1 + (longint'(1) <<< 23)) >>> 24);
        b1 = source.p12 - ((gain1 * pi2 + (longint'(1) <<< 23)) >>> 24);
        c1 = source.p22 - ((gain2 * pi2 + (longint'(1) <<< 23)) >>> 24);
        next.p11 = a1 + ((a1 + round_k) >>> k);
        next.p12 = b1 + ((b1 + round_k) >>> k);
        next.p22 = c1 + ((c1 + round_k) >>> k);
        next.m0 = source.m0 + ((noise[0] + round_k) >>> k);
        next.m1 = source.m1 + ((noise[1] + round_k) >>> k);
        next.m2 = source.m2 + ((noise[2] + round_k) >>> k);
        next.variance = source.variance + ((error * error - source.variance + round_k) >>> k);

        // Divergence
        if (next.t1 >= (longint'(1) <<< 22) || next.t1 <= -(longint'(1) <<< 22)) diverged = 1;
        if (next.t2 >= (longint'(1) <<< 22) || next.t2 <= -(longint'(1) <<< 22)) diverged = 1;
        if (next.p11 < 0 || next.p11 > p_limit || next.p22 < 0 || next.p22 > p_limit) begin
          diverged = 1;
        end
        if (next.p12 != sat(next.p12, 32)) diverged = 1;
        if (next.variance < var_floor || next.variance > var_ceil) diverged = 1;
      end

      if (diverged) begin
        result = source;
        result.p11 = delta;
        result.p22 = delta;
        result.p12 = 0;
      end else begin
        result = next;
      end
      return diverged;
    endfunction

  endclass

  // Saturating 32-bit counter whose events reach a read COUNT_LAT cycles later
  class bhr_counter;
    longint unsigned settled;
    longint event_cycles[$];
    int event_amounts[$];

    function void reset();
      settled = 0;
      event_cycles = {};
      event_amounts = {};
    endfunction

    function void add(longint cycle, int amount);
      if (amount == 0) return;
      event_cycles.push_back(cycle);
      event_amounts.push_back(amount);
    endfunction

    function void settle(longint through);
      while (event_cycles.size() > 0 && event_cycles[0] <= through) begin
        settled += event_amounts[0];
        if (settled > 32'hFFFF_FFFF) settled = 32'hFFFF_FFFF;
        void'(event_cycles.pop_front());
        void'(event_amounts.pop_front());
      end
    endfunction

    // Value of a read completing in this cycle
    function longint unsigned read(longint cycle);
      settle(cycle - COUNT_LAT);
      return settled;
    endfunction

    // Clear completing in this cycle: events from cycle - 3 on are kept
    function void clear(longint cycle);
      settle(cycle - COUNT_LAT);
      settled = 0;
    endfunction

    // Events in a range of cycles
    function int events_in(longint first, longint last);
      int count = 0;
      foreach (event_cycles[index]) begin
        if (event_cycles[index] >= first && event_cycles[index] <= last) count++;
      end
      return count;
    endfunction

    // Every event, settled or not
    function longint unsigned total();
      longint unsigned sum = settled;
      foreach (event_amounts[index]) sum += event_amounts[index];
      return (sum > 32'hFFFF_FFFF) ? 32'hFFFF_FFFF : sum;
    endfunction
  endclass

  // Sticky ERROR bit: an event in cycle e shows in a read in e + 1 at the earliest and in
  // e + ERROR_LAT at the latest, and a clear acts on sets before its own cycle
  class bhr_sticky_bit;
    longint sets  [$];
    longint clears[$];

    function void reset();
      sets   = {};
      clears = {};
    endfunction

    function void set(longint cycle);
      sets.push_back(cycle);
    endfunction

    function void clear(longint cycle);
      longint oldest;
      clears.push_back(cycle);

      // Drop sets that this clear certainly removed, and clears older than every set
      while (sets.size() > 0 && sets[0] + ERROR_LAT <= cycle) void'(sets.pop_front());
      oldest = (sets.size() > 0) ? sets[0] : cycle;
      while (clears.size() > 1 && clears[0] <= oldest) void'(clears.pop_front());
    endfunction

    // Read completing in this cycle: must read 1 when certain, 0 when not possible
    function void read(longint cycle, output bit certain, output bit possible);
      certain  = 0;
      possible = 0;
      foreach (sets[index]) begin
        longint set_cycle = sets[index];
        bit may_be_cleared = 0;
        bit surely_cleared = 0;
        if (set_cycle >= cycle) continue;
        foreach (clears[clear_index]) begin
          longint clear_cycle = clears[clear_index];
          if (clear_cycle > set_cycle && clear_cycle < cycle) may_be_cleared = 1;
          if (clear_cycle >= set_cycle + ERROR_LAT && clear_cycle < cycle) surely_cleared = 1;
        end
        if (!may_be_cleared && cycle >= set_cycle + ERROR_LAT) certain = 1;
        if (!surely_cleared) possible = 1;
      end
    endfunction
  endclass

  // Sector as the model sees it
  class bhr_model_sector;
    int id;
    int tag;
    bit training;
    bhr_snapshot snap;
    int y[$];
    int apri[$];
    bit erase[$];
    bit known[$];
    longint accept_cycle[$];
    bit complete;
    bhr_detect_result expected;

    // Bits that the candidates use, which are the plan's for a sector cut by reset
    int cand_y[$];
    bit cand_known[$];
    bit cand_erased[$];

    // Timeline
    longint start_cycle = -1;
    longint last_out_cycle = -1;
    bit ctl_captured;
    adapt_ctl_t ctl;

    function int beats_in();
      return accept_cycle.size();
    endfunction

    function void set_expected(bhr_detect_result result, int bit_y[$], bit bit_erase[$],
                               bit bit_known[$]);
      expected = result;
      cand_y = bit_y;
      cand_known = bit_known;
      bhr_detector::erased_bits(snap, bit_y, bit_erase, cand_erased);
    endfunction

    // Cycle of its end, or -1 before its last output transfer
    function longint end_cycle();
      return (last_out_cycle < 0) ? -1 : last_out_cycle + SECTOR_END_LAT;
    endfunction

    // Did it end before this cycle?
    function bit ended_before(longint cycle);
      return last_out_cycle >= 0 && end_cycle() < cycle;
    endfunction
  endclass

  // Register file and coefficient bank
  class bhr_bank_model;

    // Registers
    logic [31:0] ctrl;
    logic [31:0] llr_scale;
    logic [31:0] pr_target;
    logic [31:0] init_var;
    logic [31:0] init_delta;
    logic [31:0] adapt_ctrl;
    logic [31:0] p_limit;
    logic [31:0] var_floor;
    logic [31:0] var_ceil;
    logic [31:0] quality_ctrl;

    // Mirrors for the tests: ERROR bits certainly set, and framing events since reset
    logic [31:0] error_bits;
    longint unsigned framing_count;

    // Bank: two copies of every entry
    longint unsigned fields[2][NPAT][NUM_FIELDS];
    det_coef_t coef[2][NPAT];
    bit select[NPAT];
    bit dirty[NPAT];
    bit owner_fw[NPAT];
    int owner_tag[NPAT];

    int init_count;

    function new();
      reset();
    endfunction

    function void reset();
      ctrl = '0;
      llr_scale = LLR_SCALE_RESET;
      pr_target = PR_TARGET_RESET;
      init_var = INIT_VAR_RESET;
      init_delta = INIT_DELTA_RESET;
      adapt_ctrl = ADAPT_CTRL_RESET;
      p_limit = P_LIMIT_RESET;
      var_floor = VAR_FLOOR_RESET;
      var_ceil = VAR_CEIL_RESET;
      quality_ctrl = QUALITY_CTRL_RESET;
      error_bits = '0;
      framing_count = 0;
      init_count = 0;
      init_pass(pr_target, init_var, init_delta);
    endfunction

    // Field formats
    static function int field_width(int field);
      return (field >= FIELD_P11) ? 32 : 24;
    endfunction

    static function bit field_signed(int field);
      return field != FIELD_VAR && field != FIELD_P11 && field != FIELD_P22;
    endfunction

    // 32-bit image of a stored field
    static function logic [31:0] field_image(longint unsigned value, int field);
      int width = field_width(field);
      if (field_signed(field)) return 32'(sign_extend(value, width));
      return 32'(value & ((longint'(1) <<< width) - 1));
    endfunction

    function int active_copy(int pattern);
      return select[pattern];
    endfunction

    function int shadow_copy(int pattern);
      return !select[pattern];
    endfunction

    // Copy that the shadow window shows
    function int shadow_view(int pattern);
      return dirty[pattern] ? shadow_copy(pattern) : active_copy(pattern);
    endfunction

    function void convert(int copy, int pattern);
      longint unsigned entry[NUM_FIELDS];
      for (int field = 0; field < NUM_FIELDS; field++) entry[field] = fields[copy][pattern][field];
      coef[copy][pattern] = bhr_conversion::convert(entry);
    endfunction

    // Symbol of bit b of a pattern
    static function int symbol(int pattern, int position);
      return pattern[position] ? 1 : -1;
    endfunction

    function int target_tap(int index);
      return int'($signed(pr_target[8*index+:8]));
    endfunction

    // Load both copies from a target, variance and delta
    function void init_pass(logic [31:0] target, logic [31:0] variance, logic [31:0] delta);
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        for (int copy = 0; copy < 2; copy++) begin
          for (int mean = 0; mean < 3; mean++) begin
            longint level = 0;
            for (int tap = 0; tap < 3; tap++) begin
              level += longint'($signed(target[8*tap+:8])) * symbol(pattern, mean + tap);
            end
            fields[copy][pattern][FIELD_M0+mean] = longint'(level * 16384) & 'hFF_FFFF;
          end
          fields[copy][pattern][FIELD_T1]  = 0;
          fields[copy][pattern][FIELD_T2]  = 0;
          fields[copy][pattern][FIELD_VAR] = variance[23:0];
          fields[copy][pattern][FIELD_P11] = delta;
          fields[copy][pattern][FIELD_P22] = delta;
          fields[copy][pattern][FIELD_P12] = 0;
          convert(copy, pattern);
        end
        dirty[pattern] = 0;
        select[pattern] = 0;
        owner_fw[pattern] = 1;
        owner_tag[pattern] = 0;
      end
      init_count++;
    endfunction

    // Snapshot of the active coefficients and the per-sector controls
    function bhr_snapshot snapshot();
      bhr_snapshot snap = new();
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        snap.coef[pattern] = coef[active_copy(pattern)][pattern];
      end
      snap.sa = int'(llr_scale[11:0]);
      snap.so = int'(llr_scale[23:16]);
      snap.clip_erase = ctrl[0];
      return snap;
    endfunction

    // Adaptation and quality controls as a sector captures them
    function adapt_ctl_t adapt_controls();
      adapt_ctl_t ctl;
      ctl.train_en = adapt_ctrl[0];
      ctl.dd_en = adapt_ctrl[1];
      ctl.forget_k = bhr_rls::clamp_k(int'(adapt_ctrl[7:4]));
      ctl.threshold = int'(adapt_ctrl[13:8]);
      ctl.margin = int'(adapt_ctrl[21:16]);
      ctl.p_limit = longint'(p_limit);
      ctl.var_floor = longint'(var_floor[23:0]);
      ctl.var_ceil = longint'(var_ceil[23:0]);
      ctl.delta = longint'(init_delta);
      ctl.low_thresh = int'(quality_ctrl[5:0]);
      return ctl;
    endfunction

    // Copy an update or a firmware write reads
    function int source_copy(int pattern, bit writer_fw, int writer_tag);
      bit own = dirty[pattern] && (writer_fw ? owner_fw[pattern] :
          (!owner_fw[pattern] && owner_tag[pattern] == writer_tag));
      return own ? shadow_copy(pattern) : active_copy(pattern);
    endfunction

    function rls_entry_t entry_of(int copy, int pattern);
      longint unsigned entry[NUM_FIELDS];
      for (int field = 0; field < NUM_FIELDS; field++) entry[field] = fields[copy][pattern][field];
      return bhr_rls::from_fields(entry);
    endfunction

    // Whole-entry write of the shadow copy by a sector
    function void sector_write(int pattern, int tag, rls_entry_t entry);
      longint unsigned entry_fields[NUM_FIELDS];
      int target = shadow_copy(pattern);
      bhr_rls::to_fields(entry, entry_fields);
      for (int field = 0; field < NUM_FIELDS; field++) begin
        fields[target][pattern][field] = entry_fields[field];
      end
      convert(target, pattern);
      dirty[pattern] = 1;
      owner_fw[pattern] = 0;
      owner_tag[pattern] = tag;
    endfunction

    // Shadow window write: rebuild the whole entry from the copy the writer reads.
    // Returns 1 when a sector's change is discarded.
    function bit shadow_write(int pattern, int field, logic [31:0] wdata, logic [3:0] strb);
      int source = source_copy(pattern, 1, 0);
      int target = shadow_copy(pattern);
      logic [31:0] image = field_image(fields[source][pattern][field], field);
      bit took = dirty[pattern] && !owner_fw[pattern];
      for (int lane = 0; lane < 4; lane++) begin
        if (strb[lane]) image[8*lane+:8] = wdata[8*lane+:8];
      end
      for (int other = 0; other < NUM_FIELDS; other++) begin
        fields[target][pattern][other] = fields[source][pattern][other];
      end
      fields[target][pattern][field] = longint'(image) & ((longint'(1) <<< field_width(field)) - 1);
      convert(target, pattern);
      dirty[pattern] = 1;
      owner_fw[pattern] = 1;
      owner_tag[pattern] = 0;
      return took;
    endfunction

    static function longint unsigned saturate_count(longint unsigned value);
      return (value > 32'hFFFF_FFFF) ? 32'hFFFF_FFFF : value;
    endfunction

    // Firmware commit and discard, in the listed order
    function void fw_command(logic [31:0] bits);
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        if (bits[CMD_FW_COMMIT] && dirty[pattern] && owner_fw[pattern]) begin
          select[pattern] = !select[pattern];
          dirty[pattern]  = 0;
        end
      end
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        if (bits[CMD_FW_DISCARD] && dirty[pattern] && owner_fw[pattern]) dirty[pattern] = 0;
      end
    endfunction

    // Pass commits the tag's entries and fail drops them. Returns 0 when the tag owns none.
    function bit apply_status(int tag, bit pass);
      bit owned = 0;
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        if (dirty[pattern] && !owner_fw[pattern] && owner_tag[pattern] == tag) begin
          owned = 1;
          if (pass) select[pattern] = !select[pattern];
          dirty[pattern] = 0;
        end
      end
      return owned;
    endfunction

    // Entries that a sector holds dirty
    function int sector_dirty_count();
      int count = 0;
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        if (dirty[pattern] && !owner_fw[pattern]) count++;
      end
      return count;
    endfunction

    // Decode an address
    static function addr_class_e classify(logic [15:0] address, output int pattern,
                                          output int field);
      logic [15:0] word = {address[15:2], 2'b00};
      pattern = 0;
      field   = 0;
      if (word >= SHADOW_BASE && word < ENTRY_STATE_BASE) begin
        pattern = int'((word & 16'h07FF) / WINDOW_STRIDE);
        field   = int'(word[5:2]);
        if (field >= NUM_FIELDS) return ADDR_WINDOW_HOLE;
        return (word < ACTIVE_BASE) ? ADDR_SHADOW : ADDR_ACTIVE;
      end
      if (word >= ENTRY_STATE_BASE && word < ENTRY_STATE_BASE + 4 * NPAT) begin
        pattern = int'(word[6:2]);
        return ADDR_ENTRY_STATE;
      end
      if (word >= UPDATE_COUNT_BASE && word < SKIP_COUNT_BASE + 4 * NPAT) begin
        pattern = int'(word[6:2]);
        return ADDR_COUNTER;
      end
      case (int'(word))
        REG_ID: return ADDR_ID;
        REG_CTRL, REG_LLR_SCALE, REG_PR_TARGET, REG_INIT_VAR, REG_INIT_DELTA, REG_ADAPT_CTRL,
            REG_P_LIMIT, REG_VAR_FLOOR, REG_VAR_CEIL, REG_QUALITY_CTRL:
        return ADDR_CONTROL;
        REG_CMD: return ADDR_CMD;
        REG_STATUS: return ADDR_STATUS;
        REG_ERROR: return ADDR_ERROR;
        REG_FRAMING_COUNT, REG_DROPPED_COUNT, REG_FW_TOOK_COUNT, REG_DIVERGE_COUNT,
            REG_OWNER_SKIP_COUNT, REG_HOLD_SKIP_COUNT, REG_DISCARD_COUNT, REG_ERASED_COUNT,
            REG_CLIP_COUNT, REG_SECTOR_COUNT:
        return ADDR_COUNTER;
        REG_QUALITY, REG_QUALITY_LOW, REG_QUALITY_BITS: return ADDR_QUALITY;
        default: return ADDR_UNMAPPED;
      endcase
    endfunction

    static function bit is_bank_window(addr_class_e kind);
      return kind == ADDR_SHADOW || kind == ADDR_ACTIVE;
    endfunction

    // Accesses that the bank serves: a window access that does not complete with an error
    static function bit is_bank_access(logic [15:0] address, bit write);
      int pattern;
      int field;
      addr_class_e kind = classify(address, pattern, field);
      return kind == ADDR_SHADOW || (kind == ADDR_ACTIVE && !write);
    endfunction

    static function logic [31:0] apply_strobe(logic [31:0] old_value, logic [31:0] wdata,
                                              logic [3:0] strb);
      logic [31:0] value = old_value;
      for (int lane = 0; lane < 4; lane++) begin
        if (strb[lane]) value[8*lane+:8] = wdata[8*lane+:8];
      end
      return value;
    endfunction

    function logic [31:0] entry_state(int pattern);
      logic [31:0] value = '0;
      value[0]   = dirty[pattern];
      value[1]   = select[pattern];
      value[2]   = owner_fw[pattern];
      value[6:3] = owner_fw[pattern] ? 4'd0 : 4'(owner_tag[pattern]);
      return value;
    endfunction

    // Control register read or write
    function logic [31:0] control(int word, bit write, logic [31:0] wdata, logic [3:0] strb);
      case (word)
        REG_CTRL: begin
          if (write) ctrl = apply_strobe(ctrl, wdata, strb) & CTRL_MASK;
          return ctrl;
        end
        REG_LLR_SCALE: begin
          if (write) llr_scale = apply_strobe(llr_scale, wdata, strb) & LLR_SCALE_MASK;
          return llr_scale;
        end
        REG_PR_TARGET: begin
          if (write) pr_target = apply_strobe(pr_target, wdata, strb) & PR_TARGET_MASK;
          return pr_target;
        end
        REG_INIT_VAR: begin
          if (write) init_var = apply_strobe(init_var, wdata, strb) & INIT_VAR_MASK;
          return init_var;
        end
        REG_INIT_DELTA: begin
          if (write) init_delta = apply_strobe(init_delta, wdata, strb);
          return init_delta;
        end
        REG_ADAPT_CTRL: begin
          if (write) adapt_ctrl = apply_strobe(adapt_ctrl, wdata, strb) & ADAPT_CTRL_MASK;
          return adapt_ctrl;
        end
        REG_P_LIMIT: begin
          if (write) p_limit = apply_strobe(p_limit, wdata, strb);
          return p_limit;
        end
        REG_VAR_FLOOR: begin
          if (write) var_floor = apply_strobe(var_floor, wdata, strb) & VAR_LIMIT_MASK;
          return var_floor;
        end
        REG_VAR_CEIL: begin
          if (write) var_ceil = apply_strobe(var_ceil, wdata, strb) & VAR_LIMIT_MASK;
          return var_ceil;
        end
        default: begin
          if (write) quality_ctrl = apply_strobe(quality_ctrl, wdata, strb) & QUALITY_CTRL_MASK;
          return quality_ctrl;
        end
      endcase
    endfunction

  endclass

  // Status in the queue
  class bhr_model_status;
    int tag;
    bit pass;
    longint accept_cycle;
    bhr_model_sector waits[$];
    bit was_ready;
    bit waited_flight;
  endclass

  // Update between its issue check and the end of its flight
  class bhr_model_update;
    longint issue_cycle;
    int pattern;
    int tag;
    bit diverged;
    rls_entry_t result;
  endclass

  // Issue check of one output transfer
  class bhr_model_check;
    longint cycle;
    bhr_model_sector sector;
    int beat;
  endclass

  // Quality figures of one sector
  class bhr_quality_figure;
    longint visible_from;
    int tag;
    int mean;
    int low;
    int bits;
  endclass

  // Receives the model's outcomes, for coverage
  virtual class bhr_model_observer;
    pure virtual function void issue_outcome(issue_outcome_e outcome, int pattern, bit training);
    pure virtual function void status_outcome(status_outcome_e outcome);
    pure virtual function void bank_access(bit waited_for_updates, bit write);
    pure virtual function void clear_meeting(bit cleared, bit kept);
    pure virtual function void quality_capture(int bits);
  endclass

  // Cycle engine of the block: bank, registers, statistics, statuses, adaptation and quality.
  // A caller hands it the port events of each cycle in order, and every read sees the state at
  // the start of its cycle.
  class bhr_block_model;
    bhr_bank_model bank;
    bhr_model_observer observer;
    longint cycle;
    string messages[$];

    // Statistics
    bhr_counter framing;
    bhr_counter dropped;
    bhr_counter fw_took;
    bhr_counter diverge;
    bhr_counter owner_skip;
    bhr_counter hold_skip;
    bhr_counter discard;
    bhr_counter erased;
    bhr_counter clipped;
    bhr_counter sectors;
    bhr_counter updates[NPAT];
    bhr_counter skips[NPAT];
    bhr_counter all_counters[$];
    bhr_sticky_bit error_bit[4];

    // Initialization pass and its configuration, read in its first cycle
    bit pass_active;
    longint pass_first;
    longint pass_last;
    bit pass_ended;
    logic [31:0] pass_target;
    logic [31:0] pass_var;
    logic [31:0] pass_delta;

    // Status queue and the sectors between start and end
    bhr_model_status statuses[$];
    bhr_model_sector live[$];

    // Updates in flight and issue checks to come
    bhr_model_update flight[$];
    longint last_issue[NPAT];
    bhr_model_check checks[$];

    // Bank window transfer between its first selected cycle and its completion
    bit bank_open;
    bit bank_armed;
    bit bank_write;
    longint bank_pending_from;
    bit bank_pending;
    bit bank_flight_seen;

    // APB write that acts at the end of its cycle
    bit write_due;
    logic [15:0] write_addr;
    logic [31:0] write_data;
    logic [3:0] write_strb;

    // Quality figures
    bhr_quality_figure quality_shown;
    bhr_quality_figure quality_due[$];

    // Outcome totals since reset, for the tests
    int issue_totals[4];
    int status_totals[5];

    function new();
      bank = new();
      framing = new();
      dropped = new();
      fw_took = new();
      diverge = new();
      owner_skip = new();
      hold_skip = new();
      discard = new();
      erased = new();
      clipped = new();
      sectors = new();
      all_counters = {
        framing, dropped, fw_took, diverge, owner_skip, hold_skip, discard, erased, clipped, sectors
      };
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        updates[pattern] = new();
        skips[pattern]   = new();
        all_counters.push_back(updates[pattern]);
        all_counters.push_back(skips[pattern]);
      end
      foreach (error_bit[index]) error_bit[index] = new();
      reset(0);
    endfunction

    function void mismatch(string message);
      messages.push_back(message);
    endfunction

    // Reset released: the pass after reset runs from the first cycle that accepts transfers
    function void reset(longint release_cycle);
      bank.reset();
      foreach (all_counters[index]) all_counters[index].reset();
      foreach (error_bit[index]) error_bit[index].reset();
      pass_active = 1;
      pass_first = release_cycle;
      pass_last = release_cycle + INIT_RESET_CYCLES - 1;
      pass_ended = 0;
      pass_target = bank.pr_target;
      pass_var = bank.init_var;
      pass_delta = bank.init_delta;
      statuses = {};
      live = {};
      flight = {};
      checks = {};
      foreach (last_issue[pattern]) last_issue[pattern] = -1000;
      bank_open = 0;
      bank_armed = 0;
      bank_pending = 0;
      write_due = 0;
      quality_shown = null;
      quality_due = {};
      issue_totals = '{default: 0};
      status_totals = '{default: 0};
      cycle = release_cycle - 1;
    endfunction

    function bit in_pass(longint at);
      return pass_active && at >= pass_first && at <= pass_last;
    endfunction

    function bit in_flight(longint at);
      foreach (flight[index]) begin
        if (at > flight[index].issue_cycle && at <= flight[index].issue_cycle + ADAPT_FLIGHT) begin
          return 1;
        end
      end
      return 0;
    endfunction

    // Statuses queued at the start of the cycle
    function int status_level();
      int level = 0;
      foreach (statuses[index]) begin
        if (statuses[index].accept_cycle < cycle) level++;
      end
      return level;
    endfunction

    // Nothing left that could change state without a port event
    function bit quiet();
      return !pass_active && statuses.size() == 0 && flight.size() == 0 && checks.size() == 0 &&
          live.size() == 0 && !bank_open && quality_due.size() == 0;
    endfunction

    // Can the issue checks of this cycle be decided?
    function bit checks_ready(longint at);
      foreach (checks[index]) begin
        if (checks[index].cycle > at) break;
        if (checks[index].sector.expected == null) return 0;
      end
      return 1;
    endfunction

    function bhr_model_check first_blocked(longint at);
      foreach (checks[index]) begin
        if (checks[index].cycle > at) break;
        if (checks[index].sector.expected == null) return checks[index];
      end
      return null;
    endfunction

    // Is the head status ready in this cycle?
    function bit head_ready();
      bhr_model_status head;
      if (statuses.size() == 0 || bank_pending) return 0;
      head = statuses[0];
      if (head.accept_cycle >= cycle) return 0;
      foreach (head.waits[index]) begin
        if (!head.waits[index].ended_before(cycle)) return 0;
      end
      return 1;
    endfunction

    // Start of a cycle
    function void begin_cycle(longint at);
      cycle = at;
      bank_pending = bank_open && bank_armed && bank_pending_from <= cycle;
    endfunction

    // Handshake levels of the cycle
    function void ready_levels(bit s_ready, bit status_ready);
      bit expected_status_ready = !in_pass(cycle) && status_level() < STATUS_QUEUE_DEPTH;
      if (in_pass(cycle) && s_ready) begin
        mismatch($sformatf(
                 "s_axis_tready high in cycle %0d of an initialization pass (%0d-%0d)",
                 cycle,
                 pass_first,
                 pass_last
                 ));
      end
      if (status_ready != expected_status_ready) begin
        mismatch($sformatf(
                 "status_ready expected %0d, seen %0d (%0d statuses queued, pass %0d)",
                 expected_status_ready,
                 status_ready,
                 status_level(),
                 in_pass(
                     cycle
                 )
                 ));
      end
    endfunction

    // Input beat accepted
    function void input_beat(bhr_model_sector sector, int beat, logic [31:0] data, logic [8:0] user,
                             bit first);
      int erased_bits = 0;
      int clipped_bits = 0;
      int framing_events = 0;
      if (in_pass(cycle)) begin
        mismatch($sformatf("input beat accepted in cycle %0d of an initialization pass", cycle));
      end

      // Take the snapshot before anything of this cycle acts
      if (first) begin
        sector.snap = bank.snapshot();
        sector.start_cycle = cycle;
        live.push_back(sector);
      end

      // Count erasures, clipped samples and framing events
      for (int lane = 0; lane < 2; lane++) begin
        int sample = int'($signed(data[8*lane+:8]));
        bit clip = (sample == -128) || (sample == 127);
        if (clip) clipped_bits++;
        if (user[lane] || (clip && sector.snap.clip_erase)) erased_bits++;
      end
      erased.add(cycle, erased_bits);
      clipped.add(cycle, clipped_bits);
      if (int'(user[8:5]) != sector.tag) begin
        error_bit[ERROR_TAG_CHANGE].set(cycle);
        framing_events = 1;
      end
      if (user[4] != sector.training) begin
        error_bit[ERROR_TRAINING_CHANGE].set(cycle);
        framing_events = 1;
      end
      if (beat == SECTOR_BITS_LIMIT / 2) begin
        error_bit[ERROR_OVERLENGTH].set(cycle);
        framing_events++;
      end
      framing.add(cycle, framing_events);
      bank.framing_count += framing_events;
    endfunction

    // Output transfer
    function void output_transfer(bhr_model_sector sector, int beat, bit last);
      bhr_model_check check = new();
      if (!sector.ctl_captured) begin
        sector.ctl = bank.adapt_controls();
        sector.ctl_captured = 1;
      end
      check.cycle  = cycle + ADAPT_ISSUE_LAT;
      check.sector = sector;
      check.beat   = beat;
      checks.push_back(check);
      if (last) begin
        sector.last_out_cycle = cycle;
        sectors.add(cycle, 1);
        capture_quality(sector);
      end
    endfunction

    function void capture_quality(bhr_model_sector sector);
      bhr_quality_figure figure = new();
      longint sum = 0;
      int count;
      if (sector.expected == null) begin
        mismatch($sformatf("sector %0d ended without expected values", sector.id));
        return;
      end
      count = sector.expected.app_magnitude.size();
      if (count > QUALITY_COUNT_MAX) count = QUALITY_COUNT_MAX;
      figure.low = 0;
      for (int k = 0; k < count; k++) begin
        sum += sector.expected.app_magnitude[k];
        if (sector.expected.app_magnitude[k] < sector.ctl.low_thresh) figure.low++;
      end
      figure.visible_from = cycle + QUALITY_LAT;
      figure.tag = sector.tag;
      figure.bits = count;
      figure.mean = int'((16 * sum) / count);
      quality_due.push_back(figure);
      if (observer != null) observer.quality_capture(sector.expected.app_magnitude.size());
    endfunction

    // First cycle of an APB transfer with psel high
    function void apb_select(logic [15:0] addr, bit write);
      if (!bhr_bank_model::is_bank_access(addr, write)) return;
      bank_open  = 1;
      bank_armed = 0;
      bank_write = write;
    endfunction

    // Status accepted
    function void status_accept(int tag, bit pass);
      bhr_model_status status = new();
      status.tag = tag;
      status.pass = pass;
      status.accept_cycle = cycle;
      foreach (live[index]) begin
        if (live[index].tag == tag && live[index].start_cycle < cycle &&
            !(live[index].last_out_cycle >= 0 && live[index].end_cycle() <= cycle)) begin
          status.waits.push_back(live[index]);
        end
      end
      statuses.push_back(status);
      if (status.waits.size() > 0 && observer != null)
        observer.status_outcome(STATUS_WAITED_SECTOR);
      if (status.waits.size() > 0) status_totals[STATUS_WAITED_SECTOR]++;
    endfunction

    // Read value of a register as the start of this cycle shows it, and the bits that may
    // differ because the specification leaves their timing open
    function void read_register(logic [15:0] addr, output logic [31:0] rdata,
                                output logic [31:0] free, output bit slverr);
      int pattern;
      int field;
      addr_class_e kind = bhr_bank_model::classify(addr, pattern, field);
      int word = int'({addr[15:2], 2'b00});
      rdata  = '0;
      free   = '0;
      slverr = 0;
      case (kind)
        ADDR_ID: rdata = ID_VALUE;
        ADDR_CONTROL: rdata = bank.control(word, 0, '0, '0);
        ADDR_CMD: rdata = '0;
        ADDR_STATUS: rdata = status_value();
        ADDR_ERROR: begin
          for (int index = 0; index < 4; index++) begin
            bit certain;
            bit possible;
            error_bit[index].read(cycle, certain, possible);
            rdata[index] = certain;
            free[index]  = possible && !certain;
          end
          bank.error_bits = rdata;
        end
        ADDR_COUNTER: rdata = 32'(counter_of(word).read(cycle));
        ADDR_QUALITY: rdata = quality_value(word);
        ADDR_SHADOW: begin
          rdata = bhr_bank_model::field_image(
              bank.fields[bank.shadow_view(pattern)][pattern][field], field);
        end
        ADDR_ACTIVE: begin
          rdata = bhr_bank_model::field_image(
              bank.fields[bank.active_copy(pattern)][pattern][field], field);
        end
        ADDR_ENTRY_STATE: begin
          rdata = bank.entry_state(pattern);
        end
        default: slverr = 1;
      endcase
    endfunction

    function bhr_counter counter_of(int word);
      if (word >= UPDATE_COUNT_BASE && word < SKIP_COUNT_BASE) begin
        return updates[(word-UPDATE_COUNT_BASE)/4];
      end
      if (word >= SKIP_COUNT_BASE) return skips[(word-SKIP_COUNT_BASE)/4];
      case (word)
        REG_FRAMING_COUNT: return framing;
        REG_DROPPED_COUNT: return dropped;
        REG_FW_TOOK_COUNT: return fw_took;
        REG_DIVERGE_COUNT: return diverge;
        REG_OWNER_SKIP_COUNT: return owner_skip;
        REG_HOLD_SKIP_COUNT: return hold_skip;
        REG_DISCARD_COUNT: return discard;
        REG_ERASED_COUNT: return erased;
        REG_CLIP_COUNT: return clipped;
        default: return sectors;
      endcase
    endfunction

    function logic [31:0] status_value();
      logic [31:0] value = '0;
      bit busy = in_flight(cycle);
      foreach (live[index]) begin
        if (live[index].start_cycle < cycle &&
            (live[index].last_out_cycle < 0 || live[index].end_cycle() >= cycle)) begin
          busy = 1;
        end
      end
      value[0]   = in_pass(cycle);
      value[3:1] = 3'(status_level());
      value[4]   = pass_ended && !in_pass(cycle);
      value[5]   = busy;
      return value;
    endfunction

    function logic [31:0] quality_value(int word);
      logic [31:0] value = '0;
      while (quality_due.size() > 0 && quality_due[0].visible_from <= cycle) begin
        quality_shown = quality_due.pop_front();
      end
      if (quality_shown == null) return value;
      case (word)
        REG_QUALITY: begin
          value[3:0]   = 4'(quality_shown.tag);
          value[4]     = 1'b1;
          value[25:16] = 10'(quality_shown.mean);
        end
        REG_QUALITY_LOW: value = 32'(quality_shown.low);
        default: value = 32'(quality_shown.bits);
      endcase
      return value;
    endfunction

    // APB transfer completing in this cycle: reads now, writes at the end of the cycle
    function void apb_complete(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                               output logic [31:0] rdata, output logic [31:0] free,
                               output bit slverr);
      int pattern;
      int field;
      addr_class_e kind = bhr_bank_model::classify(addr, pattern, field);
      read_register(addr, rdata, free, slverr);
      if (write) begin
        rdata = '0;
        free = '0;
        slverr = !(kind == ADDR_CONTROL || kind == ADDR_CMD || kind == ADDR_ERROR ||
                   kind == ADDR_SHADOW);
        if (!slverr) begin
          write_due  = 1;
          write_addr = addr;
          write_data = wdata;
          write_strb = strb;
        end
      end

      // A bank access waits for the pass and for every update in flight
      if (bhr_bank_model::is_bank_access(addr, write)) begin
        if (!bank_pending) begin
          mismatch($sformatf(
                   "bank window access %04h completed in cycle %0d %s",
                   addr,
                   cycle,
                   in_pass(
                       cycle
                   ) ? "during an initialization pass" :
                       "without a pending cycle after its selection"
                   ));
        end else begin
          if (cycle - bank_pending_from > BANK_WAIT_MAX) begin
            mismatch($sformatf(
                     "bank window access %04h waited %0d cycles, limit %0d",
                     addr,
                     cycle - bank_pending_from,
                     BANK_WAIT_MAX
                     ));
          end
          if (in_flight(cycle)) begin
            mismatch($sformatf("bank window access %04h completed with an update in flight", addr));
          end
        end
        if (observer != null) observer.bank_access(bank_flight_seen, write);
        bank_open  = 0;
        bank_armed = 0;
      end
    endfunction

    // Issue check of an output transfer's candidate
    function void issue_check(bhr_model_check check);
      bhr_model_sector sector = check.sector;
      adapt_ctl_t ctl = sector.ctl;
      int chosen = -1;
      int pattern = 0;
      issue_outcome_e outcome;

      // Choose the first eligible bit of the beat
      for (int lane = 0; lane < 2 && chosen < 0; lane++) begin
        int k = 2 * check.beat + lane;
        if (eligible(sector, k)) chosen = k;
      end
      if (chosen < 0) return;
      for (int age = 0; age < 5; age++) begin
        bit value = sector.training ? sector.cand_known[chosen-age] :
            sector.expected.decision[chosen-age];
        pattern |= int'(value) << age;
      end

      // Take the first rule that holds
      if (in_pass(cycle) || bank_pending || head_ready()) begin
        outcome = ISSUE_HOLD_SKIP;
        hold_skip.add(cycle, 1);
      end else if (last_issue[pattern] >= cycle - ADAPT_WB_LAT) begin
        outcome = ISSUE_BUSY_SKIP;
        skips[pattern].add(cycle, 1);
      end else if (bank.dirty[pattern] &&
                   (bank.owner_fw[pattern] || bank.owner_tag[pattern] != sector.tag)) begin
        outcome = ISSUE_OWNER_SKIP;
        owner_skip.add(cycle, 1);
      end else begin
        bhr_model_update update = new();
        int source = bank.source_copy(pattern, 0, sector.tag);
        outcome = ISSUE_UPDATE;
        updates[pattern].add(cycle, 1);
        update.issue_cycle = cycle;
        update.pattern = pattern;
        update.tag = sector.tag;
        update.diverged = bhr_rls::update(
            bank.entry_of(
                source, pattern
            ),
            sector.cand_y[chosen],
            sector.cand_y[chosen-1],
            sector.cand_y[chosen-2],
            ctl.forget_k,
            ctl.p_limit,
            ctl.var_floor,
            ctl.var_ceil,
            ctl.delta,
            update.result
        );
        if (!update.diverged && (update.result.m0 != bhr_rls::sat(
                update.result.m0, 24
            ) || update.result.m1 != bhr_rls::sat(
                update.result.m1, 24
            ) || update.result.m2 != bhr_rls::sat(
                update.result.m2, 24
            ))) begin
          mismatch($sformatf("pattern %0d: an updated mean leaves its 24-bit field", pattern));
        end
        flight.push_back(update);
        last_issue[pattern] = cycle;
      end
      issue_totals[outcome]++;
      if (observer != null) observer.issue_outcome(outcome, pattern, sector.training);
    endfunction

    // Eligibility of bit k of a sector
    function bit eligible(bhr_model_sector sector, int k);
      adapt_ctl_t ctl = sector.ctl;
      int count = sector.cand_erased.size();
      if (k < 4 || k >= count) return 0;
      if (sector.training ? !ctl.train_en : !ctl.dd_en) return 0;
      if (!sector.training) begin
        for (int age = 0; age < 5; age++) begin
          if (sector.expected.app_magnitude[k-age] < ctl.threshold) return 0;
        end
      end
      for (int j = k - 4 - ctl.margin; j <= k + ctl.margin; j++) begin
        if (j >= 0 && j < count && sector.cand_erased[j]) return 0;
      end
      return 1;
    endfunction

    // Everything that acts at the end of the cycle
    function void end_cycle();
      int discards = 0;
      bit ready = head_ready();
      bit pass_ends = pass_active && cycle == pass_last;
      bit pass_now = in_pass(cycle);

      // Count the sector-owned dirty entries that the pass discards
      if (pass_ends) discards = bank.sector_dirty_count();

      // Issue checks of transfers two cycles back
      while (checks.size() > 0 && checks[0].cycle <= cycle) begin
        bhr_model_check check = checks.pop_front();
        if (check.cycle == cycle) issue_check(check);
      end

      // Apply the head status once nothing is in flight
      if (ready) begin
        bhr_model_status head = statuses[0];
        if (in_flight(cycle)) begin
          if (!head.waited_flight) begin
            head.waited_flight = 1;
            status_totals[STATUS_WAITED_FLIGHT]++;
            if (observer != null) observer.status_outcome(STATUS_WAITED_FLIGHT);
          end
        end else begin
          status_outcome_e outcome;
          void'(statuses.pop_front());
          if (bank.apply_status(head.tag, head.pass)) begin
            outcome = head.pass ? STATUS_PASSED : STATUS_FAILED;
          end else begin
            outcome = STATUS_DROPPED;
            dropped.add(cycle, 1);
          end
          status_totals[outcome]++;
          if (observer != null) observer.status_outcome(outcome);
        end
      end

      // Write-backs
      foreach (flight[index]) begin
        bhr_model_update update = flight[index];
        if (update.issue_cycle + ADAPT_WB_LAT != cycle) continue;
        bank.sector_write(update.pattern, update.tag, update.result);
        if (update.diverged) begin
          diverge.add(cycle, 1);
          error_bit[ERROR_DIVERGENCE].set(cycle);
        end
      end
      while (flight.size() > 0 && flight[0].issue_cycle + ADAPT_FLIGHT <= cycle) begin
        void'(flight.pop_front());
      end

      // APB write or command
      if (write_due) begin
        write_due = 0;
        apb_write_act();
      end

      // End of the pass
      if (pass_ends) begin
        discard.add(cycle, discards);
        bank.init_pass(pass_target, pass_var, pass_delta);
        pass_ended = 1;
        if (pass_last == cycle) pass_active = 0;
      end

      // A bank access becomes pending after its first selected cycle outside a pass. The pass
      // may have ended above, so its last cycle is judged from the start of the cycle.
      if (bank_open && !bank_armed && !pass_now) begin
        bank_armed = 1;
        bank_pending_from = cycle + 1;
        bank_flight_seen = in_flight(cycle + 1);
      end

      // Quality figures that reads see from the next cycle
      while (quality_due.size() > 0 && quality_due[0].visible_from <= cycle + 1) begin
        quality_shown = quality_due.pop_front();
      end

      // Sectors that have ended
      while (live.size() > 0 && live[0].last_out_cycle >= 0 && live[0].end_cycle() < cycle) begin
        void'(live.pop_front());
      end
    endfunction

    // APB write acting at the end of its cycle
    function void apb_write_act();
      int pattern;
      int field;
      addr_class_e kind = bhr_bank_model::classify(write_addr, pattern, field);
      int word = int'({write_addr[15:2], 2'b00});
      case (kind)
        ADDR_CONTROL: void'(bank.control(word, 1, write_data, write_strb));
        ADDR_ERROR: begin
          if (write_strb[0]) begin
            for (int index = 0; index < 4; index++) begin
              if (write_data[index]) error_bit[index].clear(cycle);
            end
          end
        end
        ADDR_CMD: begin
          if (write_strb[0]) command(write_data);
        end
        ADDR_SHADOW: begin
          if (bank.shadow_write(pattern, field, write_data, write_strb)) fw_took.add(cycle, 1);
        end
        default: ;
      endcase
    endfunction

    // Commands, in the listed order
    function void command(logic [31:0] bits);
      if (bits[CMD_INIT]) begin
        pass_active = 1;
        pass_first = cycle + 1;
        pass_last = cycle + INIT_DRAIN + INIT_RESET_CYCLES;
        pass_target = bank.pr_target;
        pass_var = bank.init_var;
        pass_delta = bank.init_delta;
      end
      bank.fw_command(bits);
      if (bits[CMD_CLEAR_STATS]) begin
        bit cleared = 0;
        bit kept = 0;
        foreach (all_counters[index]) begin
          if (all_counters[index].events_in(cycle - COUNT_LAT, cycle - COUNT_LAT) > 0) cleared = 1;
          if (all_counters[index].events_in(cycle - COUNT_LAT + 1, cycle) > 0) kept = 1;
          all_counters[index].clear(cycle);
        end
        if (observer != null) observer.clear_meeting(cleared, kept);
      end
    endfunction

  endclass

endpackage
