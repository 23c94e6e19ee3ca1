// Transaction model

package bhr_model_pkg;

  // Constants of the specification, kept apart from the design's package
  localparam int NPAT = 32;
  localparam int NSTATE = 16;
  localparam int WIN_BITS = 64;
  localparam int COST_D = 7;
  localparam int COST_CAP = 2047;
  localparam int APRI_CAP = 2048;
  localparam int METRIC_W = 15;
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

  // Address classes, as the covergroups and the checks see them
  typedef enum int {
    ADDR_ID,
    ADDR_CONTROL,
    ADDR_CMD,
    ADDR_STATUS,
    ADDR_ERROR,
    ADDR_COUNTER,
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
      coef.lterm = clamp(log_sum >>> 4, 0, 1023);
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

    // Channel cost of one pattern, before erasure and a-priori terms
    static function int channel_cost(det_coef_t coef, int y0, int y1, int y2, bit context1,
                                     bit context2);
      longint n0 = 4 * y0 - coef.m0;
      longint n1 = context1 ? longint'(4 * y1 - coef.m1) : 0;
      longint n2 = context2 ? longint'(4 * y2 - coef.m2) : 0;
      longint prediction = longint'(coef.t1) * n1 + longint'(coef.t2) * n2;
      longint error = 8 * n0 - ((prediction + 64) >>> 7);
      longint magnitude = (error < 0) ? -error : error;
      longint square;
      longint cost;
      if (magnitude > ERROR_MAX) magnitude = ERROR_MAX;
      square = magnitude * magnitude;
      cost   = ((square * coef.rm) >> coef.rs) + coef.lterm;
      if (cost > COST_CAP) cost = COST_CAP;
      return int'(cost);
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
  class bhr_bank_model;

    // Registers
    logic [31:0] ctrl;
    logic [31:0] llr_scale;
    logic [31:0] pr_target;
    logic [31:0] init_var;
    logic [31:0] init_delta;
    logic [31:0] error_bits;
    longint unsigned framing_count;
    longint unsigned dropped_count;
    longint unsigned fw_took_count;

    // Bank: two copies of every entry
    longint unsigned fields[2][NPAT][NUM_FIELDS];
    det_coef_t coef[2][NPAT];
    bit select[NPAT];
    bit dirty[NPAT];
    bit owner_fw[NPAT];
    int owner_tag[NPAT];

    // Statuses accepted and not yet applied
    int status_tags[$];
    bit status_pass[$];

    // Events that the quiet-point checks need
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
      error_bits = '0;
      framing_count = 0;
      dropped_count = 0;
      fw_took_count = 0;
      status_tags = {};
      status_pass = {};
      init_count = 0;
      init_pass();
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

    // Load both copies from the programmed target
    function void init_pass();
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        for (int copy = 0; copy < 2; copy++) begin
          for (int mean = 0; mean < 3; mean++) begin
            longint level = 0;
            for (int tap = 0; tap < 3; tap++) begin
              level += longint'(target_tap(tap)) * symbol(pattern, mean + tap);
            end
            fields[copy][pattern][FIELD_M0+mean] = longint'(level * 16384) & 'hFF_FFFF;
          end
          fields[copy][pattern][FIELD_T1]  = 0;
          fields[copy][pattern][FIELD_T2]  = 0;
          fields[copy][pattern][FIELD_VAR] = init_var[23:0];
          fields[copy][pattern][FIELD_P11] = init_delta;
          fields[copy][pattern][FIELD_P22] = init_delta;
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

    // Shadow window write: rebuild the whole entry from the copy the writer reads
    function void shadow_write(int pattern, int field, logic [31:0] wdata, logic [3:0] strb);
      int source = (dirty[pattern] && owner_fw[pattern]) ? shadow_copy(
          pattern
      ) : active_copy(
          pattern
      );
      int target = shadow_copy(pattern);
      logic [31:0] image = field_image(fields[source][pattern][field], field);
      for (int lane = 0; lane < 4; lane++) begin
        if (strb[lane]) image[8*lane+:8] = wdata[8*lane+:8];
      end
      if (dirty[pattern] && !owner_fw[pattern]) fw_took_count = saturate_count(fw_took_count + 1);
      for (int other = 0; other < NUM_FIELDS; other++) begin
        fields[target][pattern][other] = fields[source][pattern][other];
      end
      fields[target][pattern][field] = longint'(image) & ((longint'(1) <<< field_width(field)) - 1);
      convert(target, pattern);
      dirty[pattern] = 1;
      owner_fw[pattern] = 1;
      owner_tag[pattern] = 0;
    endfunction

    static function longint unsigned saturate_count(longint unsigned value);
      return (value > 32'hFFFF_FFFF) ? 32'hFFFF_FFFF : value;
    endfunction

    // Commands, in the listed order
    function void command(logic [31:0] bits);
      if (bits[CMD_INIT]) init_pass();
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

    // Decoder status: pass commits the tag's entries, fail drops them
    function void accept_status(int tag, bit pass);
      status_tags.push_back(tag);
      status_pass.push_back(pass);
    endfunction

    function void apply_status();
      int tag = status_tags.pop_front();
      bit pass = status_pass.pop_front();
      bit owned = 0;
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        if (dirty[pattern] && !owner_fw[pattern] && owner_tag[pattern] == tag) begin
          owned = 1;
          if (pass) select[pattern] = !select[pattern];
          dirty[pattern] = 0;
        end
      end
      if (!owned) dropped_count = saturate_count(dropped_count + 1);
    endfunction

    // Framing events of the ingress
    function void framing_event(logic [2:0] bits);
      error_bits[2:0] |= bits;
      framing_count = saturate_count(framing_count + 1);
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
      case (int'(word))
        REG_ID: return ADDR_ID;
        REG_CTRL, REG_LLR_SCALE, REG_PR_TARGET, REG_INIT_VAR, REG_INIT_DELTA: return ADDR_CONTROL;
        REG_CMD: return ADDR_CMD;
        REG_STATUS: return ADDR_STATUS;
        REG_ERROR: return ADDR_ERROR;
        REG_FRAMING_COUNT, REG_DROPPED_COUNT, REG_FW_TOOK_COUNT: return ADDR_COUNTER;
        default: return ADDR_UNMAPPED;
      endcase
    endfunction

    static function bit is_bank_window(addr_class_e kind);
      return kind == ADDR_SHADOW || kind == ADDR_ACTIVE;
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

    // One APB transfer as it completes, leaving STATUS to the caller
    function void apb(bit write, logic [15:0] address, logic [31:0] wdata, logic [3:0] strb,
                      output logic [31:0] rdata, output bit slverr);
      int pattern;
      int field;
      addr_class_e kind = classify(address, pattern, field);
      logic [15:0] word = {address[15:2], 2'b00};
      rdata  = '0;
      slverr = 0;
      case (kind)
        ADDR_ID: begin
          if (write) slverr = 1;
          else rdata = ID_VALUE;
        end
        ADDR_CONTROL: begin
          case (int'(word))
            REG_CTRL: begin
              if (write) ctrl = apply_strobe(ctrl, wdata, strb) & CTRL_MASK;
              else rdata = ctrl;
            end
            REG_LLR_SCALE: begin
              if (write) llr_scale = apply_strobe(llr_scale, wdata, strb) & LLR_SCALE_MASK;
              else rdata = llr_scale;
            end
            REG_PR_TARGET: begin
              if (write) pr_target = apply_strobe(pr_target, wdata, strb) & PR_TARGET_MASK;
              else rdata = pr_target;
            end
            REG_INIT_VAR: begin
              if (write) init_var = apply_strobe(init_var, wdata, strb) & INIT_VAR_MASK;
              else rdata = init_var;
            end
            default: begin
              if (write) init_delta = apply_strobe(init_delta, wdata, strb);
              else rdata = init_delta;
            end
          endcase
        end
        ADDR_CMD: begin
          if (write) command(apply_strobe('0, wdata, strb));
        end
        ADDR_STATUS: begin
          if (write) slverr = 1;
        end
        ADDR_ERROR: begin
          if (write) error_bits &= ~(apply_strobe('0, wdata, strb) & ERROR_MASK);
          else rdata = error_bits;
        end
        ADDR_COUNTER: begin
          if (write) slverr = 1;
          else if (int'(word) == REG_FRAMING_COUNT) rdata = 32'(framing_count);
          else if (int'(word) == REG_DROPPED_COUNT) rdata = 32'(dropped_count);
          else rdata = 32'(fw_took_count);
        end
        ADDR_SHADOW: begin
          if (write) shadow_write(pattern, field, wdata, strb);
          else rdata = field_image(fields[shadow_view(pattern)][pattern][field], field);
        end
        ADDR_ACTIVE: begin
          if (write) slverr = 1;
          else rdata = field_image(fields[active_copy(pattern)][pattern][field], field);
        end
        ADDR_ENTRY_STATE: begin
          if (write) slverr = 1;
          else rdata = entry_state(pattern);
        end
        default: slverr = 1;
      endcase
    endfunction

  endclass

endpackage
