// Equalizer transaction model

package bhr_jeq_model_pkg;

  // Constants of the specification, kept apart from the design's package
  localparam int DELAY_TRK = 24;
  localparam int DELAY_ACQ = 14;
  localparam int DELAY_LMS = 20;
  localparam int ZPS_FIRST = 4;
  localparam int ZPS_GROUPS = 4;
  localparam int ZPS_APPLY = 28;
  localparam int ACQ_MIN = 28;
  localparam int FIR_TAPS = 10;
  localparam int NUM_TAPS = 20;
  localparam int MAIN_TAP_RESET = 4;
  localparam int TAP_ONE = 262144;
  localparam longint FREQ_MAX = 64'd4194304;
  localparam longint ADVANCE_MIN = 64'd262144;
  localparam longint ADVANCE_MAX = 64'd327680;
  localparam int METRIC_MOD = 4096;
  localparam int COST_MAX = 255;
  localparam int SYNC_MIN = 8;
  localparam int SYNC_MAX = 32;
  localparam int DATA_LEN_MAX = 40960;
  localparam longint SSE_MAX = 64'hFFFF_FFFF;
  localparam int CORDIC_STEPS = 10;
  localparam int CordicAngle[CORDIC_STEPS] = '{2048, 1209, 639, 324, 163, 81, 41, 20, 10, 5};

  // Sector configuration as captured at the first beat
  typedef struct {
    int tag;
    bit freeze;
    int g0;
    int g1;
    int g2;
    longint ratio;
    bit ratio_written;
    int r1_delay;
    int r2_delay;
    int r2_frac;
    int kp_acq;
    int ki_acq;
    int kp_trk;
    int ki_trk;
    int acq_groups;
    int mu;
    int main_tap;
    bit [31:0] sync_pattern;
    int sync_len;
    int sync_tol;
    int sync_window;
    int data_len;
    bit tap_load_valid[NUM_TAPS];
    int tap_load[NUM_TAPS];
  } model_cfg_t;

  // Saturation and shifts on exact integers
  function automatic longint sat(longint value, int width);
    longint hi = (64'sd1 <<< (width - 1)) - 1;
    longint lo = -(64'sd1 <<< (width - 1));
    return value > hi ? hi : (value < lo ? lo : value);
  endfunction

  function automatic longint asr(longint value, int shift);
    return value >>> shift;
  endfunction

  function automatic longint clamp(longint value, longint lo, longint hi);
    return value < lo ? lo : (value > hi ? hi : value);
  endfunction

  function automatic int coef(int phase, int tap);
    return int'(bhr_jeq_interp_pkg::COEF[phase][tap]);
  endfunction

  // Everything a sector gives at the ports and registers
  class jeq_sector_result;
    int tag;
    int groups;
    int data[$];
    int data_group[$];
    bit sync_miss;
    bit truncated;
    bit found;
    int sync_pos;
    longint sse;
    longint final_freq;
    int final_phase;
    bit clamp;
    bit carried_in;
    longint start_freq;

    // Per group: base position, and the last raw sample its taps need
    longint base[$];
    int last_raw[$];
    int coasting[$];

    // Taps after the sector, in register format
    int taps_after[NUM_TAPS];

    function int data_count();
      return data.size();
    endfunction
  endclass

  // Sector processing with the state kept between sectors
  class jeq_model;
    bit carry_valid;
    longint carry_freq;
    int taps[NUM_TAPS];

    function new();
      reset();
    endfunction

    function void reset();
      carry_valid = 0;
      carry_freq  = 0;
      foreach (taps[i]) taps[i] = 0;
      taps[MAIN_TAP_RESET] = TAP_ONE;
    endfunction

    // Ideal value of a symbol from its bit and the two before it
    static function int ideal(const ref model_cfg_t cfg, input int b0, input int b1, input int b2);
      return cfg.g0 * (2 * b0 - 1) + cfg.g1 * (2 * b1 - 1) + cfg.g2 * (2 * b2 - 1);
    endfunction

    // Fold a vector into the first quadrant and take its angle
    static function longint cordic(longint vx, longint vy);
      longint x, y, z, nx, ny;
      if (vx > 0 && vy >= 0) begin
        x = vx;
        y = vy;
      end else if (vx <= 0 && vy > 0) begin
        x = vy;
        y = -vx;
      end else if (vx < 0 && vy <= 0) begin
        x = -vx;
        y = -vy;
      end else if (vx >= 0 && vy < 0) begin
        x = -vy;
        y = vx;
      end else begin
        x = 0;
        y = 0;
      end
      z = 0;
      for (int i = 0; i < CORDIC_STEPS; i++) begin
        if (y > 0) begin
          nx = x + (y >>> i);
          ny = y - (x >>> i);
          z  = z + CordicAngle[i];
        end else begin
          nx = x - (y >>> i);
          ny = y + (x >>> i);
          z  = z - CordicAngle[i];
        end
        x = nx;
        y = ny;
      end
      return z;
    endfunction

    // Run one sector whose raw samples are r1 and r2
    function jeq_sector_result run_sector(model_cfg_t cfg, const ref int r1[$],
                                          const ref int r2[$]);
      jeq_sector_result res = new();
      int count = r1.size();
      int acq = cfg.acq_groups > ACQ_MIN ? cfg.acq_groups : ACQ_MIN;
      int sync_len = int'(clamp(cfg.sync_len, SYNC_MIN, SYNC_MAX));
      int window = cfg.sync_window > 1 ? cfg.sync_window : 1;
      int data_len = int'(clamp(cfg.data_len, 1, DATA_LEN_MAX));
      int range_first = 4 * acq + sync_len - 1;
      int range_last = 4 * acq + sync_len + window - 2;
      longint freq;
      longint t = 0;
      longint zps_jump = 0;

      // Per symbol and per group arrays
      longint u1[$], u2[$], y[$], o[$];
      longint dec_ideal[$];
      int bits[$];
      bit decided[$];
      longint err_acq[int];
      longint err_trk[int];
      longint update[int][NUM_TAPS];
      int w[NUM_TAPS];
      int coefs[NUM_TAPS];

      // Viterbi state
      int metric[4];
      int surv[4];

      // Sync search and data
      bit found = 0;
      bit window_done = 0;
      int sync_pos = 0;
      int mark_group = -1;
      longint sse = 0;
      bit clamp_hit = 0;
      int groups;

      res.tag = cfg.tag;

      // Initial taps and frequency
      foreach (taps[i]) if (cfg.tap_load_valid[i]) taps[i] = cfg.tap_load[i];
      foreach (w[i]) w[i] = taps[i];
      res.carried_in = carry_valid && !cfg.ratio_written;
      freq = res.carried_in ? carry_freq : (cfg.ratio > FREQ_MAX ? FREQ_MAX : cfg.ratio);
      res.start_freq = freq;

      for (int s = 0; s < 4; s++) begin
        metric[s] = 0;
        surv[s]   = ((s & 1) << 1) | ((s >> 1) & 1);
      end

      groups = 0;
      forever begin
        int m = groups;
        longint err = 0;
        bit have_err = 0;
        int kp = 0, ki = 0;
        longint prop = 0;
        longint period, adv_raw, adv;
        longint x[4];
        bit placeable = 1;
        int last_raw = 0;

        // Choose the error applied at this group
        if (m - DELAY_ACQ >= ZPS_APPLY && m - DELAY_ACQ < acq) begin
          err = err_acq[m-DELAY_ACQ];
          kp = cfg.kp_acq;
          ki = cfg.ki_acq;
          have_err = 1;
        end else if (m - DELAY_TRK >= acq && err_trk.exists(m - DELAY_TRK)) begin
          err = err_trk[m-DELAY_TRK];
          kp = cfg.kp_trk;
          ki = cfg.ki_trk;
          have_err = 1;
        end

        // Loop filter, with the frequency held for a group that cannot be placed
        begin
          longint freq_next = freq;
          bit clamp_next = 0;
          if (have_err) begin
            longint raw = freq - (err >>> ki);
            if (raw < 0 || raw > FREQ_MAX) clamp_next = 1;
            freq_next = clamp(raw, 0, FREQ_MAX);
            prop = err >>> kp;
          end
          period = 65536 + (freq_next >> 8);
          for (int k = 0; k < 4; k++) x[k] = t + (k + 1) * period;

          // Placement needs the last tap of lane 3 on both readers
          for (int r = 0; r < 2; r++) begin
            longint xr = x[3] + (r == 1 ? longint'(cfg.r2_frac) * 1024 : 0);
            longint need = (xr >>> 16) + 4;
            if (need >= count) placeable = 0;
            if (need > last_raw) last_raw = int'(need);
          end
          if (!placeable) break;
          freq = freq_next;
          if (clamp_next) clamp_hit = 1;
        end

        // Taps of this group: updates of groups up to m - D_lms
        if (update.exists(m - DELAY_LMS)) begin
          for (int i = 0; i < NUM_TAPS; i++)
          w[i] = int'(sat(longint'(w[i]) - update[m-DELAY_LMS][i], 20));
        end
        foreach (w[i]) coefs[i] = int'(sat((longint'(w[i]) + 512) >>> 10, 10));

        // Interpolate both readers
        for (int k = 0; k < 4; k++) begin
          for (int r = 0; r < 2; r++) begin
            longint xr = x[k] + (r == 1 ? longint'(cfg.r2_frac) * 1024 : 0);
            longint n = xr >>> 16;
            int phase = int'((xr >> 10) & 63);
            int delay = r == 1 ? cfg.r2_delay : cfg.r1_delay;
            longint sum = 0;
            for (int i = 0; i < 8; i++) begin
              longint index = n - 3 + i - delay;
              longint sample = 0;
              if (index >= 0 && index < count) sample = r == 1 ? r2[index] : r1[index];
              sum += coef(phase, i) * sample;
            end
            if (r == 1) u2.push_back((sum + 32) >>> 6);
            else u1.push_back((sum + 32) >>> 6);
          end
        end

        // Joint FIR
        for (int k = 0; k < 4; k++) begin
          int sym = 4 * m + k;
          longint sum = 0;
          longint yk;
          for (int j = 0; j < FIR_TAPS; j++) begin
            if (sym - j >= 0) begin
              sum += longint'(coefs[j]) * u1[sym-j];
              sum += longint'(coefs[FIR_TAPS+j]) * u2[sym-j];
            end
          end
          yk = sat((sum + 32) >>> 6, 16);
          y.push_back(yk);
          o.push_back(sat((yk + 8) >>> 4, 8));
          bits.push_back(0);
          dec_ideal.push_back(0);
          decided.push_back(0);
        end

        // Advance, with the zero-phase jump before group G_zps
        adv_raw = 4 * period - prop;
        adv = clamp(adv_raw, ADVANCE_MIN, ADVANCE_MAX);
        if (adv_raw != adv) clamp_hit = 1;
        if (m == ZPS_APPLY - 1) begin
          longint vx = 0, vy = 0, zm, zt, phi;
          for (int g = ZPS_FIRST; g < ZPS_FIRST + ZPS_GROUPS; g++) begin
            vx += (y[4*g] >>> 2) - (y[4*g+2] >>> 2);
            vy += (y[4*g+1] >>> 2) - (y[4*g+3] >>> 2);
          end
          zm = cordic(vx, vy);
          zt = cordic(cfg.g0 + cfg.g1 - cfg.g2, -cfg.g0 + cfg.g1 + cfg.g2);
          phi = ((zm - zt + 32) >>> 6) & 63;
          zps_jump = (phi * period) >> 6;
          adv = adv + zps_jump;
        end
        res.base.push_back(t);
        res.last_raw.push_back(last_raw);
        res.coasting.push_back(!have_err);
        t = t + adv;

        // Acquisition phase error
        if (m >= ZPS_APPLY && m < acq) begin
          longint e = 0;
          for (int k = 0; k < 4; k++) begin
            int sym = 4 * m + k;
            longint dcur = preamble_ideal(cfg, y[sym-1] >= 0, y[sym] >= 0);
            longint dprev = preamble_ideal(cfg, y[sym-2] >= 0, y[sym-1] >= 0);
            e += (y[sym-1] >>> 2) * dcur - (y[sym] >>> 2) * dprev;
          end
          err_acq[m] = e;
        end

        // Viterbi step
        viterbi_group(cfg, y, m, metric, surv);

        // Decisions of group m - 4
        if (m >= 4) begin
          int g = m - 4;
          for (int j = 0; j < 4; j++) bits[4*g+j] = (surv[0] >> (19 - j)) & 1;
          begin
            int bm1 = (surv[0] >> 20) & 1;
            int bm2 = (surv[0] >> 21) & 1;
            dec_ideal[4*g]   = ideal(cfg, bits[4*g], bm1, bm2);
            dec_ideal[4*g+1] = ideal(cfg, bits[4*g+1], bits[4*g], bm1);
            dec_ideal[4*g+2] = ideal(cfg, bits[4*g+2], bits[4*g+1], bits[4*g]);
            dec_ideal[4*g+3] = ideal(cfg, bits[4*g+3], bits[4*g+2], bits[4*g+1]);
          end
          for (int j = 0; j < 4; j++) decided[4*g+j] = 1;

          // Tracking phase error
          if (g >= acq) begin
            longint e = 0;
            for (int k = 0; k < 4; k++) begin
              int sym = 4 * g + k;
              e += (y[sym-1] >>> 2) * dec_ideal[sym] - (y[sym] >>> 2) * dec_ideal[sym-1];
            end
            err_trk[g] = e;
          end

          // Sync search, data range, errors and the LMS update
          begin
            bit data_lane[4];
            longint lane_err[4];
            bit any_data = 0;
            for (int j = 0; j < 4; j++) begin
              int sym = 4 * g + j;
              if (!found && !window_done && sym >= range_first && sym <= range_last) begin
                int diff = 0;
                for (int i = 0; i < sync_len; i++) begin
                  if (bits[sym-sync_len+1+i] != cfg.sync_pattern[sync_len-1-i]) diff++;
                end
                if (diff <= cfg.sync_tol) begin
                  found = 1;
                  sync_pos = sym;
                  mark_group = g;
                end else if (sym == range_last) begin
                  window_done = 1;
                end
              end
              data_lane[j] = found && sym > sync_pos && sym <= sync_pos + data_len;
              lane_err[j]  = sat(y[sym] - 16 * dec_ideal[sym], 12);
              if (data_lane[j]) begin
                any_data = 1;
                sse += lane_err[j] * lane_err[j];
                if (sse > SSE_MAX) sse = SSE_MAX;
              end
            end
            if (any_data) begin
              for (int r = 0; r < 2; r++) begin
                for (int tap = 0; tap < FIR_TAPS; tap++) begin
                  int index = r * FIR_TAPS + tap;
                  longint grad = 0;
                  longint step;
                  for (int j = 0; j < 4; j++) begin
                    int sym = 4 * g + j;
                    if (data_lane[j] && sym - tap >= 0) begin
                      grad += lane_err[j] * (r == 1 ? u2[sym-tap] : u1[sym-tap]);
                    end
                  end
                  step = cfg.mu == 0 ? grad : (grad + (64'sd1 <<< (cfg.mu - 1))) >>> cfg.mu;
                  if (cfg.freeze || (r == 0 && tap == cfg.main_tap)) step = 0;
                  update[g][index] = step;
                end
              end
            end
          end
        end
        groups++;
      end

      // Close the sector
      res.groups = groups;
      begin
        int last_decided = 4 * (groups - 4) - 1;
        if (found) begin
          for (int sym = sync_pos + 1; sym <= sync_pos + data_len && sym < 4 * groups; sym++) begin
            res.data.push_back(int'(o[sym]));
            res.data_group.push_back(sym / 4);
          end
          res.truncated = (sync_pos + data_len) > (4 * groups - 1);
          res.sync_miss = 0;
        end else if (range_last <= last_decided) begin
          res.sync_miss = 1;
          res.truncated = 0;
        end else begin
          res.sync_miss = 0;
          res.truncated = 1;
        end
      end
      res.found = found;
      res.sync_pos = found ? sync_pos : 0;
      res.sse = sse;
      res.clamp = clamp_hit;
      res.final_freq = groups > 0 ? freq : 0;
      res.final_phase = groups > 0 ? int'(res.base[groups-1] & 16'hFFFF) : 0;

      // State for the next sector
      carry_valid = found && (mark_group + DELAY_TRK <= groups - 1) && !clamp_hit;
      carry_freq = freq;
      foreach (w[i]) taps[i] = w[i];
      foreach (w[i]) res.taps_after[i] = w[i];
      return res;
    endfunction

    // Preamble table entry for the signs of the previous and current outputs
    static function longint preamble_ideal(const ref model_cfg_t cfg, input bit prev_pos,
                                           input bit cur_pos);
      if (prev_pos && cur_pos) return -cfg.g0 + cfg.g1 + cfg.g2;
      if (prev_pos && !cur_pos) return -cfg.g0 - cfg.g1 + cfg.g2;
      if (!prev_pos && !cur_pos) return cfg.g0 - cfg.g1 - cfg.g2;
      return cfg.g0 + cfg.g1 - cfg.g2;
    endfunction

    // One four-step ACS over the group's symbols
    static function void viterbi_group(const ref model_cfg_t cfg, const ref longint y[$],
                                       input int m, ref int metric[4], ref int surv[4]);
      int branch[4][4];
      int path[4][4];
      int new_metric[4];
      int new_surv[4];
      for (int p = 0; p < 4; p++) begin
        for (int s = 0; s < 4; s++) begin
          int bm1 = (p >> 1) & 1;
          int bm2 = p & 1;
          int b3 = (s >> 1) & 1;
          int b2 = s & 1;
          branch[p][s] = -1;
          for (int i = 0; i < 4; i++) begin
            int b0 = i & 1;
            int b1 = (i >> 1) & 1;
            int total = cost(
                cfg, y[4*m], b0, bm1, bm2
            ) + cost(
                cfg, y[4*m+1], b1, b0, bm1
            ) + cost(
                cfg, y[4*m+2], b2, b1, b0
            ) + cost(
                cfg, y[4*m+3], b3, b2, b1
            );
            if (branch[p][s] < 0 || total < branch[p][s]) begin
              branch[p][s] = total;
              path[p][s]   = i;
            end
          end
        end
      end
      for (int s = 0; s < 4; s++) begin
        int cand[4];
        int winner = -1;
        for (int p = 0; p < 4; p++) cand[p] = (metric[p] + branch[p][s]) % METRIC_MOD;
        for (int p = 0; p < 4 && winner < 0; p++) begin
          bit all = 1;
          for (int q = 0; q < 4; q++) begin
            if (q != p && !beats(cand, p, q)) all = 0;
          end
          if (all) winner = p;
        end
        if (winner < 0) $fatal(1, "model: no ACS winner, the metric bound was exceeded");
        new_metric[s] = cand[winner];
        begin
          int i = path[winner][s];
          int b0 = i & 1;
          int b1 = (i >> 1) & 1;
          int b2 = s & 1;
          int b3 = (s >> 1) & 1;
          new_surv[s] = ((surv[winner] & 32'h3FFFF) << 4) | (b0 << 3) | (b1 << 2) | (b2 << 1) | b3;
        end
      end
      metric = new_metric;
      surv   = new_surv;
    endfunction

    // Candidate p beats q on modulo metrics, the lower index winning a tie
    static function bit beats(const ref int cand[4], input int p, input int q);
      int diff;
      if (p < q) begin
        diff = (cand[p] - cand[q] + METRIC_MOD) % METRIC_MOD;
        return diff == 0 || diff >= METRIC_MOD / 2;
      end
      diff = (cand[q] - cand[p] + METRIC_MOD) % METRIC_MOD;
      return !(diff == 0 || diff >= METRIC_MOD / 2);
    endfunction

    static function int cost(const ref model_cfg_t cfg, input longint yk, input int b0,
                             input int b1, input int b2);
      longint diff = yk - 16 * ideal(cfg, b0, b1, b2);
      longint mag = diff < 0 ? -diff : diff;
      mag = mag >> 2;
      return mag > COST_MAX ? COST_MAX : int'(mag);
    endfunction
  endclass

endpackage
