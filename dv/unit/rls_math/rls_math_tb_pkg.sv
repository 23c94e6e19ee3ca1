// RLS arithmetic test

package rls_math_tb_pkg;

  import bhr_pkg::*;
  import unit_tb_pkg::unit_random;

  localparam int unsigned SideW = 10;
  localparam int Latency = ADAPT_WB_LAT - 1;

  localparam longint TapLimit = 64'sd1 << RLS_TAP_FRAC;
  localparam longint TapFieldMax = (64'sd1 << (RLS_TAP_W - 1)) - 1;
  localparam longint MeanFieldMax = (64'sd1 << (RLS_MEAN_W - 1)) - 1;
  localparam longint MeanFieldMin = -(64'sd1 << (RLS_MEAN_W - 1));
  localparam longint VarFieldMax = (64'sd1 << VAR_W) - 1;
  localparam longint PFieldMax = (64'sd1 << RLS_P_W) - 1;
  localparam longint Int32Max = (64'sd1 << 31) - 1;
  localparam longint Int32Min = -(64'sd1 << 31);
  localparam int SampleMin = -(1 << (SAMPLE_W - 1));
  localparam int SampleMax = (1 << (SAMPLE_W - 1)) - 1;
  localparam longint RealisticP = 64'sd1 << 25;
  localparam longint RealisticVar = 130 * 256;
  localparam longint GainWrapNear = 64'sd1 << 22;

  // Corners an update can reach
  typedef enum int {
    CORNER_KEPT,
    CORNER_QUAD_NEGATIVE,
    CORNER_TAP1_ALONE,
    CORNER_TAP2_ALONE,
    CORNER_P11_NEGATIVE_ALONE,
    CORNER_P11_LIMIT_ALONE,
    CORNER_P22_NEGATIVE_ALONE,
    CORNER_P22_LIMIT_ALONE,
    CORNER_P12_RANGE_ALONE,
    CORNER_VAR_FLOOR_ALONE,
    CORNER_VAR_CEIL_ALONE,
    CORNER_PI1_SATURATED,
    CORNER_PI2_SATURATED,
    CORNER_GAIN1_SATURATED,
    CORNER_GAIN2_SATURATED,
    CORNER_GAIN_WRAP,
    CORNER_MSB_LOW,
    CORNER_MSB_HIGH,
    CORNER_SAMPLE_RAIL,
    CORNER_P_MAX,
    CORNER_P12_NEGATIVE,
    CORNER_TAP_NEAR_ONE,
    CORNER_TIE_REGRESSOR,
    CORNER_TIE_ERROR,
    CORNER_TIE_P,
    CORNER_BELOW_TIE_P,
    CORNER_TAP_AT_LIMIT,
    CORNER_P_AT_LIMIT,
    CORNER_P12_AT_RANGE,
    CORNER_VAR_AT_FLOOR,
    CORNER_VAR_AT_CEIL,
    CORNER_K6,
    CORNER_K7,
    CORNER_K8,
    CORNER_K9,
    CORNER_K10,
    CORNER_K11,
    CORNER_K12,
    CORNER_COUNT
  } rls_corner_e;

  // Causes of divergence, as the reference finds them
  typedef enum int {
    CAUSE_QUAD,
    CAUSE_TAP1,
    CAUSE_TAP2,
    CAUSE_P11_NEGATIVE,
    CAUSE_P11_LIMIT,
    CAUSE_P22_NEGATIVE,
    CAUSE_P22_LIMIT,
    CAUSE_P12_RANGE,
    CAUSE_VAR_FLOOR,
    CAUSE_VAR_CEIL,
    CAUSE_COUNT
  } rls_cause_e;

  // One update as presented to the unit
  typedef struct {
    bhr_rls_state_t state;
    int y[3];
    int k;
    bhr_rls_cfg_t cfg;
    logic [SideW-1:0] side;
  } rls_input_t;

  // Expected outputs of one update, with what the reference saw on the way
  typedef struct {
    int cycle;
    rls_input_t in;
    bhr_rls_state_t state;
    bit diverge;
    bit cause[CAUSE_COUNT];
    bit corner[CORNER_COUNT];
    longint s;
    int msb;
  } rls_expect_t;

  // Update arithmetic of the interface specification, section RLS arithmetic
  class rls_reference;

    static function longint sat(longint value, longint low, longint high);
      if (value < low) return low;
      if (value > high) return high;
      return value;
    endfunction

    // round(2^16 / (256 + 2i + 1)), rounded half up; no entry lies on a tie
    static function longint recip(int index);
      longint divisor = 257 + 2 * index;
      return (2 * 65536 + divisor) / (2 * divisor);
    endfunction

    static function int floor_log2(longint value);
      int result = -1;
      while (value > 0) begin
        value = value >> 1;
        result++;
      end
      return result;
    endfunction

    static function rls_expect_t update(rls_input_t in);
      rls_expect_t entry;
      longint t[1:2];
      longint m[3];
      longint v;
      longint a;
      longint b;
      longint c;
      longint n[3];
      longint x[3];
      longint e;
      longint pi1;
      longint pi2;
      longint s;
      longint k = in.k;
      longint half = 64'sd1 << (k - 1);
      bit round_p[2] = '{0, 0};

      entry.in = in;
      entry.cause = '{default: 0};
      entry.corner = '{default: 0};
      entry.msb = -1;
      t[1] = longint'(in.state.t1);
      t[2] = longint'(in.state.t2);
      m[0] = longint'(in.state.m0);
      m[1] = longint'(in.state.m1);
      m[2] = longint'(in.state.m2);
      v = longint'({40'b0, in.state.s2});
      a = longint'({32'b0, in.state.p11});
      b = longint'(in.state.p12);
      c = longint'({32'b0, in.state.p22});

      // Noise, regressor and prediction error
      for (int j = 0; j < 3; j++) begin
        n[j] = longint'(in.y[j]) * (64'sd1 << RLS_MEAN_FRAC) - m[j];
        x[j] = (n[j] + (64'sd1 << 9)) >>> 10;
        if ((n[j] & 1023) == 512) entry.corner[CORNER_TIE_REGRESSOR] = 1;
      end
      e = x[0] - ((t[1] * x[1] + t[2] * x[2] + (64'sd1 << 21)) >>> 22);
      entry.corner[CORNER_TIE_ERROR] = ((t[1] * x[1] + t[2] * x[2]) & ((64'sd1 << 22) - 1)) ==
          (64'sd1 << 21);

      // P x and the quadratic form
      pi1 = sat((a * x[1] + b * x[2] + (64'sd1 << 11)) >>> 12, Int32Min, Int32Max);
      pi2 = sat((b * x[1] + c * x[2] + (64'sd1 << 11)) >>> 12, Int32Min, Int32Max);
      s = x[1] * pi1 + x[2] * pi2;
      entry.s = s;
      entry.corner[CORNER_PI1_SATURATED] = pi1 == Int32Min || pi1 == Int32Max;
      entry.corner[CORNER_PI2_SATURATED] = pi2 == Int32Min || pi2 == Int32Max;

      if (s < 0) begin
        entry.cause[CAUSE_QUAD] = 1;
      end else begin
        longint d;
        longint r;
        longint h;
        longint g_raw[1:2];
        longint g[1:2];
        longint tap[1:2];
        longint p1[3];
        longint p[3];
        longint mean[3];
        longint variance;
        int msb;
        int index;

        // Denominator, reciprocal and gain
        d = (64'sd1 << 28) - (64'sd1 << (28 - k)) + (s >>> k);
        msb = floor_log2(d);
        index = int'((d >> (msb - 7)) & 127);
        r = recip(index);
        h = msb + k - 28;
        entry.msb = msb;
        g_raw[1] = (pi1 * r + (64'sd1 << (h - 1))) >>> h;
        g_raw[2] = (pi2 * r + (64'sd1 << (h - 1))) >>> h;
        g[1] = sat(g_raw[1], Int32Min, Int32Max);
        g[2] = sat(g_raw[2], Int32Min, Int32Max);
        entry.corner[CORNER_GAIN1_SATURATED] = g[1] == Int32Min || g[1] == Int32Max;
        entry.corner[CORNER_GAIN2_SATURATED] = g[2] == Int32Min || g[2] == Int32Max;

        // Mark a saturated gain when both gains lie within 2^22 of a multiple of 2^32, where gains
        // taken modulo 2^32 would barely move the taps and P
        entry.corner[CORNER_GAIN_WRAP] = (entry.corner[CORNER_GAIN1_SATURATED] ||
            entry.corner[CORNER_GAIN2_SATURATED]) && near_wrap(g_raw[1]) && near_wrap(g_raw[2]);

        // Taps
        for (int j = 1; j <= 2; j++) begin
          tap[j] = t[j] + ((g[j] * e + (64'sd1 << 13)) >>> 14);
        end

        // P
        for (int j = 0; j < 2; j++) begin
          longint offset = (64'sd1 << 23) - j;
          if (rounds_at(
                  g[1] * pi1, offset
              ) || rounds_at(
                  g[1] * pi2, offset
              ) || rounds_at(
                  g[2] * pi2, offset
              )) begin
            round_p[j] = 1;
          end
        end
        p1[0] = a - ((g[1] * pi1 + (64'sd1 << 23)) >>> 24);
        p1[1] = b - ((g[1] * pi2 + (64'sd1 << 23)) >>> 24);
        p1[2] = c - ((g[2] * pi2 + (64'sd1 << 23)) >>> 24);
        for (int j = 0; j < 3; j++) begin
          p[j] = p1[j] + ((p1[j] + half) >>> k);
        end

        // Means and variance
        for (int j = 0; j < 3; j++) begin
          mean[j] = sat(m[j] + ((n[j] + half) >>> k), MeanFieldMin, MeanFieldMax);
        end
        variance = v + ((e * e - v + half) >>> k);

        // Divergence
        for (int j = 1; j <= 2; j++) begin
          if (tap[j] == TapLimit || tap[j] == TapLimit - 1 || tap[j] == -TapLimit ||
              tap[j] == -TapLimit + 1) begin
            entry.corner[CORNER_TAP_AT_LIMIT] = 1;
          end
        end
        for (int j = 0; j < 3; j += 2) begin
          if (p[j] == longint'({32'b0, in.cfg.p_limit}) ||
              p[j] == longint'({32'b0, in.cfg.p_limit}) + 1) begin
            entry.corner[CORNER_P_AT_LIMIT] = 1;
          end
        end
        entry.corner[CORNER_P12_AT_RANGE] = p[1] == Int32Max || p[1] == Int32Max + 1 ||
            p[1] == Int32Min || p[1] == Int32Min - 1;
        entry.corner[CORNER_VAR_AT_FLOOR] = variance == longint'({40'b0, in.cfg.var_floor}) ||
            variance == longint'({40'b0, in.cfg.var_floor}) - 1;
        entry.corner[CORNER_VAR_AT_CEIL] = variance == longint'({40'b0, in.cfg.var_ceil}) ||
            variance == longint'({40'b0, in.cfg.var_ceil}) + 1;
        entry.cause[CAUSE_TAP1] = tap[1] >= TapLimit || tap[1] <= -TapLimit;
        entry.cause[CAUSE_TAP2] = tap[2] >= TapLimit || tap[2] <= -TapLimit;
        entry.cause[CAUSE_P11_NEGATIVE] = p[0] < 0;
        entry.cause[CAUSE_P11_LIMIT] = p[0] > longint'({32'b0, in.cfg.p_limit});
        entry.cause[CAUSE_P22_NEGATIVE] = p[2] < 0;
        entry.cause[CAUSE_P22_LIMIT] = p[2] > longint'({32'b0, in.cfg.p_limit});
        entry.cause[CAUSE_P12_RANGE] = p[1] < Int32Min || p[1] > Int32Max;
        entry.cause[CAUSE_VAR_FLOOR] = variance < longint'({40'b0, in.cfg.var_floor});
        entry.cause[CAUSE_VAR_CEIL] = variance > longint'({40'b0, in.cfg.var_ceil});

        entry.state.t1 = RLS_TAP_W'(tap[1]);
        entry.state.t2 = RLS_TAP_W'(tap[2]);
        entry.state.m0 = RLS_MEAN_W'(mean[0]);
        entry.state.m1 = RLS_MEAN_W'(mean[1]);
        entry.state.m2 = RLS_MEAN_W'(mean[2]);
        entry.state.s2 = VAR_W'(variance);
        entry.state.p11 = RLS_P_W'(p[0]);
        entry.state.p12 = RLS_P_W'(p[1]);
        entry.state.p22 = RLS_P_W'(p[2]);
      end

      entry.diverge = 0;
      foreach (entry.cause[cause]) entry.diverge |= entry.cause[cause];
      if (entry.diverge) begin
        entry.state = in.state;
        entry.state.p11 = in.cfg.delta;
        entry.state.p12 = '0;
        entry.state.p22 = in.cfg.delta;
      end

      // Corners of the inputs and of the result
      entry.corner[CORNER_KEPT] = !entry.diverge;
      entry.corner[CORNER_QUAD_NEGATIVE] = entry.cause[CAUSE_QUAD];
      entry.corner[CORNER_TAP1_ALONE] = alone(entry, CAUSE_TAP1);
      entry.corner[CORNER_TAP2_ALONE] = alone(entry, CAUSE_TAP2);
      entry.corner[CORNER_P11_NEGATIVE_ALONE] = alone(entry, CAUSE_P11_NEGATIVE);
      entry.corner[CORNER_P11_LIMIT_ALONE] = alone(entry, CAUSE_P11_LIMIT);
      entry.corner[CORNER_P22_NEGATIVE_ALONE] = alone(entry, CAUSE_P22_NEGATIVE);
      entry.corner[CORNER_P22_LIMIT_ALONE] = alone(entry, CAUSE_P22_LIMIT);
      entry.corner[CORNER_P12_RANGE_ALONE] = alone(entry, CAUSE_P12_RANGE);
      entry.corner[CORNER_VAR_FLOOR_ALONE] = alone(entry, CAUSE_VAR_FLOOR);
      entry.corner[CORNER_VAR_CEIL_ALONE] = alone(entry, CAUSE_VAR_CEIL);
      entry.corner[CORNER_TIE_P] = round_p[0] && !entry.diverge;
      entry.corner[CORNER_BELOW_TIE_P] = round_p[1] && !entry.diverge;
      entry.corner[CORNER_MSB_LOW] = entry.msb == RLS_S_FRAC - 1;
      entry.corner[CORNER_MSB_HIGH] = entry.msb >= 39;
      for (int j = 0; j < 3; j++) begin
        if (in.y[j] == SampleMin || in.y[j] == SampleMax) entry.corner[CORNER_SAMPLE_RAIL] = 1;
      end
      entry.corner[CORNER_P_MAX] = a == PFieldMax || c == PFieldMax;
      entry.corner[CORNER_P12_NEGATIVE] = b < 0;
      entry.corner[CORNER_TAP_NEAR_ONE] = t[1] > TapLimit - 4096 || t[1] < -TapLimit + 4096 ||
          t[2] > TapLimit - 4096 || t[2] < -TapLimit + 4096;
      entry.corner[CORNER_K6+in.k-FORGET_K_MIN] = 1;
      return entry;
    endfunction

    // A value within GainWrapNear of a multiple of 2^32
    static function bit near_wrap(longint value);
      longint low = longint'(int'(value));
      return low < GainWrapNear && low > -GainWrapNear;
    endfunction

    // A product whose rounding to 2^-24 meets a tie, or falls one short of it
    static function bit rounds_at(longint product, longint offset);
      return (product & ((64'sd1 << 24) - 1)) == offset;
    endfunction

    // The cause holds and no other does
    static function bit alone(rls_expect_t entry, rls_cause_e cause);
      if (!entry.cause[cause]) return 0;
      foreach (entry.cause[other]) begin
        if (other != cause && entry.cause[other]) return 0;
      end
      return 1;
    endfunction
  endclass

  covergroup rls_math_cg with function sample (
      int k, bit diverge, int cause, bit pi_saturated, bit gain_saturated, int msb
  );
    k_cp: coverpoint k {bins value[] = {[FORGET_K_MIN : FORGET_K_MAX]};}
    diverge_cp: coverpoint diverge;
    cause_cp: coverpoint cause {
      bins none = {-1};
      bins alone[] = {[CAUSE_QUAD : CAUSE_VAR_CEIL]};
      bins several = {CAUSE_COUNT};
    }
    pi_saturated_cp: coverpoint pi_saturated;
    gain_saturated_cp: coverpoint gain_saturated;
    msb_cp: coverpoint msb {
      bins unused = {-1}; bins lowest = {27}; bins middle = {[28 : 38]}; bins highest = {[39 : 40]};
    }
    k_diverge_cross: cross k_cp, diverge_cp;
  endgroup

  // Driver, checker and stimulus of one test
  class rls_math_test;
    localparam int ReportLimit = 20;
    localparam int StopLimit = 1000;
    localparam int ProgressInterval = 5000;
    localparam int GainWrapAttempts = 4000;

    virtual rls_math_if #(.SIDE_W(SideW)) bus;
    string name;
    int seed;
    int update_goal;
    unit_random rng;
    rls_math_cg coverage;

    int cycle;
    int sent;
    int checked;
    int diverged;
    int errors;
    int corner_hits[CORNER_COUNT];
    rls_expect_t pending[$];

    function new(virtual rls_math_if #(.SIDE_W(SideW)) bus_value, string name_value, int seed_value,
                 int updates);
      bus = bus_value;
      name = name_value;
      seed = seed_value;
      update_goal = updates;
      rng = new(longint'(seed));
      coverage = new();
      cycle = 0;
      sent = 0;
      checked = 0;
      diverged = 0;
      errors = 0;
      corner_hits = '{default: 0};
    endfunction

    function void report(string text);
      errors++;
      if (errors <= ReportLimit) $display("MISMATCH %s seed %0d: %s", name, seed, text);
      if (errors == StopLimit) begin
        $display("stopped at cycle %0d after %0d mismatches", cycle, errors);
        $display("TEST FAILED");
        $finish;
      end
    endfunction

    // Random draws of wide fields
    function longint bits(int width);
      return longint'(rng.next() >> (64 - width));
    endfunction

    function longint signed_bits(int width);
      longint value = bits(width);
      if (value >= (64'sd1 << (width - 1))) value -= 64'sd1 << width;
      return value;
    endfunction

    function longint around(longint center, longint spread);
      return center + longint'(rng.range(-32768, 32767)) * spread / 32768;
    endfunction

    // Gaussian noise of a given deviation, from a sum of twelve uniform draws
    function int noise(int deviation);
      longint total = 0;
      repeat (12) total += rng.range(0, 9999);
      return int'(((total - 59994) * deviation) / 10000);
    endfunction

    function int clip(int sample);
      if (sample < SampleMin) return SampleMin;
      if (sample > SampleMax) return SampleMax;
      return sample;
    endfunction

    // Level of the [16, 32, 16] target for the bits of a pattern at ages first to first + 2
    function int target_level(int pattern, int first);
      int gains[3] = '{16, 32, 16};
      int level = 0;
      for (int index = 0; index < 3; index++) begin
        level += pattern[first+index] ? gains[index] : -gains[index];
      end
      return level;
    endfunction

    function bhr_rls_cfg_t default_cfg();
      bhr_rls_cfg_t cfg;
      cfg.train_en = rng.range(0, 1);
      cfg.dd_en = rng.range(0, 1);
      cfg.forget_k = FORGET_K_W'(rng.range(0, 15));
      cfg.threshold = APPMAG_W'(rng.range(0, 63));
      cfg.margin = MARGIN_W'(rng.range(0, 63));
      cfg.p_limit = RLS_P_W'(longint'(Int32Max));
      cfg.var_floor = VAR_W'(256);
      cfg.var_ceil = VAR_W'(1 << 22);
      cfg.delta = RLS_P_W'(RealisticP);
      return cfg;
    endfunction

    // A state that a trained bank holds, and a candidate from the channel
    function rls_input_t realistic();
      rls_input_t in;
      int pattern = rng.range(0, 31);
      in.k = rng.range(FORGET_K_MIN, FORGET_K_MAX);
      in.cfg = default_cfg();
      in.side = SideW'(bits(SideW));
      in.state.t1 = RLS_TAP_W'(around(64'sd1 << 21, 64'sd1 << 19));
      in.state.t2 = RLS_TAP_W'(around(-(64'sd1 << 20), 64'sd1 << 19));
      in.state.m0 = RLS_MEAN_W'(target_level(pattern, 0) * 16384 + rng.range(-4096, 4096));
      in.state.m1 = RLS_MEAN_W'(target_level(pattern, 1) * 16384 + rng.range(-4096, 4096));
      in.state.m2 = RLS_MEAN_W'(target_level(pattern, 2) * 16384 + rng.range(-4096, 4096));
      in.state.s2 = VAR_W'(around(RealisticVar, 8000));
      in.state.p11 = RLS_P_W'(around(RealisticP, RealisticP / 2));
      in.state.p22 = RLS_P_W'(around(RealisticP, RealisticP / 2));
      in.state.p12 = RLS_P_W'(around(0, RealisticP / 8));
      for (int j = 0; j < 3; j++) in.y[j] = clip(target_level(pattern, j) + noise(11));
      return in;
    endfunction

    // Every field over its whole range
    function rls_input_t wild();
      rls_input_t in;
      in.k = rng.range(FORGET_K_MIN, FORGET_K_MAX);
      in.cfg = default_cfg();
      in.cfg.p_limit = RLS_P_W'(rng.chance(50) ? bits(RLS_P_W) : PFieldMax);
      in.cfg.var_floor = VAR_W'(rng.chance(50) ? bits(VAR_W) : 0);
      in.cfg.var_ceil = VAR_W'(rng.chance(50) ? bits(VAR_W) : VarFieldMax);
      in.cfg.delta = RLS_P_W'(bits(RLS_P_W));
      in.side = SideW'(bits(SideW));
      in.state.t1 =
          RLS_TAP_W'(rng.chance(50) ? signed_bits(RLS_TAP_W) : signed_bits(RLS_TAP_W - 2));
      in.state.t2 =
          RLS_TAP_W'(rng.chance(50) ? signed_bits(RLS_TAP_W) : signed_bits(RLS_TAP_W - 2));
      in.state.m0 = RLS_MEAN_W'(signed_bits(RLS_MEAN_W));
      in.state.m1 = RLS_MEAN_W'(signed_bits(RLS_MEAN_W));
      in.state.m2 = RLS_MEAN_W'(signed_bits(RLS_MEAN_W));
      in.state.s2 = VAR_W'(bits(VAR_W));
      in.state.p11 = RLS_P_W'(rng.chance(20) ? PFieldMax : bits(RLS_P_W));
      in.state.p22 = RLS_P_W'(rng.chance(20) ? PFieldMax : bits(RLS_P_W));
      in.state.p12 = RLS_P_W'(signed_bits(RLS_P_W));
      for (int j = 0; j < 3; j++) begin
        in.y[j] = rng.chance(20) ? rng.pick('{SampleMin, SampleMax}) :
            rng.range(SampleMin, SampleMax);
      end
      return in;
    endfunction

    // A regressor sample: the sample for a chosen x_j given the mean
    function void place_regressor(ref rls_input_t in, input int j, input int x);
      longint mean = (longint'(in.y[j]) * 16384) - longint'(x) * 1024 - rng.range(-400, 400);
      if (mean > MeanFieldMax) mean = MeanFieldMax;
      if (mean < MeanFieldMin) mean = MeanFieldMin;
      case (j)
        0: in.state.m0 = RLS_MEAN_W'(mean);
        1: in.state.m1 = RLS_MEAN_W'(mean);
        default: in.state.m2 = RLS_MEAN_W'(mean);
      endcase
    endfunction

    // Hold the inputs at legal values through reset
    function void idle_inputs();
      rls_input_t in = realistic();
      bus.valid_i = 1'b0;
      drive(in);
    endfunction

    function void drive(rls_input_t in);
      bus.state_i <= in.state;
      for (int j = 0; j < 3; j++) bus.samples_i[j] <= SAMPLE_W'(in.y[j]);
      bus.forget_k_i <= FORGET_K_W'(in.k);
      bus.cfg_i <= in.cfg;
      bus.side_i <= in.side;
    endfunction

    static function string state_text(bhr_rls_state_t state);
      return $sformatf(
          "t1=%0d t2=%0d m=%0d,%0d,%0d var=%0d p11=%0d p12=%0d p22=%0d",
          state.t1,
          state.t2,
          state.m0,
          state.m1,
          state.m2,
          state.s2,
          state.p11,
          state.p12,
          state.p22
      );
    endfunction

    // Compare the outputs of the cycle that just ended
    function void check_outputs();
      rls_expect_t entry;
      int cause = -1;
      bit expected_now = pending.size() > 0 && pending[0].cycle + Latency + 1 == cycle;
      if (bus.valid_o !== expected_now) begin
        report($sformatf("cycle %0d: valid_o is %b, expected %b", cycle, bus.valid_o, expected_now
               ));
      end
      if (!expected_now) return;
      entry = pending.pop_front();
      if (bus.state_o !== entry.state || bus.diverge_o !== entry.diverge ||
          bus.side_o !== entry.in.side) begin
        report($sformatf(
               "update of cycle %0d (k=%0d y=%0d,%0d,%0d, source %s): expected %s diverge %0d side %0h, seen %s diverge %0d side %0h",
               entry.cycle,
               entry.in.k,
               entry.in.y[0],
               entry.in.y[1],
               entry.in.y[2],
               state_text(
                   entry.in.state
               ),
               state_text(
                   entry.state
               ),
               entry.diverge,
               entry.in.side,
               state_text(
                   bus.state_o
               ),
               bus.diverge_o,
               bus.side_o
               ));
      end
      checked++;
      if (entry.diverge) diverged++;
      foreach (entry.corner[corner]) begin
        if (entry.corner[corner]) corner_hits[corner]++;
      end
      foreach (entry.cause[index]) begin
        if (entry.cause[index]) cause = (cause == -1) ? index : CAUSE_COUNT;
      end
      coverage.sample(entry.in.k, entry.diverge, cause,
                      entry.corner[CORNER_PI1_SATURATED] || entry.corner[CORNER_PI2_SATURATED],
                      entry.corner[CORNER_GAIN1_SATURATED] || entry.corner[CORNER_GAIN2_SATURATED],
                      entry.msb);
    endfunction

    // Run one cycle, with an update or with random inputs that the unit must ignore
    task step(bit valid, rls_input_t in);
      @(posedge bus.clk_i);
      check_outputs();
      if (!valid) in = wild();
      drive(in);
      bus.valid_i <= valid;
      if (valid) begin
        rls_expect_t entry = rls_reference::update(in);
        entry.cycle = cycle;
        pending.push_back(entry);
        sent++;
      end
      cycle++;
      if (cycle % ProgressInterval == 0) begin
        $display("cycle %0d: %0d updates sent, %0d checked, %0d diverged, %0d mismatches", cycle,
                 sent, checked, diverged, errors);
      end
    endtask

    task send(rls_input_t in);
      step(1, in);
    endtask

    task idle(int cycles);
      rls_input_t unused = wild();
      repeat (cycles) step(0, unused);
    endtask

    // Let the last updates leave the pipeline
    task drain();
      idle(Latency + 2);
    endtask

    // Streams
    task run_stream(int length, int wild_percent, int gap_percent);
      repeat (length) begin
        if (rng.chance(gap_percent)) idle(rng.range(1, 3));
        send(rng.chance(wild_percent) ? wild() : realistic());
      end
    endtask

    // Directed updates
    function rls_input_t quad_negative();
      rls_input_t in = realistic();
      int value = rng.range(200, 10000) * (rng.chance(50) ? 1 : -1);
      in.state.p11 = '0;
      in.state.p22 = '0;
      in.state.p12 = RLS_P_W'(rng.chance(50) ? Int32Min : -longint'(rng.range(1 << 20, 1 << 30)));
      place_regressor(in, 1, value);
      place_regressor(in, 2, value);
      return in;
    endfunction

    function rls_input_t tap_edge(int j);
      rls_input_t in = realistic();
      longint near = TapLimit - rng.range(1, 3000);
      if (rng.chance(50)) near = -near;
      if (j == 1) in.state.t1 = RLS_TAP_W'(near);
      else in.state.t2 = RLS_TAP_W'(near);
      return in;
    endfunction

    // Zero error and P = [0 B; B 0] with one regressor at zero: s = 0 and a large gain
    function rls_input_t p_negative(int j);
      rls_input_t in = realistic();
      in.state.t1  = '0;
      in.state.t2  = '0;
      in.state.p11 = '0;
      in.state.p22 = '0;
      in.state.p12 = RLS_P_W'(64'sd1 << 30);
      in.state.m0  = RLS_MEAN_W'(longint'(in.y[0]) * 16384);
      place_regressor(in, j == 1 ? 1 : 2, 0);
      place_regressor(in, j == 1 ? 2 : 1, rng.range(50, 150));
      return in;
    endfunction

    function rls_input_t p_limit(int j);
      rls_input_t in = realistic();
      in.state.p11   = RLS_P_W'(j == 1 ? 64'sd1 << 26 : 64'sd1 << 24);
      in.state.p22   = RLS_P_W'(j == 1 ? 64'sd1 << 24 : 64'sd1 << 26);
      in.cfg.p_limit = RLS_P_W'(64'sd1 << 25);
      return in;
    endfunction

    function rls_input_t p12_range();
      rls_input_t in = realistic();
      in.state.p12 =
          RLS_P_W'(rng.chance(50) ? Int32Max - rng.range(0, 1000) : Int32Min + rng.range(0, 1000));
      for (int j = 1; j < 3; j++) place_regressor(in, j, 0);
      return in;
    endfunction

    function rls_input_t var_bound(bit ceiling);
      rls_input_t in = realistic();
      if (ceiling) begin
        in.cfg.var_floor = '0;
        in.cfg.var_ceil  = VAR_W'(rng.range(0, 100));
      end else begin
        in.cfg.var_floor = VAR_W'(VarFieldMax - rng.range(0, 100));
        in.cfg.var_ceil  = VAR_W'(VarFieldMax);
      end
      return in;
    endfunction

    // P and regressors at their largest: P x saturates and d reaches its top
    function rls_input_t pi_saturation();
      rls_input_t in = realistic();
      in.state.p11 = RLS_P_W'(PFieldMax - rng.range(0, 1000));
      in.state.p22 = RLS_P_W'(PFieldMax - rng.range(0, 1000));
      in.state.p12 = RLS_P_W'(Int32Max - rng.range(0, 1000));
      in.y[1] = SampleMax;
      in.y[2] = SampleMax;
      in.state.m1 = RLS_MEAN_W'(MeanFieldMin + rng.range(0, 1000));
      in.state.m2 = RLS_MEAN_W'(MeanFieldMin + rng.range(0, 1000));
      return in;
    endfunction

    // s = 0 with a large P x, so the gain saturates
    function rls_input_t gain_saturation(int j);
      rls_input_t in = realistic();
      in.state.p11 = '0;
      in.state.p22 = '0;
      in.state.p12 = RLS_P_W'(Int32Max - rng.range(0, 1000));
      place_regressor(in, j == 1 ? 1 : 2, 0);
      place_regressor(in, j == 1 ? 2 : 1, rng.range(5000, 10000));
      return in;
    endfunction

    // Saturated gains near 2^32, from a regressor on the null cone of an indefinite P
    // With A = B + D, C = B - D + u for a small u >= 0, x1 = x and x2 = -x, s = x (pi1 - pi2) is
    // small and not negative, so with K = 6 the msb of d is 27, R is 130 and h is 5. D near
    // 2^49 / (130 x) then puts pi1 and pi2 near 2^37 / 130 and both gains near 2^32. The search
    // draws x, B and D around these values and keeps the first candidate that the reference marks
    // as the corner.
    function rls_input_t gain_wrap();
      rls_input_t  in;
      rls_expect_t result;
      for (int attempt = 0; attempt < GainWrapAttempts; attempt++) begin
        longint x = rng.range(5000, 7500);
        longint b = rng.range(1_300_000_000, 1_700_000_000);
        longint base = ((64'sd1 << 37) / 130) * 4096 / x;
        longint d = base + base * rng.range(-4096, 4096) / (64'sd1 << 20);
        in = realistic();
        in.k = 6;
        in.cfg.p_limit = RLS_P_W'(PFieldMax);
        in.state.t1 = '0;
        in.state.t2 = '0;
        in.state.p11 = RLS_P_W'(b + d);
        in.state.p12 = RLS_P_W'(b);
        in.state.p22 = RLS_P_W'(b - d + rng.range(0, 4000));
        in.y[1] = rng.range(-32, 32);
        in.y[2] = rng.range(-32, 32);
        place_regressor(in, 0, 0);
        place_regressor(in, 1, int'(x));
        place_regressor(in, 2, -int'(x));
        result = rls_reference::update(in);
        if (result.corner[CORNER_GAIN_WRAP]) begin
          $display("  candidate %0d: x1=%0d x2=%0d s=%0d source %s", attempt + 1, x, -x, result.s,
                   state_text(in.state));
          return in;
        end
      end
      $display("no gain near 2^32 found in %0d candidates", GainWrapAttempts);
      return in;
    endfunction

    // d at its bottom: s = 0
    function rls_input_t zero_regressor();
      rls_input_t in = realistic();
      place_regressor(in, 1, 0);
      place_regressor(in, 2, 0);
      return in;
    endfunction

    // Rounding ties: T1 = 2^21 with x1 odd, x_j = 2^5 with P = 2^30, N_j = 512 modulo 1024
    function rls_input_t ties();
      rls_input_t in = realistic();
      int j = rng.range(1, 2);
      case (rng.range(
          0, 2
      ))
        0: begin
          in.state.t1 = RLS_TAP_W'(j == 1 ? 64'sd1 << 21 : 0);
          in.state.t2 = RLS_TAP_W'(j == 2 ? 64'sd1 << 21 : 0);
          place_regressor(in, j, 2 * rng.range(-2000, 2000) + 1);
        end
        1: begin
          in.state.p11 = RLS_P_W'(rng.chance(50) ? 64'sd1 << 30 : 0);
          in.state.p12 = RLS_P_W'(rng.chance(50) ? 64'sd1 << 30 : 0);
          in.state.p22 = RLS_P_W'(rng.chance(50) ? 64'sd1 << 30 : 0);
          place_regressor(in, j, 32);
          place_regressor(in, 3 - j, 0);
        end
        default: begin
          longint mean = longint'(in.y[j]) * 16384 - longint'(rng.range(-2000, 2000)) * 1024 - 512;
          if (j == 1) in.state.m1 = RLS_MEAN_W'(mean);
          else in.state.m2 = RLS_MEAN_W'(mean);
        end
      endcase
      return in;
    endfunction

    // P products that land on or one below a rounding tie in A1 or C1, with the update kept
    // A zero regressor on one side gives s = 0 and P x = B. With K = 9, R = 128 and h = 8, so
    // g = (B + 1) >>> 1, and B = 2^12 v with v odd puts g B on the tie. With K = 7, R = 129 and
    // h = 6, and for B = 64 t + u the product (129 t + c) (64 t + u), c = (129 u + 32) >>> 6, has
    // an odd linear term for odd u, so t follows bit by bit from the wanted low 24 bits.
    function rls_input_t p_rounding(bit second, bit tie);
      rls_input_t in = realistic();
      longint target = (64'sd1 << 23) - 1;
      longint mask = (64'sd1 << 24) - 1;
      longint b = 0;
      longint product = 0;
      if (tie) begin
        b = 4096 * (2 * longint'(rng.range(0, 4095)) + 1);
        product = ((b + 1) >>> 1) * b;
        target = 64'sd1 << 23;
        in.k = 9;
      end else begin
        for (int attempt = 0; attempt < 64; attempt++) begin
          longint u = 2 * rng.range(0, 31) + 1;
          longint c = (129 * u + 32) >>> 6;
          longint t = 0;
          for (int bit_index = 0; bit_index < 24; bit_index++) begin
            longint low = (64'sd1 << (bit_index + 1)) - 1;
            if ((((129 * t + c) * (64 * t + u)) & low) != (target & low)) t += 64'sd1 << bit_index;
          end
          b = 64 * t + u;
          product = (129 * t + c) * b;
          if (b < (64'sd1 << 27)) break;
        end
        in.k = 7;
      end
      if ((product & mask) != target || b >= (64'sd1 << 27)) begin
        $fatal(1, "no P rounding case found for target %0d", target);
      end
      in.state.t1 = '0;
      in.state.t2 = '0;
      in.state.m0 = RLS_MEAN_W'(longint'(in.y[0]) * 16384);
      place_regressor(in, second ? 1 : 2, 4096);
      place_regressor(in, second ? 2 : 1, 0);
      in.state.p12 = RLS_P_W'(b);
      in.state.p11 = RLS_P_W'(second ? 0 : (product >>> 24) + (64'sd1 << 25));
      in.state.p22 = RLS_P_W'(second ? (product >>> 24) + (64'sd1 << 25) : 0);
      return in;
    endfunction

    // Results on the divergence thresholds, from a zero regressor so that P x and the gain are zero
    function rls_input_t boundary();
      rls_input_t in = zero_regressor();
      rls_expect_t result;
      int offset = rng.range(-1, 1);
      case (rng.range(
          0, 4
      ))
        0: begin
          longint tap = rng.pick('{-(1 << 22), -(1 << 22) + 1, (1 << 22) - 1, 1 << 22});
          if (rng.chance(50)) in.state.t1 = RLS_TAP_W'(tap);
          else in.state.t2 = RLS_TAP_W'(tap);
        end
        1: begin
          result = rls_reference::update(in);
          in.cfg.p_limit = rng.chance(50) ? result.state.p11 + offset : result.state.p22 + offset;
        end
        2: begin
          longint target = rng.pick('{Int32Max, Int32Max + 1, Int32Min, Int32Min - 1});
          longint scale = 64'sd1 << in.k;
          longint value = (target * scale) / (scale + 1) - 3;
          repeat (8) begin
            if (value + ((value + scale / 2) >>> in.k) < target) value++;
          end
          in.state.p12 = RLS_P_W'(value);
        end
        3: begin
          result = rls_reference::update(in);
          in.cfg.var_floor = VAR_W'(result.state.s2 + VAR_W'(offset));
        end
        default: begin
          result = rls_reference::update(in);
          in.cfg.var_ceil = VAR_W'(result.state.s2 + VAR_W'(offset));
        end
      endcase
      return in;
    endfunction

    function rls_input_t rails();
      rls_input_t in = realistic();
      for (int j = 0; j < 3; j++) begin
        if (rng.chance(60)) in.y[j] = rng.pick('{SampleMin, SampleMax});
      end
      if (rng.chance(30)) in.state.p11 = RLS_P_W'(PFieldMax);
      if (rng.chance(30)) in.state.p22 = RLS_P_W'(PFieldMax);
      if (rng.chance(50)) in.state.p12 = RLS_P_W'(-rng.range(1, 1 << 30));
      return in;
    endfunction

    task test_corners();
      for (int k = FORGET_K_MIN; k <= FORGET_K_MAX; k++) begin
        rls_input_t in;
        $display("corner: k = %0d", k);
        repeat (20) begin
          in   = realistic();
          in.k = k;
          send(in);
          in   = quad_negative();
          in.k = k;
          send(in);
          in   = pi_saturation();
          in.k = k;
          send(in);
          in   = zero_regressor();
          in.k = k;
          send(in);
        end
      end
      $display("corner: s < 0");
      repeat (50) send(quad_negative());
      $display("corner: taps near one");
      repeat (400) send(tap_edge(1));
      repeat (400) send(tap_edge(2));
      $display("corner: P negative");
      repeat (50) send(p_negative(1));
      repeat (50) send(p_negative(2));
      $display("corner: P limit");
      repeat (50) send(p_limit(1));
      repeat (50) send(p_limit(2));
      $display("corner: P12 range");
      repeat (50) send(p12_range());
      $display("corner: variance bounds");
      repeat (50) send(var_bound(0));
      repeat (50) send(var_bound(1));
      $display("corner: saturation of P x and of the gain");
      repeat (100) send(pi_saturation());
      repeat (100) send(gain_saturation(1));
      repeat (100) send(gain_saturation(2));
      $display("corner: saturated gains near 2^32");
      repeat (20) send(gain_wrap());
      $display("corner: rails, largest P, negative P12");
      repeat (400) send(rails());
      $display("corner: rounding ties");
      repeat (300) send(ties());
      repeat (40) send(p_rounding(rng.range(0, 1), rng.range(0, 1)));
      $display("corner: results on the divergence thresholds");
      repeat (600) send(boundary());
      $display("corner: every field at random");
      repeat (2000) send(wild());
      $display("corner: reset with updates in flight");
      repeat (3) test_reset();
      drain();
    endtask

    // Reset in mid-stream: updates in flight are lost, and one in the first cycle after it is kept
    task test_reset();
      run_stream(rng.range(5, 40), 20, 0);
      @(negedge bus.clk_i);
      bus.rst_ni = 1'b0;
      pending.delete();
      idle(rng.range(1, 4));
      send(realistic());
      @(negedge bus.clk_i);
      bus.rst_ni = 1'b1;
      run_stream(rng.range(5, 40), 20, 30);
      drain();
    endtask

    task test_random();
      while (sent < update_goal) run_stream(rng.range(20, 200), 20, rng.pick('{0, 10, 50}));
      drain();
    endtask

    task test_stream();
      while (sent < update_goal) run_stream(rng.range(100, 500), 5, 0);
      drain();
    endtask

    // Corners that a test must reach
    function void require(rls_corner_e corner);
      if (corner_hits[corner] == 0) begin
        errors++;
        $display("corner %s was never reached", corner.name());
      end
    endfunction

    task run();
      $display("test %s, seed %0d, %0d updates", name, seed, update_goal);
      case (name)
        "random":  test_random();
        "stream":  test_stream();
        "corners": test_corners();
        default: begin
          errors++;
          $display("unknown test %s", name);
        end
      endcase

      // Summary
      for (int corner = 0; corner < CORNER_COUNT; corner++) begin
        rls_corner_e corner_name = rls_corner_e'(corner);
        $display("  %s %0d", corner_name.name(), corner_hits[corner]);
      end
      if (name == "corners") begin
        for (int corner = 0; corner < CORNER_COUNT; corner++) require(rls_corner_e'(corner));
      end else begin
        require(CORNER_KEPT);
        for (int corner = CORNER_K6; corner <= CORNER_K12; corner++) require(rls_corner_e'(corner));
      end
      if (pending.size() != 0) begin
        errors++;
        $display("%0d updates never came out", pending.size());
      end
      $display("%0d updates checked over %0d cycles, %0d diverged, %0d mismatches", checked, cycle,
               diverged, errors);
      if (checked == 0) begin
        errors++;
        $display("no update was checked");
      end
    endtask
  endclass

endpackage
