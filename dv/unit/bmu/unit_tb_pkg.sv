// Unit testbench stimulus

package unit_tb_pkg;

  import bhr_pkg::*;
  import bhr_model_pkg::bhr_snapshot;
  import bhr_model_pkg::bhr_conversion;
  import bhr_model_pkg::det_coef_t;
  import bhr_model_pkg::bhr_detector;

  localparam int ErrorMagnitudeMax = (1 << ERR_MAG_W) - 1;
  localparam int NoiseScale = 1 << (ERR_FRAC - MEAN_FRAC);
  localparam int PredictionShift = TAP_FRAC + MEAN_FRAC - ERR_FRAC;
  localparam int MeanMin = -(1 << (MEAN_W - 1));
  localparam int MeanMax = (1 << (MEAN_W - 1)) - 1;
  localparam int TapMin = -(1 << (TAP_W - 1));
  localparam int TapMax = (1 << (TAP_W - 1)) - 1;
  localparam int TapOne = 1 << TAP_FRAC;
  localparam int SampleMin = -(1 << (SAMPLE_W - 1));
  localparam int SampleMax = (1 << (SAMPLE_W - 1)) - 1;
  localparam int ApriMin = -(1 << (LLR_W - 1));
  localparam int ApriMax = (1 << (LLR_W - 1)) - 1;
  localparam int SaMax = (1 << SA_W) - 1;
  localparam int SoMax = (1 << SO_W) - 1;
  localparam int RmMin = 128;
  localparam int RmMax = (1 << RM_W) - 1;
  localparam int RsMax = (1 << RS_W) - 1;
  localparam int LtermMax = (1 << LOG_W) - 1;

  typedef class unit_math;

  // Portable random source, so that every simulator draws the same stimulus
  // Helpers are class methods, because a simulator may copy package functions into every caller.
  class unit_random;
    local longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      repeat (8) void'(next());
    endfunction

    // Draw 64 bits (xorshift64*)
    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    // Draw an integer in low to high, both included
    function int range(int low, int high);
      longint unsigned span = longint'(high) - longint'(low) + 1;
      return int'(longint'(low) + longint'((next() >> 16) % span));
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction

    function int pick(int values[$]);
      return values[range(0, values.size()-1)];
    endfunction

    // Draw a mean, often at a rail
    function int mean();
      case (range(
          0, 3
      ))
        0: return pick('{MeanMin, MeanMax});
        1: return range(MeanMin, MeanMin + 8);
        2: return range(MeanMax - 8, MeanMax);
        default: return range(MeanMin, MeanMax);
      endcase
    endfunction

    // Draw a tap, often near plus or minus one
    function int tap();
      case (range(
          0, 4
      ))
        0: return range(TapOne - 64, TapOne + 64);
        1: return range(-TapOne - 64, -TapOne + 64);
        2: return pick('{TapMin, TapMax, 0});
        3: return range(-128, 128);
        default: return range(TapMin, TapMax);
      endcase
    endfunction

    // Draw coefficients over their whole ranges
    function bhr_det_t coef();
      bhr_det_t value;
      value.m0 = MEAN_W'(mean());
      value.m1 = MEAN_W'(mean());
      value.m2 = MEAN_W'(mean());
      value.t1 = TAP_W'(tap());
      value.t2 = TAP_W'(tap());
      value.rm = RM_W'(chance(20) ? pick('{RmMin, RmMax}) : range(RmMin, RmMax));
      value.rs = RS_W'(chance(20) ? pick('{0, RsMax}) : range(0, RsMax));
      value.lterm = LOG_W'(chance(20) ? pick('{0, LtermMax}) : range(0, LtermMax));
      return value;
    endfunction

    function int sa();
      return chance(30) ? pick('{0, 1, SaMax}) : range(0, SaMax);
    endfunction

    function int so();
      return chance(20) ? pick('{0, 1, SoMax}) : range(0, SoMax);
    endfunction

    function bhr_snap_t snapshot();
      bhr_snap_t value;
      for (int pattern = 0; pattern < NPAT; pattern++) value.det[pattern] = coef();
      value.ctl.sa = SA_W'(sa());
      value.ctl.so = SO_W'(so());
      return value;
    endfunction

    // Change a few fields of a snapshot
    function bhr_snap_t perturb(bhr_snap_t snap);
      bhr_snap_t changed = snap;
      repeat (range(
          1, 3
      )) begin
        int pattern = range(0, NPAT - 1);
        bhr_det_t fresh = coef();
        case (range(
            0, 8
        ))
          0: changed.det[pattern].m0 = fresh.m0;
          1: changed.det[pattern].m1 = fresh.m1;
          2: changed.det[pattern].m2 = fresh.m2;
          3: changed.det[pattern].t1 = fresh.t1;
          4: changed.det[pattern].t2 = fresh.t2;
          5: changed.det[pattern].rm = fresh.rm;
          6: changed.det[pattern].rs = fresh.rs;
          7: changed.det[pattern].lterm = fresh.lterm;
          default: changed.ctl.sa = SA_W'(sa());
        endcase
      end
      return changed;
    endfunction

    // Snapshot that a trained bank could hold: target means, small taps, converted variance
    function bhr_snap_t channel_snapshot(int g[3], int variance);
      bhr_snap_t value;
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        longint unsigned fields[bhr_model_pkg::NUM_FIELDS];
        det_coef_t converted;
        for (int index = 0; index < 3; index++) begin
          longint level = unit_math::target_level(pattern, index, g) * 16384 + range(-4096, 4096);
          fields[bhr_model_pkg::FIELD_M0+index] = longint'(level) & 'hFF_FFFF;
        end
        fields[bhr_model_pkg::FIELD_T1] = longint'(range(-800_000, 800_000)) & 'hFF_FFFF;
        fields[bhr_model_pkg::FIELD_T2] = longint'(range(-400_000, 400_000)) & 'hFF_FFFF;
        fields[bhr_model_pkg::FIELD_VAR] = longint'(variance + range(0, variance / 4));
        fields[bhr_model_pkg::FIELD_P11] = 0;
        fields[bhr_model_pkg::FIELD_P12] = 0;
        fields[bhr_model_pkg::FIELD_P22] = 0;
        converted = bhr_conversion::convert(fields);
        value.det[pattern].m0 = MEAN_W'(converted.m0);
        value.det[pattern].m1 = MEAN_W'(converted.m1);
        value.det[pattern].m2 = MEAN_W'(converted.m2);
        value.det[pattern].t1 = TAP_W'(converted.t1);
        value.det[pattern].t2 = TAP_W'(converted.t2);
        value.det[pattern].rm = RM_W'(converted.rm);
        value.det[pattern].rs = RS_W'(converted.rs);
        value.det[pattern].lterm = LOG_W'(converted.lterm);
      end
      value.ctl.sa = SA_W'(sa());
      value.ctl.so = SO_W'(chance(80) ? range(32, 160) : so());
      return value;
    endfunction

    // Coefficients whose error for one record sits at a chosen value
    // Mean 1 near the far rail gives a large prediction. Tap 1 and mean 1 are searched until mean 0
    // can place the error exactly, because the error moves in steps of NoiseScale with mean 0.
    function bhr_det_t limit_coef(bit negative, int target);
      bhr_det_t value = coef();
      int y0 = negative ? SampleMin : SampleMax;
      int y1 = negative ? SampleMax : SampleMin;
      longint error = negative ? -target : target;
      int tap_offset = range(0, 127);
      value.t2 = '0;
      for (int mean_step = 0; mean_step < 256; mean_step++) begin
        int m1 = negative ? MeanMin + mean_step : MeanMax - mean_step;
        longint n1 = 4 * longint'(y1) - m1;
        for (int tap_step = 0; tap_step < 128; tap_step++) begin
          int tap_value = TapOne - 64 + (tap_step + tap_offset) % 128;
          longint prediction = (longint'(tap_value) * n1 + (1 << (PredictionShift - 1))) >>>
              PredictionShift;
          longint scaled_mean = NoiseScale * 4 * longint'(y0) - prediction - error;
          if (scaled_mean % NoiseScale == 0 && scaled_mean / NoiseScale >= MeanMin &&
              scaled_mean / NoiseScale <= MeanMax) begin
            value.m1 = MEAN_W'(m1);
            value.t1 = TAP_W'(tap_value);
            value.m0 = MEAN_W'(scaled_mean / NoiseScale);
            return value;
          end
        end
      end
      $fatal(1, "no coefficients place the error at %0d", error);
      return value;
    endfunction

    // Coefficients whose quadratic term for one record is a chosen value
    // A draw picks rm, rs and the error magnitude that gives the value. Tap 1 is then stepped until
    // mean 0 can place that error, because mean 0 moves the error in steps of NoiseScale. The model
    // computes every candidate, and a draw that misses is drawn again.
    function bhr_det_t quadratic_coef(bhr_rec_t record, longint quadratic, int lterm);
      for (int attempt = 0; attempt < 20000; attempt++) begin
        bhr_det_t value = coef();
        int rs = range(0, 24);
        int rm = range(RmMin, RmMax);
        longint scaled = quadratic << rs;
        longint magnitude = longint'($floor($sqrt(real'(scaled) / real'(rm))));
        longint error;
        if ((magnitude * magnitude * rm) >> rs != quadratic) magnitude++;
        if ((magnitude * magnitude * rm) >> rs != quadratic) continue;
        if (magnitude < 1 || magnitude > bhr_model_pkg::ERROR_MAX) continue;
        error = chance(50) ? -magnitude : magnitude;
        value.rm = RM_W'(rm);
        value.rs = RS_W'(rs);
        value.lterm = LOG_W'(lterm);
        value.t1 = TAP_W'(range(-256, 256));
        value.t2 = TAP_W'(range(-256, 256));
        for (int tweak = 0; tweak < 64; tweak++) begin
          int y0 = int'(record.y0);
          int y1 = int'(record.y1);
          int y2 = int'(record.y2);
          det_coef_t trial;
          longint unmeaned;
          longint mean_value;
          value.m0 = '0;
          trial = unit_math::model_coef(value);
          unmeaned = bhr_detector::whitened_error(trial, y0, y1, y2, record.ctx1, record.ctx2);
          mean_value = (unmeaned - error) / NoiseScale;
          if ((unmeaned - error) % NoiseScale == 0 && mean_value >= MeanMin &&
              mean_value <= MeanMax) begin
            value.m0 = MEAN_W'(mean_value);
            trial = unit_math::model_coef(value);
            if (bhr_detector::quadratic_term(
                    trial, y0, y1, y2, record.ctx1, record.ctx2
                ) == quadratic) begin
              return value;
            end
          end
          value.t1 = TAP_W'(int'($signed(value.t1)) + 1);
        end
      end
      $fatal(1, "no coefficients give a quadratic term of %0d", quadratic);
      return coef();
    endfunction
  endclass

  // Arithmetic shared by the testbenches
  class unit_math;

    // Model view of port coefficients
    static function det_coef_t model_coef(bhr_det_t value);
      det_coef_t coef;
      coef.m0 = int'($signed(value.m0));
      coef.m1 = int'($signed(value.m1));
      coef.m2 = int'($signed(value.m2));
      coef.t1 = int'($signed(value.t1));
      coef.t2 = int'($signed(value.t2));
      coef.rm = int'(value.rm);
      coef.rs = int'(value.rs);
      coef.lterm = int'(value.lterm);
      return coef;
    endfunction

    // Model view of a port snapshot
    static function bhr_snapshot model_snapshot(bhr_snap_t snap);
      bhr_snapshot model = new();
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        model.coef[pattern] = model_coef(snap.det[pattern]);
      end
      model.sa = int'(snap.ctl.sa);
      model.so = int'(snap.ctl.so);
      model.clip_erase = 0;
      return model;
    endfunction

    // Symbol level of a 3-tap target for bits at ages first to first+2
    static function longint target_level(int pattern, int first, int g[3]);
      longint level = 0;
      for (int index = 0; index < 3; index++) begin
        level += longint'(g[index]) * (pattern[first+index] ? 1 : -1);
      end
      return level;
    endfunction

  endclass

endpackage
