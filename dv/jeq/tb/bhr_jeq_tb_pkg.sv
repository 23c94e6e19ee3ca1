// Equalizer top-level testbench classes

package bhr_jeq_tb_pkg;

  import bhr_jeq_model_pkg::*;

  localparam int S_TDATA_W = bhr_jeq_pkg::S_TDATA_W;
  localparam int M_TDATA_W = bhr_jeq_pkg::M_TDATA_W;
  localparam int M_TUSER_W = bhr_jeq_pkg::M_TUSER_W;
  localparam int TAG_W = bhr_jeq_pkg::TAG_W;

  // Drivers act on the falling edge, monitors sample this long after it
  localparam time SAMPLE_DELAY = 4;

  // The reset input falls this long after time 0, ahead of the first rising edge
  localparam time RESET_FALL_DELAY = 2;

  // Port-level limits of the specification
  localparam int RESET_GUARD_CYCLES = 2;
  localparam int LATENCY_LIMIT = 64;
  localparam int SLOTS = 16;
  localparam int FIFO_BEATS = 66;
  localparam int LOSSLESS_STALL = 64;
  localparam int REPORT_LIMIT = 32;
  localparam int TAP_WAIT_LIMIT = 200;

  // Slack of the testbench: cycles without a beat after which the block counts as idle
  localparam int REPORT_LAG = 400;
  localparam int DRAIN_LIMIT = 200000;
  localparam longint DEFAULT_CYCLE_BUDGET = 100000;

  // Register offsets
  localparam int RegId = 'h000;
  localparam int RegCtrl = 'h004;
  localparam int RegTarget = 'h008;
  localparam int RegRatio = 'h00C;
  localparam int RegSkew = 'h010;
  localparam int RegLoopGain = 'h014;
  localparam int RegLoopLen = 'h018;
  localparam int RegLms = 'h01C;
  localparam int RegSyncPattern = 'h020;
  localparam int RegSyncCtrl = 'h024;
  localparam int RegDataLen = 'h028;
  localparam int RegStatus = 'h02C;
  localparam int RegCmd = 'h030;
  localparam int RegSectorCount = 'h040;
  localparam int RegSyncMissCount = 'h044;
  localparam int RegTruncatedCount = 'h048;
  localparam int RegOverflowCount = 'h04C;
  localparam int RegLostCount = 'h050;
  localparam int RegClampCount = 'h054;
  localparam int RegLastTag = 'h060;
  localparam int RegSyncPos = 'h064;
  localparam int RegSse = 'h068;
  localparam int RegFinalFreq = 'h06C;
  localparam int RegFinalPhase = 'h070;
  localparam int RegTap = 'h100;

  localparam logic [31:0] ID_VALUE = 32'h4A45_0100;

  // Read-write registers: offset, reset value and field mask
  localparam int RW_COUNT = 11;
  localparam int RwAddr[RW_COUNT] = '{
      RegCtrl,
      RegTarget,
      RegRatio,
      RegSkew,
      RegLoopGain,
      RegLoopLen,
      RegLms,
      RegSyncPattern,
      RegSyncCtrl,
      RegDataLen,
      RegStatus
  };
  localparam logic [31:0] RwReset[RW_COUNT] = '{
      32'h0,
      32'h0010_2010,
      32'h0011_26E9,
      32'h0,
      32'h0605_0404,
      32'h40,
      32'h0408,
      32'h0,
      32'h0040_0010,
      32'hA000,
      32'h0
  };
  localparam logic [31:0] RwMask[RW_COUNT] = '{
      32'h1,
      32'h00FF_FFFF,
      32'h007F_FFFF,
      32'h003F_3F3F,
      32'h1F1F_1F1F,
      32'hFF,
      32'h0F1F,
      32'hFFFF_FFFF,
      32'h03FF_033F,
      32'hFFFF,
      32'h1F
  };

  // Flags of m_axis_tuser
  localparam int FlagSyncMiss = 4;
  localparam int FlagTruncated = 5;
  localparam int FlagOverflow = 6;

  // STATUS bits
  localparam int StatusClamp = 0;
  localparam int StatusLost = 1;
  localparam int StatusSyncMiss = 2;
  localparam int StatusTruncated = 3;
  localparam int StatusOverflow = 4;

  localparam real NominalRatio = 1124073.0;

  typedef class jeq_env;

  // Fast generator for bulk stimulus, identical on every simulator
  class jeq_prng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int range(int low, int high);
      longint unsigned span = longint'(high) - longint'(low) + 1;
      return low + int'((next() >> 11) % span);
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction

    function real uniform();
      return real'(next() >> 11) / 9007199254740992.0;
    endfunction

    // Approximately normal, from twelve uniforms
    function real normal();
      real sum = 0.0;
      for (int i = 0; i < 12; i++) sum += uniform();
      return sum - 6.0;
    endfunction
  endclass

  // Ratio register value of a symbol period in samples
  function automatic int ratio_of(real samples_per_symbol);
    return int'((samples_per_symbol - 1.0) * 16777216.0);
  endfunction

  // Signal of one read gate as both readers see it
  // The written sequence is shaped to the programmed target, so the reset taps equalize it.
  class jeq_plan;
    int tag;
    real spb;
    real offset;
    real noise;
    real r2_gain;
    int g[3];
    int r1_delay;
    int r2_delay;
    int r2_frac;
    int preamble_bits;
    bit [31:0] pattern;
    int sync_len;
    int data_bits;
    int post_bits;
    int beats;
    int gap_percent;
    int gap_max;
    int flip_bits;

    function new();
      spb = 1.0 + NominalRatio / 16777216.0;
      offset = 0.6;
      noise = 1.0;
      r2_gain = 0.8;
      g = '{16, 32, 16};
      preamble_bits = 4 * 64 + 16;
      pattern = 32'h0000_B38F;
      sync_len = 16;
      data_bits = 256;
      post_bits = 8;
    endfunction

    function int symbols();
      return preamble_bits + sync_len + data_bits + post_bits;
    endfunction

    // Beats that hold every written symbol and the interpolator's lead
    function int full_beats();
      real last = offset + real'(symbols() + 6) * spb + 64.0;
      return int'(last / 4.0) + 2;
    endfunction
  endclass

  class jeq_stim;
    int tag;
    int r1[$];
    int r2[$];
    int gap_before[$];

    function int beats();
      return r1.size() / 4;
    endfunction
  endclass

  // Windowed sinc pulse, tabulated
  class jeq_channel;
    static real table_value[];
    localparam int Span = 6;
    localparam int Steps = 256;

    static function void init();
      if (table_value.size() != 0) return;
      table_value = new[2 * Span * Steps + 1];
      for (int i = 0; i <= 2 * Span * Steps; i++) begin
        real x = real'(i - Span * Steps) / real'(Steps);
        real s = x == 0.0 ? 1.0 : $sin(3.141592653589793 * x) / (3.141592653589793 * x);
        real w = 0.5 * (1.0 + $cos(3.141592653589793 * x / real'(Span)));
        table_value[i] = s * w;
      end
    endfunction

    static function real pulse(real x);
      real position;
      int  index;
      real frac;
      if (x <= -Span || x >= Span) return 0.0;
      position = (x + Span) * Steps;
      index = int'($floor(position));
      frac = position - index;
      if (index >= 2 * Span * Steps) return table_value[2*Span*Steps];
      return table_value[index] * (1.0 - frac) + table_value[index+1] * frac;
    endfunction

    // Write the plan's bits as samples of both readers
    static function jeq_stim write(jeq_plan plan, jeq_prng prng);
      jeq_stim stim = new();
      int bits[$];
      real level[$];
      int count;
      init();

      // Form the written bits
      for (int i = 0; i < plan.preamble_bits; i++) bits.push_back((i % 4) < 2);
      for (int i = plan.sync_len - 1; i >= 0; i--) bits.push_back(plan.pattern[i]);
      for (int i = 0; i < plan.data_bits; i++) bits.push_back(prng.range(0, 1));
      for (int i = 0; i < plan.post_bits; i++) bits.push_back((i % 4) < 2);
      for (int i = 0; i < plan.flip_bits; i++) begin
        int at = prng.range(0, bits.size() - 1);
        bits[at] = !bits[at];
      end

      // Ideal values of the target
      foreach (bits[k]) begin
        real a0 = bits[k] ? 1.0 : -1.0;
        real a1 = k >= 1 ? (bits[k-1] ? 1.0 : -1.0) : -1.0;
        real a2 = k >= 2 ? (bits[k-2] ? 1.0 : -1.0) : 1.0;
        level.push_back(plan.g[0] * a0 + plan.g[1] * a1 + plan.g[2] * a2);
      end

      // Sample both readers; raw sample j of reader r lies at j + S_r - frac_r on the common axis
      count = 4 * (plan.beats > 0 ? plan.beats : plan.full_beats());
      for (int r = 0; r < 2; r++) begin
        real shift = r == 0 ? real'(plan.r1_delay) : real'(plan.r2_delay) - plan.r2_frac / 64.0;
        real gain = r == 0 ? 1.0 : plan.r2_gain;
        for (int j = 0; j < count; j++) begin
          real p = (real'(j) + shift - plan.offset) / plan.spb;
          int  centre = int'($floor(p));
          real v = 0.0;
          int  sample;
          for (int k = centre - Span + 1; k <= centre + Span; k++) begin
            if (k >= 0 && k < level.size()) v += level[k] * pulse(p - k);
          end
          v = v * gain + plan.noise * prng.normal();
          sample = int'(v >= 0.0 ? v + 0.5 : v - 0.5);
          if (sample > 127) sample = 127;
          if (sample < -128) sample = -128;
          if (r == 0) stim.r1.push_back(sample);
          else stim.r2.push_back(sample);
        end
      end

      // Gaps between beats
      stim.tag = plan.tag;
      for (int b = 0; b < count / 4; b++) begin
        stim.gap_before.push_back(plan.gap_percent > 0 && prng.chance(plan.gap_percent
                                  ) ? prng.range(1, plan.gap_max) : 0);
      end
      return stim;
    endfunction

    // A gate of random samples, for short sectors
    static function jeq_stim noise_gate(int tag, int beats, jeq_prng prng);
      jeq_stim stim = new();
      stim.tag = tag;
      for (int i = 0; i < 4 * beats; i++) begin
        stim.r1.push_back(prng.range(-60, 60));
        stim.r2.push_back(prng.range(-60, 60));
      end
      for (int b = 0; b < beats; b++) stim.gap_before.push_back(0);
      return stim;
    endfunction
  endclass

  // Register access
  class jeq_apb_item;
    bit write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
    logic [31:0] rdata;
    bit slverr;
    bit done;
    longint complete_cycle;
  endclass

  // Sector as the scoreboard sees it, from its first input beat to its last output beat
  class jeq_sector;
    int seq;
    int tag;
    longint first_cycle;
    longint end_cycle;
    bit ended;
    int r1[$];
    int r2[$];
    longint beat_cycle[$];
    bit gapless;
    model_cfg_t cfg;
    int lost;
    bit modeled;
    jeq_sector_result res;
    bit report_known;
    longint report_cycle;

    // Output side
    logic [M_TDATA_W-1:0] out_data[$];
    logic [3:0] out_keep[$];
    logic [M_TUSER_W-1:0] out_user[$];
    bit out_last[$];
    longint out_cycle[$];
    int checked;
    bit closed;
    longint close_cycle;
    bit fifo_full_seen;
    bit overflowed;
    bit reported;
    bit counted;
  endclass

  // Registers that reports and first beats change
  class jeq_reg_state;
    longint counts[6];
    bit [4:0] status;
    int last_tag;
    bit valid;
    longint sync_pos;
    longint sse;
    longint final_freq;
    int final_phase;

    // Sectors reported into this state whose OVERFLOW flag no closing beat has shown yet, for the
    // sticky bit and for the count, which are cleared apart
    jeq_sector status_open[$];
    jeq_sector count_open[$];

    function jeq_reg_state copy();
      jeq_reg_state c = new();
      c.counts = counts;
      c.status = status;
      c.last_tag = last_tag;
      c.valid = valid;
      c.sync_pos = sync_pos;
      c.sse = sse;
      c.final_freq = final_freq;
      c.final_phase = final_phase;
      c.status_open = status_open;
      c.count_open = count_open;
      return c;
    endfunction

    function void add(int index);
      if (counts[index] < 64'hFFFF_FFFF) counts[index]++;
    endfunction

    function void report(jeq_sector s, bit overflow_known, bit overflow);
      jeq_sector_result r = s.res;
      last_tag = r.tag;
      valid = 1;
      sync_pos = r.found ? (64'h8000_0000 | r.sync_pos) : 0;
      sse = r.sse;
      final_freq = r.final_freq;
      final_phase = r.final_phase;
      if (r.sync_miss) begin
        add(1);
        status[StatusSyncMiss] = 1;
      end
      if (r.truncated) begin
        add(2);
        status[StatusTruncated] = 1;
      end
      if (!overflow_known) begin
        status_open.push_back(s);
        count_open.push_back(s);
      end else if (overflow) begin
        add(3);
        status[StatusOverflow] = 1;
      end
      if (r.clamp) begin
        add(5);
        status[StatusClamp] = 1;
      end
    endfunction

    // Take in the OVERFLOW flag that a sector's closing beat shows
    function void learn(jeq_sector s, bit overflow);
      for (int i = 0; i < status_open.size(); i++) begin
        if (status_open[i] == s) begin
          status_open.delete(i);
          if (overflow) status[StatusOverflow] = 1;
          break;
        end
      end
      for (int i = 0; i < count_open.size(); i++) begin
        if (count_open[i] == s) begin
          count_open.delete(i);
          if (overflow) add(3);
          break;
        end
      end
    endfunction

    // A register whose value still waits on OVERFLOW flags
    function bit open_for(int addr);
      if (addr == RegStatus) return status_open.size() > 0 && !status[StatusOverflow];
      return addr == RegOverflowCount && count_open.size() > 0;
    endfunction

    // Value of a register this state holds; counts 0 and 4 and the LOST bit come from events
    function logic [31:0] value(int addr);
      case (addr)
        RegSyncMissCount: return 32'(counts[1]);
        RegTruncatedCount: return 32'(counts[2]);
        RegOverflowCount: return 32'(counts[3]);
        RegClampCount: return 32'(counts[5]);
        RegStatus: return 32'(status);
        RegLastTag: return {23'd0, valid, 4'd0, 4'(last_tag)};
        RegSyncPos: return 32'(sync_pos);
        RegSse: return 32'(sse);
        RegFinalFreq: return 32'(final_freq);
        RegFinalPhase: return 32'(final_phase);
        default: return 0;
      endcase
    endfunction
  endclass

  // Read of STATUS or OVERFLOW_COUNT that waits for closing beats to show OVERFLOW flags, with the
  // states it may have read
  class jeq_deferred_read;
    longint cycle;
    int word;
    logic [31:0] rdata;
    bit lost_known;
    logic [31:0] lost_bit;
    jeq_reg_state states[$];
  endclass

  // Cover points of the test plan
  class jeq_coverage;
    int outcome;
    int length_class;
    int sync_lane;
    bit window_last;
    int ratio_class;
    int skew_class;
    int stall_class;
    int apb_class;
    bit apb_write;
    bit apb_error;
    int meeting;
    int acq_class;
    int target_class;
    bit carried;

    covergroup sector_cg;
      outcome_cp: coverpoint outcome {
        bins normal = {0};
        bins sync_miss = {1};
        bins truncated = {2};
        bins overflow = {3};
        bins truncated_overflow = {4};
        bins lost = {5};
      }
      length_cp: coverpoint length_class {
        bins one_beat = {0};
        bins in_acquisition = {1};
        bins in_search = {2};
        bins in_data = {3};
        bins complete = {4};
        bins full_length = {5};
      }
      lane_cp: coverpoint sync_lane {bins lane[] = {[0 : 3]};}
      window_last_cp: coverpoint window_last {bins last = {1};}
      ratio_cp: coverpoint ratio_class {
        bins low_end = {0}; bins nominal = {1}; bins high_end = {2};
      }
      skew_cp: coverpoint skew_class {
        bins none = {0};
        bins r1_max = {1};
        bins r2_max = {2};
        bins fraction = {3};
        bins mixed = {4};
      }
      acq_cp: coverpoint acq_class {bins minimum = {0}; bins switch_near = {1}; bins long = {2};}
      target_cp: coverpoint target_class {
        bins symmetric = {0}; bins asym_high = {1}; bins asym_low = {2}; bins other = {3};
      }
      carried_cp: coverpoint carried;
      outcome_length_cx: cross outcome_cp, length_cp;
    endgroup

    covergroup stall_cg;
      stall_cp: coverpoint stall_class {
        bins short = {0}; bins fifo_edge = {1}; bins beyond_fifo = {2}; bins thousands = {3};
      }
    endgroup

    covergroup apb_cg;
      class_cp: coverpoint apb_class {
        bins id = {0};
        bins settings = {1};
        bins status = {2};
        bins cmd = {3};
        bins counters = {4};
        bins readouts = {5};
        bins taps = {6};
        bins unmapped = {7};
      }
      write_cp: coverpoint apb_write;
      error_cp: coverpoint apb_error;
      class_write_cx: cross class_cp, write_cp;
    endgroup

    covergroup meeting_cg;
      meeting_cp: coverpoint meeting {
        bins write_at_first_beat = {0};
        bins tap_write_at_first_beat = {1};
        bins clear_at_first_beat = {2};
        bins status_clear_at_lost = {3};
        bins tap_wait = {4};
        bins ratio_between = {5};
        bins reset_mid_sector = {6};
        bins access_after_reset = {7};
      }
    endgroup

    function new();
      sector_cg = new();
      stall_cg = new();
      apb_cg = new();
      meeting_cg = new();
    endfunction

    function void sample_sector(jeq_sector s);
      jeq_sector_result r = s.res;
      int acq = s.cfg.acq_groups > ACQ_MIN ? s.cfg.acq_groups : ACQ_MIN;
      int g0 = s.cfg.g0, g1 = s.cfg.g1, g2 = s.cfg.g2;
      outcome = s.lost == 1 ? 5 : (s.overflowed ? (r.truncated ? 4 : 3) :
                                   (r.sync_miss ? 1 : (r.truncated ? 2 : 0)));
      if (s.lost == 1) begin
        sector_cg.sample();
        return;
      end
      if (s.r1.size() == 4) length_class = 0;
      else if (r.groups < acq) length_class = 1;
      else if (!r.found) length_class = 2;
      else if (r.truncated) length_class = 3;
      else if (r.data.size() >= DATA_LEN_MAX) length_class = 5;
      else length_class = 4;
      sync_lane = r.found ? r.sync_pos % 4 : -1;
      window_last = r.found && r.sync_pos == 4 * acq + int'(s.cfg.sync_len < SYNC_MIN ? SYNC_MIN :
          (s.cfg.sync_len > SYNC_MAX ? SYNC_MAX : s.cfg.sync_len)) +
          (s.cfg.sync_window > 1 ? s.cfg.sync_window : 1) - 2;
      ratio_class = s.cfg.ratio < 200000 ? 0 : (s.cfg.ratio > 3800000 ? 2 : 1);
      if (s.cfg.r1_delay == 0 && s.cfg.r2_delay == 0 && s.cfg.r2_frac == 0) skew_class = 0;
      else if (s.cfg.r1_delay == 63 && s.cfg.r2_delay == 0) skew_class = 1;
      else if (s.cfg.r2_delay == 63 && s.cfg.r1_delay == 0) skew_class = 2;
      else if (s.cfg.r2_frac != 0 && s.cfg.r1_delay == 0 && s.cfg.r2_delay == 0) skew_class = 3;
      else skew_class = 4;
      acq_class = acq == ACQ_MIN ? 0 : (acq < ACQ_MIN + DELAY_TRK - DELAY_ACQ + 4 ? 1 : 2);
      if (g0 == 16 && g1 == 32 && g2 == 16) target_class = 0;
      else if (g0 == 16 && g1 == 19 && g2 == 6) target_class = 1;
      else if (g0 == 16 && g1 == 14 && g2 == 5) target_class = 2;
      else target_class = 3;
      carried = r.carried_in;
      sector_cg.sample();
    endfunction

    function void sample_stall(int length);
      stall_class = length < 64 ? 0 : (length <= 65 ? 1 : (length < 1000 ? 2 : 3));
      stall_cg.sample();
    endfunction

    function void sample_apb(int addr, bit write, bit error);
      if (addr == RegId) apb_class = 0;
      else if (addr >= RegCtrl && addr <= RegDataLen) apb_class = 1;
      else if (addr == RegStatus) apb_class = 2;
      else if (addr == RegCmd) apb_class = 3;
      else if (addr >= RegSectorCount && addr <= RegClampCount) apb_class = 4;
      else if (addr >= RegLastTag && addr <= RegFinalPhase) apb_class = 5;
      else if (addr >= RegTap && addr < RegTap + 80) apb_class = 6;
      else apb_class = 7;
      apb_write = write;
      apb_error = error;
      apb_cg.sample();
    endfunction

    function void sample_meeting(int kind);
      meeting = kind;
      meeting_cg.sample();
    endfunction
  endclass

  // Expected values from the model, checked on every output beat and register read
  class jeq_scoreboard;
    jeq_env env;
    jeq_coverage coverage;
    jeq_model model;
    int errors;
    int max_errors;

    // Register mirror and its events since reset
    logic [31:0] rw_value[RW_COUNT];
    longint reset_cycle;
    longint tap_write_cycle[$];
    int tap_write_index[$];
    int tap_write_value[$];
    longint ratio_write_cycle[$];
    longint clear_cycle;
    longint lost_clear_cycle;
    jeq_reg_state applied;
    bit applied_flag[int];
    bit reports_uncertain;
    jeq_deferred_read deferred[$];

    // Sectors since reset, in input order
    jeq_sector sectors[$];
    jeq_sector current_in;
    int out_index;
    int model_index;
    int report_index;
    longint previous_kept_first;

    // Output levels, and a bound on the beats in the output FIFO at the start of a cycle
    longint last_ready_low;
    longint last_valid_low;
    bit ready_before;
    bit fifo_left;
    int fifo_bound;
    longint last_full_cycle;
    longint last_activity;

    // Output stalls: first cycle, length, and whether the FIFO held at most one beat at the start
    longint stall_first[$];
    int stall_length[$];
    bit stall_drained[$];

    // Figures
    int sectors_checked;
    int beats_checked;
    int reads_checked;
    int reads_unchecked;
    int reads_deferred;
    int lost_seen;
    int overflow_seen;
    int latency_checked;
    int latency_worst;

    function new(jeq_env env, jeq_coverage coverage);
      this.env = env;
      this.coverage = coverage;
      model = new();
      max_errors = 20;
      reset_state(0);
    endfunction

    function void error(string message);
      errors++;
      if (errors <= max_errors) $display("ERROR: cycle %0d: %s", env.cycle, message);
    endfunction

    function void info(string message);
      $display("[%0d] %s", env.cycle, message);
    endfunction

    // Everything returns to reset; sectors in flight are cancelled
    function void reset_state(longint cycle);
      foreach (rw_value[i]) rw_value[i] = RwReset[i];
      reset_cycle = cycle;
      tap_write_cycle.delete();
      tap_write_index.delete();
      tap_write_value.delete();
      ratio_write_cycle.delete();
      clear_cycle = cycle;
      lost_clear_cycle = cycle;
      if (deferred.size() > 0) begin
        info($sformatf(
             "%0d reads that waited on a closing beat are left unchecked by the reset",
             deferred.size()
             ));
        reads_unchecked += deferred.size();
        deferred.delete();
      end
      applied = new();
      applied_flag.delete();
      reports_uncertain = 0;
      sectors.delete();
      current_in = null;
      out_index = 0;
      model_index = 0;
      report_index = 0;
      previous_kept_first = cycle;
      model.reset();
      last_activity = cycle;
      last_ready_low = cycle;
      last_valid_low = cycle;
      ready_before = 1;
      fifo_left = 0;
      fifo_bound = 0;
      last_full_cycle = -1;
    endfunction

    function int rw_slot(int addr);
      foreach (RwAddr[i]) if (RwAddr[i] == addr) return i;
      return -1;
    endfunction

    function logic [31:0] reg_value(int addr);
      int slot = rw_slot(addr);
      return slot < 0 ? 32'd0 : rw_value[slot];
    endfunction

    static function int signed8(logic [7:0] value);
      return int'($signed(value));
    endfunction

    // Registers captured at a first beat
    function model_cfg_t capture(int tag);
      model_cfg_t cfg;
      logic [31:0] target = reg_value(RegTarget);
      logic [31:0] skew = reg_value(RegSkew);
      logic [31:0] gain = reg_value(RegLoopGain);
      logic [31:0] lms = reg_value(RegLms);
      logic [31:0] sync = reg_value(RegSyncCtrl);
      cfg.tag = tag;
      cfg.freeze = reg_value(RegCtrl) & 1;
      cfg.g0 = signed8(target[7:0]);
      cfg.g1 = signed8(target[15:8]);
      cfg.g2 = signed8(target[23:16]);
      cfg.ratio = reg_value(RegRatio) & 32'h7F_FFFF;
      cfg.r1_delay = skew[5:0];
      cfg.r2_delay = skew[13:8];
      cfg.r2_frac = skew[21:16];
      cfg.kp_acq = gain[4:0];
      cfg.ki_acq = gain[12:8];
      cfg.kp_trk = gain[20:16];
      cfg.ki_trk = gain[28:24];
      cfg.acq_groups = reg_value(RegLoopLen) & 32'hFF;
      cfg.mu = lms[4:0];
      cfg.main_tap = lms[11:8];
      cfg.sync_pattern = reg_value(RegSyncPattern);
      cfg.sync_len = sync[5:0];
      cfg.sync_tol = sync[9:8];
      cfg.sync_window = sync[25:16];
      cfg.data_len = reg_value(RegDataLen) & 32'hFFFF;
      cfg.ratio_written = 0;
      foreach (cfg.tap_load_valid[i]) begin
        cfg.tap_load_valid[i] = 0;
        cfg.tap_load[i] = 0;
      end
      return cfg;
    endfunction

    // Input side
    function void input_beat(longint cycle, logic [S_TDATA_W-1:0] data, logic [TAG_W-1:0] user,
                             bit last);
      last_activity = cycle;
      if (current_in == null) first_beat(cycle, user);
      if (current_in.lost != 1) begin
        for (int j = 0; j < 4; j++) begin
          current_in.r1.push_back(signed8(data[8*j+:8]));
          current_in.r2.push_back(signed8(data[32+8*j+:8]));
        end
        if (current_in.beat_cycle.size() > 0 && current_in.beat_cycle[$] != cycle - 1)
          current_in.gapless = 0;
        current_in.beat_cycle.push_back(cycle);
      end
      if (last) begin
        current_in.ended = 1;
        current_in.end_cycle = cycle;
        current_in = null;
        advance_model();
      end
    endfunction

    function void first_beat(longint cycle, logic [TAG_W-1:0] user);
      jeq_sector s = new();
      int certain = 0, possible = 0;
      s.seq = sectors.size();
      s.tag = user;
      s.first_cycle = cycle;
      s.gapless = 1;
      s.cfg = capture(user);

      // Count the slots held, certainly and possibly
      foreach (sectors[i]) begin
        jeq_sector o = sectors[i];
        if (o.lost == 2 && holds_slot(o, cycle, 1)) certain++;
        if (o.lost != 1 && holds_slot(o, cycle, 0)) possible++;
      end
      if (certain >= SLOTS) s.lost = 1;
      else if (possible < SLOTS) s.lost = 2;
      else s.lost = 0;
      sectors.push_back(s);
      current_in = s;
      if (s.lost == 1) on_lost(s);
    endfunction

    // A slot is free from the cycle after the later of the closing beat's take and the report.
    // The report's cycle is known only where a test measured it. Otherwise it lies between the
    // cycle after the gate's last beat and REPORT_LIMIT cycles after it.
    function bit holds_slot(jeq_sector s, longint cycle, bit surely);
      if (!s.closed || s.close_cycle >= cycle || !s.ended) return 1;
      if (s.report_known) return s.report_cycle >= cycle;
      return s.end_cycle + (surely ? 1 : REPORT_LIMIT) >= cycle;
    endfunction

    function void on_lost(jeq_sector s);
      lost_seen++;
      coverage.sample_sector(s);
      info($sformatf("sector %0d (tag %0d) lost", s.seq, s.tag));
    endfunction

    // Run the model on every sector whose predecessors are settled
    function void advance_model();
      while (model_index < sectors.size()) begin
        jeq_sector s = sectors[model_index];
        if (s.lost == 0 || (s.lost == 2 && !s.ended)) break;
        if (s.lost == 2) run_model(s);
        model_index++;
      end
      advance_reports();
    endfunction

    function void run_model(jeq_sector s);
      // Collect the tap and ratio writes since the previous sector that took a slot
      for (int i = 0; i < tap_write_cycle.size(); i++) begin
        if (tap_write_cycle[i] > previous_kept_first && tap_write_cycle[i] <= s.first_cycle) begin
          s.cfg.tap_load_valid[tap_write_index[i]] = 1;
          s.cfg.tap_load[tap_write_index[i]] = tap_write_value[i];
        end
      end
      foreach (ratio_write_cycle[i]) begin
        if (ratio_write_cycle[i] > previous_kept_first && ratio_write_cycle[i] <= s.first_cycle)
          s.cfg.ratio_written = 1;
      end
      previous_kept_first = s.first_cycle;
      s.res = model.run_sector(s.cfg, s.r1, s.r2);
      s.modeled = 1;
      info($sformatf(
           "sector %0d tag %0d: %0d beats, %0d groups, %0d data, found %0d at %0d, miss %0d trunc %0d clamp %0d carried %0d",
           s.seq,
           s.tag,
           s.r1.size() / 4,
           s.res.groups,
           s.res.data.size(),
           s.res.found,
           s.res.sync_pos,
           s.res.sync_miss,
           s.res.truncated,
           s.res.clamp,
           s.res.carried_in
           ));
      compare_beats(s);
    endfunction

    // Sectors whose report can come, in order. A report needs the gate's end, not the closing
    // beat.
    function void advance_reports();
      while (report_index < sectors.size()) begin
        jeq_sector s = sectors[report_index];
        if (s.lost == 1) begin
          report_index++;
          continue;
        end
        if (!s.modeled) break;
        s.reported = 1;
        report_index++;
      end
    endfunction

    // Output side
    function void output_beat(longint cycle, logic [M_TDATA_W-1:0] data, logic [3:0] keep,
                              logic [M_TUSER_W-1:0] user, bit last);
      jeq_sector s = null;
      last_activity = cycle;
      while (out_index < sectors.size()) begin
        jeq_sector c = sectors[out_index];
        if (c.lost == 1) begin
          out_index++;
          continue;
        end
        if (c.lost == 0) begin
          if (c.out_data.size() == 0 && c.tag != int'(user[TAG_W-1:0])) begin
            c.lost = 1;
            on_lost(c);
            out_index++;
            continue;
          end
          c.lost = 2;
        end
        s = c;
        break;
      end
      if (s == null) begin
        error($sformatf("output beat with no sector in flight (tag %0d)", user[TAG_W-1:0]));
        return;
      end
      if (s.out_data.size() == 0 && s.tag != int'(user[TAG_W-1:0])) begin
        error($sformatf(
              "sector %0d should leave next with tag %0d, its first beat has tag %0d",
              s.seq,
              s.tag,
              user[TAG_W-1:0]
              ));
      end
      s.out_data.push_back(data);
      s.out_keep.push_back(keep);
      s.out_user.push_back(user);
      s.out_last.push_back(last);
      s.out_cycle.push_back(cycle);
      if (last) begin
        s.closed = 1;
        s.close_cycle = cycle;
        s.fifo_full_seen = last_full_cycle >= s.first_cycle;
        out_index++;
        learn_overflow(s);
      end
      advance_model();
      compare_beats(s);
    endfunction

    // The FIFO holds at most one beat while the output has been ready in every cycle since valid
    // was last low. Otherwise at most one beat enters a cycle, and a beat without tlast leaves it.
    function void output_level(longint cycle, bit valid, bit ready, bit last);
      bit drained = last_ready_low <= last_valid_low;
      if (drained) fifo_bound = 1;
      else begin
        fifo_bound = fifo_bound + 1 - int'(fifo_left);
        if (fifo_bound > FIFO_BEATS) fifo_bound = FIFO_BEATS;
      end
      if (fifo_bound >= FIFO_BEATS) last_full_cycle = cycle;

      // Record the stalls
      if (!ready) begin
        if (ready_before) begin
          stall_first.push_back(cycle);
          stall_length.push_back(0);
          stall_drained.push_back(drained);
        end
        stall_length[$]++;
        last_ready_low = cycle;
      end
      if (!valid) last_valid_low = cycle;
      ready_before = ready;
      fifo_left = valid && ready && !last;
    endfunction

    // Expected beats of a sector that did not overflow
    function int expected_beats(jeq_sector s);
      int n = s.res.data.size();
      if (s.res.sync_miss || n == 0) return 1;
      return (n + 3) / 4;
    endfunction

    function void compare_beats(jeq_sector s);
      int total;
      if (!s.modeled) return;
      total = expected_beats(s);
      while (s.checked < s.out_data.size()) begin
        int b = s.checked;
        check_beat(s, b, total);
        s.checked++;
        beats_checked++;
      end
      if (s.closed && s.checked == s.out_data.size() && !s.counted) begin
        s.counted = 1;
        sectors_checked++;
        coverage.sample_sector(s);
        advance_reports();
      end
    endfunction

    function void check_beat(jeq_sector s, int b, int total);
      jeq_sector_result r = s.res;
      logic [M_TUSER_W-1:0] user = s.out_user[b];
      logic [3:0] keep = s.out_keep[b];
      bit last = s.out_last[b];
      int n = r.data.size();
      string where = $sformatf("sector %0d (tag %0d) beat %0d", s.seq, s.tag, b);

      if (int'(user[TAG_W-1:0]) != s.tag)
        error($sformatf("%s: tag %0d, expected %0d", where, user[TAG_W-1:0], s.tag));

      // Closing beat of an overflowed sector
      if (user[FlagOverflow]) begin
        overflow_seen++;
        s.overflowed = 1;
        if (!last || keep != 0 || user[FlagSyncMiss] || user[FlagTruncated] != r.truncated)
          error($sformatf(
                "%s: overflow closing beat keep %b last %b flags %b, expected truncated %0d",
                where,
                keep,
                last,
                user[6:4],
                r.truncated
                ));
        if (r.sync_miss || n == 0)
          error($sformatf("%s: overflow in a sector without data symbols", where));
        if (b > total)
          error($sformatf("%s: overflow closing beat after %0d data beats", where, total));
        if (!s.fifo_full_seen)
          error($sformatf(
                "%s: overflow, but the FIFO cannot have held %0d beats since the first beat",
                where,
                FIFO_BEATS
                ));
        return;
      end

      if (b >= total) begin
        error($sformatf("%s: beyond the %0d expected beats", where, total));
        return;
      end

      if (r.sync_miss || n == 0) begin
        if (keep != 0 || !last || user[FlagSyncMiss] != r.sync_miss ||
            user[FlagTruncated] != r.truncated || user[FlagOverflow])
          error($sformatf(
                "%s: keep %b last %b flags %b, expected an empty beat with miss %0d trunc %0d",
                where,
                keep,
                last,
                user[6:4],
                r.sync_miss,
                r.truncated
                ));
        return;
      end

      begin
        bit want_last = b == total - 1;
        logic [3:0] want_keep = 0;
        for (int j = 0; j < 4; j++) begin
          if (4 * b + j < n) begin
            want_keep[j] = 1;
            if (s.out_data[b][8*j+:8] !== 8'(r.data[4*b+j]))
              error($sformatf(
                    "%s lane %0d (symbol %0d): %0d, expected %0d",
                    where,
                    j,
                    r.sync_pos + 1 + 4 * b + j,
                    signed8(
                        s.out_data[b][8*j+:8]
                    ),
                    r.data[4*b+j]
                    ));
          end
        end
        if (keep != want_keep || last != want_last)
          error($sformatf(
                "%s: keep %b last %b, expected keep %b last %b",
                where,
                keep,
                last,
                want_keep,
                want_last
                ));
        if (user[FlagSyncMiss] || user[FlagOverflow] ||
            user[FlagTruncated] != (want_last && r.truncated))
          error($sformatf(
                "%s: flags %b, expected truncated %0d", where, user[6:4], want_last && r.truncated
                ));
        check_latency(s, b, want_keep);
      end
    endfunction

    // With the output ready and the gate arriving beat after beat, every symbol leaves within
    // the limit of the beat with its group's last tap sample
    function void check_latency(jeq_sector s, int b, logic [3:0] keep);
      longint out_cycle = s.out_cycle[b];
      if (!s.gapless || last_ready_low >= s.first_cycle) return;
      for (int j = 0; j < 4; j++) begin
        if (keep[j]) begin
          int g = s.res.data_group[4*b+j];
          int raw = s.res.last_raw[g];
          int beat = raw < 0 ? 0 : raw / 4;
          longint ref_cycle;
          if (beat >= s.beat_cycle.size()) beat = s.beat_cycle.size() - 1;
          ref_cycle = s.beat_cycle[beat];
          // The closing beat of a cut gate waits for the gate's end as well
          if (s.res.truncated && s.out_last[b] && s.end_cycle > ref_cycle) ref_cycle = s.end_cycle;
          latency_checked++;
          if (out_cycle - ref_cycle > latency_worst) latency_worst = int'(out_cycle - ref_cycle);
          if (out_cycle - ref_cycle > LATENCY_LIMIT)
            error($sformatf(
                  "sector %0d beat %0d lane %0d: left %0d cycles after its last tap sample",
                  s.seq,
                  b,
                  j,
                  out_cycle - ref_cycle
                  ));
        end
      end
    endfunction

    // Register side
    function void apb_complete(longint cycle, bit write, logic [11:0] addr, logic [31:0] wdata,
                               logic [3:0] strb, logic [31:0] rdata, bit slverr);
      int word = int'({addr[11:2], 2'b00});
      bit mapped = rw_slot(
          word
      ) >= 0 || word == RegId || word == RegCmd ||
          (word >= RegSectorCount && word <= RegClampCount) ||
          (word >= RegLastTag && word <= RegFinalPhase) || (word >= RegTap && word < RegTap + 80);
      bit read_only = word == RegId || (word >= RegSectorCount && word <= RegClampCount) ||
          (word >= RegLastTag && word <= RegFinalPhase);
      bit want_error = !mapped || (write && read_only);
      coverage.sample_apb(word, write, want_error);
      if (slverr !== want_error)
        error(
            $sformatf(
            "%s 0x%03h: pslverr %b, expected %b", write ? "write" : "read", word, slverr, want_error
            ));
      if (write) begin
        if (!want_error) apply_write(cycle, word, wdata, strb);
        return;
      end
      if (want_error) begin
        if (rdata !== 0) error($sformatf("read 0x%03h with error returned 0x%08h", word, rdata));
        return;
      end
      check_read(cycle, word, rdata);
    endfunction

    function logic [31:0] byte_mask(logic [3:0] strb);
      logic [31:0] mask;
      for (int i = 0; i < 4; i++) mask[8*i+:8] = {8{strb[i]}};
      return mask;
    endfunction

    function void apply_write(longint cycle, int word, logic [31:0] wdata, logic [3:0] strb);
      logic [31:0] mask = byte_mask(strb);
      int slot = rw_slot(word);
      if (word == RegStatus) begin
        logic [4:0] clear = 5'(wdata & mask);
        commit_reports(cycle);
        if (report_pending(cycle) && (clear & 5'b11101) != 0) reports_uncertain = 1;
        applied.status &= ~clear;
        if (clear[StatusOverflow]) applied.status_open.delete();
        if (clear[StatusLost]) lost_clear_cycle = cycle;
        return;
      end
      if (word == RegCmd) begin
        if (strb[0] && wdata[0]) begin
          commit_reports(cycle);
          if (report_pending(cycle)) reports_uncertain = 1;
          foreach (applied.counts[i]) applied.counts[i] = 0;
          applied.count_open.delete();
          clear_cycle = cycle;
        end
        return;
      end
      if (word >= RegTap) begin
        tap_write_cycle.push_back(cycle);
        tap_write_index.push_back((word - RegTap) / 4);
        tap_write_value.push_back(int'($signed(wdata[19:0])));
        return;
      end
      if (word == RegRatio) ratio_write_cycle.push_back(cycle);
      rw_value[slot] = ((rw_value[slot] & ~mask) | (wdata & mask)) & RwMask[slot];
    endfunction

    // A report comes at most REPORT_LIMIT cycles after the gate's last beat, whatever the output
    // does, or in the cycle a test measured. A read shows it from the next cycle on.
    function bit report_due(jeq_sector s, longint cycle);
      if (s.report_known) return s.report_cycle < cycle;
      return s.end_cycle + REPORT_LIMIT < cycle;
    endfunction

    function bit report_possible(jeq_sector s, longint cycle);
      if (s.report_known) return s.report_cycle < cycle;
      return s.ended && s.end_cycle < cycle;
    endfunction

    // Reports that must have happened by now
    function void commit_reports(longint cycle);
      foreach (sectors[i]) begin
        jeq_sector s = sectors[i];
        if (s.lost == 2 && s.reported && !s_applied(s) && report_due(s, cycle)) apply_report(s);
      end
    endfunction

    function bit s_applied(jeq_sector s);
      return applied_flag.exists(s.seq);
    endfunction

    function void apply_report(jeq_sector s);
      foreach (sectors[i]) begin
        jeq_sector o = sectors[i];
        if (o.seq > s.seq) break;
        if (o.lost == 2 && o.reported && !s_applied(o)) begin
          report_into(applied, o);
          applied_flag[o.seq] = 1;
        end
      end
    endfunction

    // Reports that may or may not have happened by this cycle
    function bit report_pending(longint cycle);
      foreach (sectors[i]) begin
        jeq_sector s = sectors[i];
        if (s.lost != 1 && !s_applied(s) && report_possible(s, cycle)) return 1;
      end
      return 0;
    endfunction

    // OVERFLOW flag of a sector that may have been reported. Its closing beat shows it. Before
    // that the flag is known to be clear when the FIFO cannot have been full since the sector's
    // first beat, because every data beat has entered by the report.
    function bit overflow_known(jeq_sector s, output bit overflow);
      overflow = 0;
      if (s.closed) begin
        overflow = s.out_user[$][FlagOverflow];
        return 1;
      end
      return last_full_cycle < s.first_cycle;
    endfunction

    function void report_into(jeq_reg_state state, jeq_sector s);
      bit overflow;
      bit known = overflow_known(s, overflow);
      state.report(s, known, overflow);
    endfunction

    // Give the flag of a closing beat to the applied state and to the reads that wait for it
    function void learn_overflow(jeq_sector s);
      bit overflow = s.out_user[$][FlagOverflow];
      applied.learn(s, overflow);
      for (int i = 0; i < deferred.size(); i++) begin
        jeq_deferred_read d = deferred[i];
        bit open = 0, matched = 0;
        foreach (d.states[k]) begin
          d.states[k].learn(s, overflow);
          if (d.states[k].open_for(d.word)) open = 1;
          else if (read_matches(d.states[k], d.word, d.rdata, d.lost_known, d.lost_bit))
            matched = 1;
        end
        if (matched) reads_checked++;
        else if (!open)
          error($sformatf(
                "read 0x%03h in cycle %0d: 0x%08h matches no state once the OVERFLOW flags are known",
                d.word,
                d.cycle,
                d.rdata
                ));
        if (matched || !open) begin
          deferred.delete(i);
          i--;
        end
      end
    endfunction

    // Counts that first beats make
    function bit event_value(longint cycle, int word, output logic [31:0] value);
      longint count = 0;
      bit known = 1;
      foreach (sectors[i]) begin
        jeq_sector s = sectors[i];
        if (s.first_cycle >= cycle) break;
        if (word == RegSectorCount && s.first_cycle > clear_cycle) count++;
        if (word == RegLostCount && s.first_cycle > clear_cycle) begin
          if (s.lost == 0) known = 0;
          if (s.lost == 1) count++;
        end
        if (word == RegStatus && s.first_cycle >= lost_clear_cycle) begin
          if (s.lost == 0) known = 0;
          if (s.lost == 1) count++;
        end
      end
      value = word == RegStatus ? 32'(count > 0) : 32'(count);
      return known;
    endfunction

    function bit quiet(longint cycle);
      foreach (sectors[i]) begin
        jeq_sector s = sectors[i];
        if (s.lost == 0 || (s.lost == 2 && !(s.closed && s.modeled))) return 0;
      end
      return current_in == null && cycle - last_activity > REPORT_LAG;
    endfunction

    function void check_read(longint cycle, int word, logic [31:0] rdata);
      logic [31:0] want;
      int slot = rw_slot(word);
      if (word == RegId) want = ID_VALUE;
      else if (word == RegCmd) want = 0;
      else if (word >= RegTap) begin
        if (!quiet(cycle)) begin
          reads_unchecked++;
          return;
        end
        want = 32'(model.taps[(word-RegTap)/4]) & 32'hF_FFFF;
      end else if (word == RegSectorCount || word == RegLostCount) begin
        if (!event_value(cycle, word, want)) begin
          reads_unchecked++;
          return;
        end
      end else if (slot >= 0 && word != RegStatus) want = rw_value[slot];
      else begin
        check_report_read(cycle, word, rdata);
        return;
      end
      reads_checked++;
      if (rdata !== want)
        error($sformatf("read 0x%03h: 0x%08h, expected 0x%08h", word, rdata, want));
    endfunction

    // Registers that reports write, whose cycle the ports do not show: the read must match the
    // state after some number of the reports that may have happened, in order
    function void check_report_read(longint cycle, int word, logic [31:0] rdata);
      jeq_reg_state trial;
      jeq_reg_state open_states[$];
      jeq_sector candidates[$];
      logic [31:0] lost_bit;
      bit lost_known;
      int first = -1;
      bit settled = 0;
      if (reports_uncertain && (word == RegStatus || (word >= RegSectorCount &&
                                                      word <= RegClampCount))) begin
        reads_unchecked++;
        return;
      end
      commit_reports(cycle);
      lost_known = event_value(cycle, RegStatus, lost_bit);
      foreach (sectors[i]) begin
        jeq_sector s = sectors[i];
        if (s.lost == 0) break;
        if (s.lost == 2 && s.reported && !s_applied(s) && report_possible(s, cycle))
          candidates.push_back(s);
      end

      // Try every number of reports, keeping the states that still wait on a flag
      trial = applied.copy();
      for (int k = 0; k <= candidates.size(); k++) begin
        if (read_matches(trial, word, rdata, lost_known, lost_bit)) begin
          if (first < 0) first = k;
          if (!trial.open_for(word)) settled = 1;
          else open_states.push_back(trial.copy());
        end
        if (k < candidates.size()) report_into(trial, candidates[k]);
      end
      if (first < 0) begin
        error($sformatf(
              "read 0x%03h: 0x%08h matches no state between 0x%08h and 0x%08h",
              word,
              rdata,
              applied.value(
                  word
              ),
              trial.value(
                  word
              )
              ));
        return;
      end

      // The fewest reports that match must have happened
      if (first > 0) apply_report(candidates[first-1]);
      if (settled) begin
        reads_checked++;
        return;
      end
      begin
        jeq_deferred_read d = new();
        d.cycle = cycle;
        d.word = word;
        d.rdata = rdata;
        d.lost_known = lost_known;
        d.lost_bit = lost_bit;
        d.states = open_states;
        deferred.push_back(d);
        reads_deferred++;
      end
    endfunction

    // Compare a read with a state. A flag that no closing beat has shown yet is left out, and a
    // count that waits on flags must lie within the range they allow.
    function bit read_matches(jeq_reg_state state, int word, logic [31:0] rdata, bit lost_known,
                              logic [31:0] lost_bit);
      logic [31:0] value = state.value(word);
      logic [31:0] got = rdata;
      if (word == RegStatus) begin
        if (!lost_known) got[StatusLost] = 0;
        else value[StatusLost] = lost_bit[0];
        if (state.open_for(word)) begin
          got[StatusOverflow]   = 0;
          value[StatusOverflow] = 0;
        end
      end
      if (word == RegOverflowCount && state.open_for(word)) begin
        longint most = longint'(value) + state.count_open.size();
        if ($isunknown(got)) return 0;
        return got >= value && longint'(got) <= most;
      end
      return got === value;
    endfunction

    // Sectors left undecided when nothing more leaves were lost
    function void settle();
      foreach (sectors[i]) begin
        jeq_sector s = sectors[i];
        if (s.lost == 0 && s.out_data.size() == 0) begin
          s.lost = 1;
          on_lost(s);
        end
      end
      advance_model();
      foreach (sectors[i]) begin
        jeq_sector s = sectors[i];
        if (s.lost == 2 && s.ended && !s.closed)
          error($sformatf(
                "sector %0d (tag %0d) never closed: %0d beats out", s.seq, s.tag, s.out_data.size()
                ));
      end
      if (deferred.size() > 0) begin
        info($sformatf("%0d reads still wait on a closing beat", deferred.size()));
        reads_unchecked += deferred.size();
        deferred.delete();
      end
    endfunction

    function bit drained(longint cycle);
      foreach (sectors[i]) begin
        jeq_sector s = sectors[i];
        if (s.lost == 2 && !s.closed) return 0;
        if (s.lost == 0 && cycle - last_activity <= REPORT_LAG) return 0;
      end
      return current_in == null && cycle - last_activity > REPORT_LAG;
    endfunction

    function void summary();
      $display("scoreboard: %0d sectors and %0d beats checked, %0d lost, %0d overflowed",
               sectors_checked, beats_checked, lost_seen, overflow_seen);
      $display("scoreboard: %0d register reads checked, %0d left unchecked mid-sector",
               reads_checked, reads_unchecked);
      $display("scoreboard: %0d reads waited on a closing beat for their OVERFLOW flag",
               reads_deferred);
      $display("scoreboard: %0d symbol latencies checked, worst %0d cycles", latency_checked,
               latency_worst);
    endfunction
  endclass

  // Sample source: one stimulus after the other, holding each beat until it is taken
  class jeq_source;
    virtual bhr_jeq_tb_if vif;
    jeq_env env;
    jeq_stim queue[$];
    jeq_stim current;
    int beat;
    int gap_left;
    bit presenting;
    int sent;

    function new(virtual bhr_jeq_tb_if vif, jeq_env env);
      this.vif = vif;
      this.env = env;
    endfunction

    function bit idle();
      return current == null && queue.size() == 0;
    endfunction

    task run();
      vif.s_axis_tvalid <= 0;
      vif.s_axis_tdata  <= 0;
      vif.s_axis_tuser  <= 0;
      vif.s_axis_tlast  <= 0;
      forever begin
        @(negedge vif.clk_i);
        step();
      end
    endtask

    function void step();
      // Move past a beat the block took at the last edge
      if (presenting && env.s_taken) begin
        presenting = 0;
        beat++;
        if (beat == current.beats()) begin
          current = null;
          sent++;
        end
      end
      if (presenting) return;
      if (current == null && queue.size() > 0) begin
        current = queue.pop_front();
        beat = 0;
        gap_left = -1;
      end
      if (current != null && gap_left < 0) gap_left = current.gap_before[beat];
      if (current == null || gap_left > 0) begin
        if (gap_left > 0) gap_left--;
        vif.s_axis_tvalid <= 0;
        vif.s_axis_tdata  <= S_TDATA_W'(env.prng.next());
        vif.s_axis_tlast  <= env.prng.range(0, 1);
        return;
      end
      begin
        logic [S_TDATA_W-1:0] data;
        for (int j = 0; j < 4; j++) begin
          data[8*j+:8] = 8'(current.r1[4*beat+j]);
          data[32+8*j+:8] = 8'(current.r2[4*beat+j]);
        end
        vif.s_axis_tvalid <= 1;
        vif.s_axis_tdata  <= data;
        vif.s_axis_tuser  <= beat == 0 ? TAG_W'(current.tag) : TAG_W'(env.prng.next());
        vif.s_axis_tlast  <= beat == current.beats() - 1;
        presenting = 1;
        gap_left   = -1;
      end
    endfunction
  endclass

  // Output sink with programmable stalls
  class jeq_sink;
    virtual bhr_jeq_tb_if vif;
    jeq_env env;
    int stall_percent;
    int stall_min;
    int stall_max;
    int hold_left;
    int forced[$];
    bit script[$];
    bit parked;

    function new(virtual bhr_jeq_tb_if vif, jeq_env env);
      this.vif = vif;
      this.env = env;
    endfunction

    // Hold tready low for a number of cycles, after any hold already queued
    function void hold(int cycles);
      forced.push_back(cycles);
    endfunction

    task run();
      vif.m_axis_tready <= 1;
      forever begin
        @(negedge vif.clk_i);

        // Follow a script of levels cycle by cycle, then stay low while parked
        if (script.size() > 0) begin
          vif.m_axis_tready <= script.pop_front();
          continue;
        end
        if (parked) begin
          vif.m_axis_tready <= 0;
          continue;
        end

        if (hold_left == 0 && forced.size() > 0) begin
          hold_left = forced.pop_front();
          env.coverage.sample_stall(hold_left);
        end else if (hold_left == 0 && stall_percent > 0 && env.prng.chance(stall_percent)) begin
          hold_left = env.prng.range(stall_min, stall_max);
          env.coverage.sample_stall(hold_left);
        end
        if (hold_left > 0) begin
          hold_left--;
          vif.m_axis_tready <= 0;
        end else vif.m_axis_tready <= 1;
      end
    endtask
  endclass

  // APB4 requester
  class jeq_apb_driver;
    virtual bhr_jeq_tb_if vif;
    jeq_env env;
    jeq_apb_item queue[$];
    int idle_max;
    bit chain;

    function new(virtual bhr_jeq_tb_if vif, jeq_env env);
      this.vif = vif;
      this.env = env;
      idle_max = 2;
    endfunction

    function bit idle();
      return queue.size() == 0;
    endfunction

    task run();
      bit chained = 0;
      vif.psel <= 0;
      vif.penable <= 0;
      vif.pwrite <= 0;
      vif.paddr <= 0;
      vif.pwdata <= 0;
      vif.pstrb <= 0;
      vif.pprot <= 0;
      forever begin
        jeq_apb_item item;
        if (!chained) @(negedge vif.clk_i);
        chained = 0;
        if (queue.size() == 0) continue;
        item = queue[0];
        vif.psel <= 1;
        vif.penable <= 0;
        vif.pwrite <= item.write;
        vif.paddr <= item.addr;
        vif.pwdata <= item.write ? item.wdata : 32'(env.prng.next());
        vif.pstrb <= item.write ? item.strb : 4'(env.prng.next());
        vif.pprot <= 3'(env.prng.next());
        @(negedge vif.clk_i);
        vif.penable <= 1;
        forever begin
          #(SAMPLE_DELAY);
          if (vif.pready === 1'b1 && vif.rst_ni === 1'b1) break;
          @(negedge vif.clk_i);
        end
        item.rdata = vif.prdata;
        item.slverr = vif.pslverr;
        item.complete_cycle = env.cycle;
        @(negedge vif.clk_i);
        item.done = 1;
        void'(queue.pop_front());

        // Chained transfers go from the access phase straight to the next setup phase
        if (chain && queue.size() > 0) begin
          chained = 1;
          continue;
        end
        vif.psel <= 0;
        vif.penable <= 0;
        vif.paddr <= 12'(env.prng.next());
        repeat (env.prng.range(0, idle_max)) @(negedge vif.clk_i);
      end
    endtask

    task access (jeq_apb_item item);
      item.done = 0;
      queue.push_back(item);
      while (!item.done) @(negedge vif.clk_i);
    endtask

    function jeq_apb_item post(bit write, int addr, logic [31:0] data, logic [3:0] strb = 4'hF);
      jeq_apb_item item = new();
      item.write = write;
      item.addr  = 12'(addr);
      item.wdata = data;
      item.strb  = strb;
      item.done  = 0;
      queue.push_back(item);
      return item;
    endfunction
  endclass

  // Port monitor: feeds the scoreboard in cycle order and checks the port rules
  class jeq_monitor;
    virtual bhr_jeq_tb_if vif;
    jeq_env env;
    jeq_scoreboard scoreboard;
    int high_run;
    int apb_wait;
    bit tap_write_waiting;
    longint ready_cycles;
    longint taken_beats;
    longint release_cycle;

    function new(virtual bhr_jeq_tb_if vif, jeq_env env, jeq_scoreboard scoreboard);
      this.vif = vif;
      this.env = env;
      this.scoreboard = scoreboard;
    endfunction

    task run();
      forever begin
        @(negedge vif.clk_i);
        env.cycle++;
        #(SAMPLE_DELAY);
        observe();
      end
    endtask

    function void observe();
      longint cycle = env.cycle;
      bit in_reset;
      env.s_taken = 0;
      if (vif.rst_ni !== 1'b1) begin
        if (high_run != 0 || cycle == 1) begin
          scoreboard.info("reset");
          scoreboard.reset_state(cycle);
        end
        high_run = 0;
      end
      in_reset = vif.rst_ni !== 1'b1 || high_run < RESET_GUARD_CYCLES;
      if (vif.rst_ni === 1'b1 && high_run == RESET_GUARD_CYCLES) release_cycle = cycle;
      if (vif.rst_ni === 1'b1) high_run++;
      env.in_reset = in_reset;

      // Ready and valid levels against reset
      if (in_reset) begin
        if (vif.s_axis_tready !== 1'b0 || vif.pready !== 1'b0 || vif.m_axis_tvalid !== 1'b0)
          scoreboard.error($sformatf(
                           "in reset: s_axis_tready %b pready %b m_axis_tvalid %b",
                           vif.s_axis_tready,
                           vif.pready,
                           vif.m_axis_tvalid
                           ));
        apb_wait = 0;
        return;
      end
      if (vif.s_axis_tready !== 1'b1) scoreboard.error("s_axis_tready low outside reset");
      ready_cycles++;

      // Register accesses first, so that a write meets a first beat of the same cycle
      if (vif.psel === 1'b1 && vif.penable === 1'b1) begin
        if (vif.pready === 1'b1) begin
          scoreboard.apb_complete(cycle, vif.pwrite, vif.paddr, vif.pwdata, vif.pstrb, vif.prdata,
                                  vif.pslverr);
          if (apb_wait > 0 && vif.pwrite && vif.paddr >= RegTap) env.coverage.sample_meeting(4);
          apb_wait = 0;
        end else begin
          apb_wait++;
          if (!(vif.pwrite && vif.paddr >= RegTap))
            scoreboard.error($sformatf("access to 0x%03h waits", vif.paddr));
          else if (apb_wait == TAP_WAIT_LIMIT)
            scoreboard.error($sformatf("TAP write waits over %0d cycles", TAP_WAIT_LIMIT));
        end
      end

      // Sample beats
      if (vif.s_axis_tvalid === 1'b1 && vif.s_axis_tready === 1'b1) begin
        env.s_taken = 1;
        taken_beats++;
        scoreboard.input_beat(cycle, vif.s_axis_tdata, vif.s_axis_tuser, vif.s_axis_tlast);
      end

      // Symbol beats
      scoreboard.output_level(cycle, vif.m_axis_tvalid === 1'b1, vif.m_axis_tready === 1'b1,
                              vif.m_axis_tlast === 1'b1);
      if (vif.m_axis_tvalid === 1'b1 && vif.m_axis_tready === 1'b1) begin
        scoreboard.output_beat(cycle, vif.m_axis_tdata, vif.m_axis_tkeep, vif.m_axis_tuser,
                               vif.m_axis_tlast);
      end
    endfunction
  endclass

  // Testbench components and the steps that tests share
  class jeq_env;
    virtual bhr_jeq_tb_if vif;
    string test_name;
    jeq_prng prng;
    jeq_coverage coverage;
    jeq_scoreboard scoreboard;
    jeq_source source;
    jeq_sink sink;
    jeq_apb_driver apb;
    jeq_monitor monitor;
    longint cycle;
    bit s_taken;
    bit in_reset;
    int next_tag;
    bit freeze;

    function new(virtual bhr_jeq_tb_if vif, string test_name, int unsigned seed);
      this.vif = vif;
      this.test_name = test_name;
      prng = new(seed);
      coverage = new();
      scoreboard = new(this, coverage);
      source = new(vif, this);
      sink = new(vif, this);
      apb = new(vif, this);
      monitor = new(vif, this, scoreboard);
      in_reset = 1;
      freeze = $test$plusargs("FREEZE");
    endfunction

    // Raise the reset input at time 0 and lower it before the first rising edge
    // The design starts from a random state and its flops take the reset only on a falling edge
    // of rst_ni. An input held low from time 0 left that state, and every enable it holds, in
    // place up to the first clock edge.
    task start();
      vif.rst_ni <= 1'b1;
      fork
        #(RESET_FALL_DELAY) vif.rst_ni <= 1'b0;
        source.run();
        sink.run();
        apb.run();
        monitor.run();
      join_none
    endtask

    task apply_reset(int cycles);
      @(negedge vif.clk_i);
      vif.rst_ni <= 0;
      repeat (cycles) @(negedge vif.clk_i);
      vif.rst_ni <= 1;
      repeat (RESET_GUARD_CYCLES + 1) @(negedge vif.clk_i);
    endtask

    task wait_cycles(int cycles);
      repeat (cycles) @(negedge vif.clk_i);
    endtask

    // Step to just after the falling edge that starts a cycle, where drivers can be set up for
    // the next cycle without racing them
    task next_cycle();
      @(negedge vif.clk_i);
      #1;
    endtask

    task until_cycle(longint target);
      if (cycle >= target) scoreboard.error($sformatf("cycle %0d has already begun", target));
      while (cycle < target) next_cycle();
    endtask

    task write(int addr, logic [31:0] data, logic [3:0] strb = 4'hF);
      jeq_apb_item item = new();
      item.write = 1;
      item.addr  = 12'(addr);
      item.wdata = data;
      item.strb  = strb;
      apb.access(item);
    endtask

    task read(int addr, output logic [31:0] data);
      jeq_apb_item item = new();
      item.write = 0;
      item.addr  = 12'(addr);
      apb.access(item);
      data = item.rdata;
    endtask

    function int take_tag();
      int tag = next_tag;
      next_tag = (next_tag + 1) % 16;
      return tag;
    endfunction

    // Settings that most tests start from: a mark the preamble cannot imitate, short data
    task program_common(int data_len = 512);
      write(RegSyncPattern, 32'h0000_B38F);
      write(RegSyncCtrl, 32'h0040_0110);
      write(RegDataLen, data_len);
      write(RegLoopGain, 32'h0605_0404);
      if (freeze) write(RegCtrl, 32'h1);
    endtask

    // Plan of a gate that matches the programmed registers
    function jeq_plan plan();
      jeq_plan p = new();
      logic [31:0] target = scoreboard.reg_value(RegTarget);
      logic [31:0] skew = scoreboard.reg_value(RegSkew);
      logic [31:0] sync = scoreboard.reg_value(RegSyncCtrl);
      int acq = scoreboard.reg_value(RegLoopLen);
      int len = sync[5:0];
      p.tag = take_tag();
      p.spb = 1.0 + real'(scoreboard.reg_value(RegRatio)) / 16777216.0;
      p.offset = 0.5 + prng.uniform();
      p.g = '{
          jeq_scoreboard::signed8(target[7:0]),
          jeq_scoreboard::signed8(target[15:8]),
          jeq_scoreboard::signed8(target[23:16])
      };
      p.r1_delay = skew[5:0];
      p.r2_delay = skew[13:8];
      p.r2_frac = skew[21:16];
      if (acq < ACQ_MIN) acq = ACQ_MIN;
      p.preamble_bits = 4 * acq + 16;
      p.pattern = scoreboard.reg_value(RegSyncPattern);
      p.sync_len = len < SYNC_MIN ? SYNC_MIN : (len > SYNC_MAX ? SYNC_MAX : len);
      p.data_bits = scoreboard.reg_value(RegDataLen);
      return p;
    endfunction

    // Beats after which the written symbol k has been sampled
    static function int beats_to_symbol(jeq_plan p, int k);
      return int'((p.offset + real'(k) * p.spb) / 4.0) + 1;
    endfunction

    function void send(jeq_stim stim);
      source.queue.push_back(stim);
    endfunction

    function void send_plan(jeq_plan p);
      send(jeq_channel::write(p, prng));
    endfunction

    function void send_noise(int beats);
      send(jeq_channel::noise_gate(take_tag(), beats, prng));
    endfunction

    task wait_sent();
      while (!source.idle()) @(negedge vif.clk_i);
    endtask

    // Wait until every sector has left and been reported
    task drain();
      longint start_cycle = cycle;
      wait_sent();
      while (!apb.idle()) @(negedge vif.clk_i);
      while (!scoreboard.drained(
          cycle
      )) begin
        @(negedge vif.clk_i);
        if (cycle - start_cycle > DRAIN_LIMIT) begin
          scoreboard.error("the block did not drain");
          break;
        end
      end
      scoreboard.settle();
    endtask

    // What the testbench still waits for, for the watchdog's message
    function void show_waits();
      int open = 0;
      jeq_sector first_open;
      if (apb.queue.size() > 0)
        $display(
            "watchdog: %0d register accesses queued, the oldest a %0s of 0x%03h, pready %b",
            apb.queue.size(),
            apb.queue[0].write ? "write" : "read",
            apb.queue[0].addr,
            vif.pready
        );
      if (!source.idle())
        $display(
            "watchdog: the source holds beat %0d of its gate, %0d more gates queued",
            source.beat,
            source.queue.size()
        );
      foreach (scoreboard.sectors[i]) begin
        jeq_sector s = scoreboard.sectors[i];
        if (s.lost != 1 && !s.closed) begin
          if (open == 0) first_open = s;
          open++;
        end
      end
      if (open > 0)
        $display(
            "watchdog: %0d sectors not closed, the oldest sector %0d with %0d beats out",
            open,
            first_open.seq,
            first_open.out_data.size()
        );
      $display("watchdog: output ready %b, parked %b, hold %0d cycles", vif.m_axis_tready,
               sink.parked, sink.hold_left);
    endfunction

    // Read every register and tap; the scoreboard compares each read
    task read_all();
      logic [31:0] data;
      read(RegId, data);
      foreach (RwAddr[i]) read(RwAddr[i], data);
      read(RegCmd, data);
      for (int a = RegSectorCount; a <= RegClampCount; a += 4) read(a, data);
      for (int a = RegLastTag; a <= RegFinalPhase; a += 4) read(a, data);
      for (int i = 0; i < NUM_TAPS; i++) read(RegTap + 4 * i, data);
    endtask
  endclass

  // Base test: reset, the test's body, then drain and read everything back
  virtual class jeq_test;
    jeq_env env;
    string name;
    int min_sectors;

    // Cycles the run may take, about four times the longest run measured over the seeds
    longint cycle_budget;

    function void setup(virtual bhr_jeq_tb_if vif, string name, int unsigned seed);
      this.name = name;
      env = new(vif, name, seed);
      min_sectors = 1;
      cycle_budget = DEFAULT_CYCLE_BUDGET;
    endfunction

    pure virtual task body();

    task run();
      $display("test %s: start", name);
      env.start();
      start_watchdog();
      env.apply_reset(4);
      body();
      env.drain();
      env.read_all();
      finish();
    endtask

    // End the run as failed once it passes its cycle budget, so that a block that stops
    // answering fails in the simulator and not at the wall-clock limit. The budget is read in
    // every cycle, so that body() can set it before its first wait.
    task start_watchdog();
      fork
        begin
          longint spent = 0;
          while (spent < cycle_budget) begin
            @(negedge env.vif.clk_i);
            spent++;
          end
          $display("watchdog: test %s ran past its budget of %0d cycles", name, cycle_budget);
          env.show_waits();
          env.scoreboard.error($sformatf("the test ran past its budget of %0d cycles", cycle_budget
                               ));
          finish();
          $finish;
        end
      join_none
    endtask

    task finish();
      $display("test %s: %0d cycles", name, env.cycle);
      env.scoreboard.summary();
      if (env.scoreboard.sectors_checked < min_sectors)
        env.scoreboard.error($sformatf(
                             "only %0d sectors were checked, the test needs %0d",
                             env.scoreboard.sectors_checked,
                             min_sectors
                             ));
      if (env.scoreboard.errors == 0) $display("TEST PASSED");
      else begin
        $display("%0d errors", env.scoreboard.errors);
        $display("TEST FAILED");
      end
    endtask

    // Expect the model to find the mark in a sector, for tests whose point needs it
    function void expect_found(int seq);
      jeq_sector s;
      if (seq >= env.scoreboard.sectors.size()) begin
        env.scoreboard.error($sformatf("sector %0d never started", seq));
        return;
      end
      s = env.scoreboard.sectors[seq];
      if (!s.modeled || !s.res.found)
        env.scoreboard.error($sformatf("sector %0d: the model found no mark", seq));
    endfunction

    // Check LOST_COUNT and STATUS.LOST against one expected lost sector or none
    task expect_lost_registers(bit expect_lost);
      logic [31:0] data;
      env.read(RegLostCount, data);
      if (data != 32'(expect_lost))
        env.scoreboard.error($sformatf("LOST_COUNT %0d, expected %0d", data, expect_lost));
      env.read(RegStatus, data);
      if (data[StatusLost] != expect_lost)
        env.scoreboard.error($sformatf(
                             "STATUS.LOST %0d, expected %0d", data[StatusLost], expect_lost));
    endtask
  endclass

  // A few ordinary sectors
  class jeq_test_smoke extends jeq_test;
    virtual task body();
      min_sectors  = 3;
      cycle_budget = 5000;
      env.program_common(512);
      for (int i = 0; i < 3; i++) env.send_plan(env.plan());
      env.drain();
      for (int i = 0; i < 3; i++) expect_found(i);
    endtask
  endclass

  // Gates of one beat up to whole sectors
  class jeq_test_sector_lengths extends jeq_test;
    virtual task body();
      int lengths[] = '{1, 2, 3, 5, 8, 17, 30, 70};
      min_sectors  = 14;
      cycle_budget = 14000;
      env.program_common(300);
      foreach (lengths[i]) env.send_noise(lengths[i]);
      for (int i = 0; i < 6; i++) begin
        jeq_plan p;
        env.write(RegDataLen, env.prng.range(1, 1500));
        p = env.plan();
        p.gap_percent = i % 2 == 0 ? 0 : 10;
        p.gap_max = 3;
        env.send_plan(p);
        env.wait_sent();
      end
    endtask
  endclass

  // One sector of the longest data length, at a ratio near nominal
  class jeq_test_full_length extends jeq_test;
    virtual task body();
      jeq_plan p;
      min_sectors  = 2;
      cycle_budget = 90000;
      env.program_common(DATA_LEN_MAX);
      env.write(RegRatio, ratio_of(1.0 + NominalRatio / 16777216.0 + 0.0005));
      p = env.plan();
      p.spb = 1.0 + NominalRatio / 16777216.0;
      p.data_bits = DATA_LEN_MAX;
      env.send_plan(p);
      env.send_plan(env.plan());
      env.drain();
      expect_found(0);
    endtask
  endclass

  // Read gates that end in acquisition, in the sync search and in the data
  class jeq_test_gate_ends extends jeq_test;
    virtual task body();
      min_sectors  = 9;
      cycle_budget = 6000;
      env.program_common(600);
      for (int i = 0; i < 9; i++) begin
        jeq_plan p = env.plan();
        int symbol;
        case (i % 3)
          0: symbol = env.prng.range(20, 4 * 64 - 8);
          1: symbol = p.preamble_bits + env.prng.range(-20, 40);
          default: symbol = p.preamble_bits + p.sync_len + env.prng.range(30, 560);
        endcase
        p.beats = env.beats_to_symbol(p, symbol);
        env.send_plan(p);
      end
    endtask
  endclass

  // The mark at each lane offset, and at the last position of the window
  class jeq_test_sync_lanes extends jeq_test;
    virtual task body();
      min_sectors  = 9;
      cycle_budget = 9000;
      env.program_common(200);
      for (int i = 0; i < 8; i++) begin
        jeq_plan p = env.plan();
        p.preamble_bits += i;
        env.send_plan(p);
      end
      env.drain();

      // Predict the sync position on a copy of the model, then end the window there
      begin
        jeq_plan p;
        jeq_stim stim;
        jeq_model probe = new();
        jeq_sector_result r;
        model_cfg_t cfg;
        int window;
        env.write(RegSyncCtrl, 32'h03FF_0110);
        p = env.plan();
        stim = jeq_channel::write(p, env.prng);
        probe.carry_valid = env.scoreboard.model.carry_valid;
        probe.carry_freq = env.scoreboard.model.carry_freq;
        probe.taps = env.scoreboard.model.taps;
        cfg = env.scoreboard.capture(stim.tag);
        r = probe.run_sector(cfg, stim.r1, stim.r2);
        if (!r.found) env.scoreboard.error("the probe found no mark");
        window = r.sync_pos - 4 * 64 - 16 + 2;
        env.write(RegSyncCtrl, 32'h0000_0110 | (window << 16));
        env.send(stim);
        env.drain();
        if (env.scoreboard.sectors[$].res.sync_pos != r.sync_pos ||
            !env.scoreboard.sectors[$].res.found)
          env.scoreboard.error("the mark did not end at the window's last position");
      end
    endtask
  endclass

  // Both ends of the supported ratio, with the frequency offset of either sign
  class jeq_test_ratio_ends extends jeq_test;
    virtual task body();
      real ends[] = '{1.005, 1.24375};
      real offsets[] = '{0.002, -0.002, 0.0};
      min_sectors  = 11;
      cycle_budget = 12000;
      env.program_common(400);
      foreach (ends[i]) begin
        foreach (offsets[k]) begin
          jeq_plan p;
          env.write(RegRatio, ratio_of(ends[i]));
          p = env.plan();
          p.spb = ends[i] * (1.0 + offsets[k]);
          env.send_plan(p);
          env.wait_sent();
        end
      end
      // Both clamps, with the gate read faster and slower than the NCO can follow
      env.write(RegRatio, 32'h0);
      begin
        jeq_plan p = env.plan();
        p.spb = 0.998;
        env.send_plan(p);
        env.wait_sent();
      end
      env.write(RegRatio, 32'h007F_FFFF);
      begin
        jeq_plan p = env.plan();
        p.spb = 1.25 * 1.002;
        env.send_plan(p);
        env.wait_sent();
      end
      // Frequencies just inside both ends, where only the advance reaches the clamp
      env.write(RegRatio, 32'h003F_FFF0);
      begin
        jeq_plan p = env.plan();
        p.spb = 1.2499;
        env.send_plan(p);
        env.wait_sent();
      end
      env.write(RegRatio, 32'h0000_0010);
      begin
        jeq_plan p = env.plan();
        p.spb = 1.0001;
        env.send_plan(p);
        env.wait_sent();
      end
      // A full proportional step with no integral one, which only the advance clamp bounds
      env.write(RegRatio, ratio_of(1.0 + NominalRatio / 16777216.0));
      env.write(RegLoopGain, 32'h1F00_1F00);
      env.send_plan(env.plan());
      env.drain();
      for (int i = 6; i < 11; i++) begin
        if (!env.scoreboard.sectors[i].res.clamp)
          env.scoreboard.error($sformatf("sector %0d did not reach the clamp", i));
      end
    endtask
  endclass

  // Integer skews of 0 and 63 on each reader, and fractional skew
  class jeq_test_skew extends jeq_test;
    virtual task body();
      logic [31:0] skews[] = '{
          32'h0000_003F,
          32'h0000_3F00,
          32'h0011_0000,
          32'h0029_2805,
          32'h003F_3F3F,
          32'h0
      };
      min_sectors  = 6;
      cycle_budget = 6500;
      env.program_common(300);
      foreach (skews[i]) begin
        env.write(RegSkew, skews[i]);
        env.send_plan(env.plan());
        env.wait_sent();
      end
    endtask
  endclass

  // Output stalls from one beat to thousands, with one-beat gates arriving meanwhile
  class jeq_test_stall_lost extends jeq_test;
    virtual task body();
      int stalls[] = '{1, 8, 63, 64, 65, 66, 200, 3000};
      min_sectors  = 10;
      cycle_budget = 38000;
      env.program_common(1200);
      foreach (stalls[i]) begin
        jeq_plan p = env.plan();
        env.send_plan(p);
        // Stall during the data, then send one-beat gates into the stall
        env.wait_cycles(env.beats_to_symbol(p, p.preamble_bits + 200));
        env.sink.hold(stalls[i]);
        env.wait_sent();
        for (int k = 0; k < (stalls[i] > 100 ? 24 : 3); k++) env.send_noise(1);
        env.wait_sent();
        env.wait_cycles(stalls[i]);
        env.drain();
      end
      if (env.scoreboard.lost_seen == 0) env.scoreboard.error("no sector was lost");
      if (env.scoreboard.overflow_seen == 0) env.scoreboard.error("no sector overflowed");
    endtask
  endclass

  // Output stalls of the longest lossless length during the data, at the lowest supported ratio,
  // where a group is placed in nearly every cycle, and at the reset ratio
  class jeq_test_stall_64_low_ratio extends jeq_test;
    localparam int LowRatio = 83886;
    localparam int DataLen = 1200;

    virtual task body();
      int offsets[] = '{100, 200, 150, 125, 175, 110};
      int low_sectors = 4;
      logic [31:0] data;
      min_sectors  = offsets.size();
      cycle_budget = 12000;
      env.program_common(DataLen);
      foreach (offsets[i]) begin
        jeq_sector s;
        longint wait_start;
        if (i == 0) env.write(RegRatio, LowRatio);
        if (i == low_sectors) env.write(RegRatio, RwReset[2]);
        env.send_plan(env.plan());

        // Wait for the sector's first output beat
        wait_start = env.cycle;
        while (env.scoreboard.sectors.size() <= i || env.scoreboard.sectors[i].out_data.size() == 0)
        begin
          env.next_cycle();
          if (env.cycle - wait_start > 5000) break;
        end
        if (env.scoreboard.sectors.size() <= i ||
            env.scoreboard.sectors[i].out_data.size() == 0) begin
          env.scoreboard.error($sformatf("sector %0d sent no beat", i));
          break;
        end
        s = env.scoreboard.sectors[i];

        // Stall from the given cycle after that beat
        env.until_cycle(s.out_cycle[0] + offsets[i] - 1);
        env.sink.hold(LOSSLESS_STALL);
        $display("sector %0d: output stalled for %0d cycles from cycle %0d", i, LOSSLESS_STALL,
                 env.cycle + 1);
        env.wait_sent();
      end
      env.drain();

      // Each stall began with the FIFO drained, at its offset, and lasted exactly the limit
      if (env.scoreboard.stall_first.size() != offsets.size())
        env.scoreboard.error(
            $sformatf("%0d stalls seen, %0d made", env.scoreboard.stall_first.size(), offsets.size()
            ));
      foreach (env.scoreboard.stall_first[k]) begin
        jeq_sector s;
        if (k >= offsets.size() || k >= env.scoreboard.sectors.size()) break;
        s = env.scoreboard.sectors[k];
        if (env.scoreboard.stall_length[k] != LOSSLESS_STALL)
          env.scoreboard.error($sformatf(
                               "stall %0d lasted %0d cycles", k, env.scoreboard.stall_length[k]));
        if (!env.scoreboard.stall_drained[k])
          env.scoreboard.error(
              $sformatf(
              "stall %0d began while the output had been stalled since valid was last low", k));
        if (s.out_cycle.size() == 0 || env.scoreboard.stall_first[k] - s.out_cycle[0] != offsets[k])
          env.scoreboard.error($sformatf(
                               "stall %0d did not begin %0d cycles into the data", k, offsets[k]));
      end

      // Every sector found its mark and delivered every data symbol without a flag
      foreach (offsets[k]) begin
        jeq_sector s;
        logic [2:0] flags;
        expect_found(k);
        if (k >= env.scoreboard.sectors.size()) break;
        s = env.scoreboard.sectors[k];
        flags = s.out_user.size() > 0 ? s.out_user[$][6:4] : 3'b000;
        if (!s.modeled || !s.closed || s.overflowed || s.res.data.size() != DataLen ||
            s.out_data.size() != DataLen / 4 || flags != 0)
          env.scoreboard.error($sformatf(
                               "sector %0d: %0d beats with flags %b, %0d without a flag expected",
                               k,
                               s.out_data.size(),
                               flags,
                               DataLen / 4
                               ));
      end
      env.read(RegOverflowCount, data);
      if (data != 0) env.scoreboard.error($sformatf("OVERFLOW_COUNT is %0d", data));
      env.read(RegStatus, data);
      if (data[StatusOverflow]) env.scoreboard.error("STATUS.OVERFLOW is set");
    endtask
  endclass

  // A slot freed by the take of its sector's closing beat, when every sector was reported first
  class jeq_test_slot_free_taken_last extends jeq_test;
    localparam int ReportWait = 60;

    // Sixteen one-beat gates back to back behind a parked output, the output ready in one cycle
    // X only, ReportWait cycles after the last gate, and a one-beat gate whose first beat comes
    // in X + after
    task scenario(int after, bit expect_lost);
      jeq_stim   probe;
      jeq_sector s;
      longint start, take;
      logic [31:0] data;
      int last_tag;
      $display("scenario: first beat %0d cycles after the take of the oldest closing beat", after);
      env.apply_reset(3);
      env.program_common();

      // Queue the gates and the output levels from the next cycle on
      env.next_cycle();
      start = env.cycle;
      take  = start + SLOTS + ReportWait;
      for (int i = 0; i < SLOTS; i++) env.send_noise(1);
      last_tag = (env.next_tag + 15) % 16;
      probe = jeq_channel::noise_gate(env.take_tag(), 1, env.prng);
      probe.gap_before[0] = ReportWait - 1 + after;
      env.send(probe);
      repeat (take - start - 1) env.sink.script.push_back(0);
      env.sink.script.push_back(1);
      env.sink.parked = 1;

      // Every gate has been reported well before X
      env.until_cycle(start + SLOTS + 40);
      env.read(RegLastTag, data);
      if (data != (32'h100 | 32'(last_tag)))
        env.scoreboard.error(
            $sformatf("LAST_TAG 0x%03h before X, the last gate has tag %0d", data, last_tag));
      env.read(RegTruncatedCount, data);
      if (data != SLOTS)
        env.scoreboard.error($sformatf("TRUNCATED_COUNT %0d before X, %0d gates sent", data, SLOTS
                             ));
      if (env.cycle >= take) env.scoreboard.error("the reads of the reports ran into X");

      // The oldest closing beat left in X alone, and the probe came when planned
      env.until_cycle(take + 3);
      if (env.scoreboard.sectors.size() != SLOTS + 1) begin
        env.scoreboard.error($sformatf("%0d sectors started", env.scoreboard.sectors.size()));
        return;
      end
      s = env.scoreboard.sectors[0];
      if (s.out_cycle.size() != 1 || s.out_cycle[0] != take)
        env.scoreboard.error($sformatf(
                             "the oldest sector's closing beat was not taken in cycle %0d", take));
      for (int i = 1; i < SLOTS; i++) begin
        if (env.scoreboard.sectors[i].out_data.size() != 0)
          env.scoreboard.error($sformatf("sector %0d left while the output was parked", i));
      end
      s = env.scoreboard.sectors[SLOTS];
      if (s.first_cycle != take + after)
        env.scoreboard.error($sformatf(
                             "the probe came in cycle %0d, not %0d", s.first_cycle, take + after));

      // Release the output, then check the probe's fate at the ports
      env.sink.parked = 0;
      env.drain();
      expect_lost_registers(expect_lost);
      env.read(RegSectorCount, data);
      if (data != SLOTS + 1)
        env.scoreboard.error($sformatf("SECTOR_COUNT %0d, expected %0d", data, SLOTS + 1));
      if (expect_lost && (s.lost != 1 || s.out_data.size() != 0))
        env.scoreboard.error("the probe that came while sixteen slots were held was not lost");
      if (!expect_lost && (s.lost != 2 || !s.closed))
        env.scoreboard.error("the probe that came after the take was not processed");
    endtask

    virtual task body();
      min_sectors  = 2 * SLOTS + 1;
      cycle_budget = 5000;
      scenario(1, 0);
      scenario(0, 1);
    endtask
  endclass

  // A slot freed by its sector's report, when its closing beat was taken first
  class jeq_test_slot_free_report_last extends jeq_test;
    localparam int DataLen = 16;
    localparam int Polls = 24;
    jeq_stim sector_stim;
    int report_offset;

    // One run from reset: a sector whose data field ends early, its output taken while the gate
    // runs on, fifteen one-beat gates right behind it with the output parked from the gate's last
    // beat, and a one-beat probe probe_at cycles after the sector's first beat (none when 0).
    // LAST_TAG is read in every other cycle from poll_at cycles after that first beat, and the
    // reads before the report return the reset value.
    task scenario(int probe_at, int poll_at, int polls, bit expect_lost, output int last_old,
                  output int first_new);
      jeq_stim probe;
      jeq_apb_item items[$];
      jeq_sector s;
      longint start, first, gate_end;
      logic [31:0] data;
      int beats = sector_stim.beats();
      last_old  = -1;
      first_new = -1;
      $display("scenario: probe %0d, reads from %0d cycles after the first beat", probe_at,
               poll_at);
      env.apply_reset(3);
      env.program_common(DataLen);

      // Queue the sector, the gates, the probe and the output levels from the next cycle on
      env.next_cycle();
      start = env.cycle;
      first = start + 1;
      gate_end = first + beats - 1;
      env.send(sector_stim);
      for (int i = 0; i < SLOTS - 1; i++) env.send_noise(1);
      if (probe_at > 0) begin
        probe = jeq_channel::noise_gate(env.take_tag(), 1, env.prng);
        probe.gap_before[0] = int'(first + probe_at - gate_end - SLOTS);
        env.send(probe);
      end
      repeat (gate_end - 1 - start) env.sink.script.push_back(1);
      env.sink.parked = 1;

      // Give the scoreboard the report's cycle once it has been measured
      env.until_cycle(first + 1);
      s = env.scoreboard.sectors.size() > 0 ? env.scoreboard.sectors[0] : null;
      if (env.scoreboard.sectors.size() != 1 || s.first_cycle != first) begin
        env.scoreboard.error("the sector did not start when planned");
        return;
      end
      if (report_offset > 0) begin
        s.report_known = 1;
        s.report_cycle = first + report_offset;
      end

      // Read LAST_TAG in every other cycle
      env.until_cycle(first + poll_at - 2);
      env.apb.chain = 1;
      for (int i = 0; i < polls; i++) items.push_back(env.apb.post(0, RegLastTag, 0));
      while (!items[$].done) env.next_cycle();
      env.apb.chain = 0;
      foreach (items[i]) begin
        int offset = int'(items[i].complete_cycle - first);
        bit shown = items[i].rdata[8];
        if (offset != poll_at + 2 * i)
          env.scoreboard.error($sformatf(
                               "read %0d completed %0d cycles after the first beat, not %0d",
                               i,
                               offset,
                               poll_at + 2 * i
                               ));
        if (!shown) last_old = offset;
        if (shown && first_new < 0) first_new = offset;
        if (report_offset > 0 && shown != (offset > report_offset))
          env.scoreboard.error($sformatf(
                               "LAST_TAG %0s the report %0d cycles after the first beat",
                               shown ? "shows" : "does not show",
                               offset
                               ));
      end

      // The sector's output was taken before the gate ended
      s = env.scoreboard.sectors[0];
      if (!s.closed || s.close_cycle >= gate_end)
        env.scoreboard.error("the sector's last output beat was not taken before its gate ended");
      if (probe_at > 0) begin
        while (env.cycle < first + probe_at + 2) env.next_cycle();
        if (env.scoreboard.sectors.size() != SLOTS + 1 ||
            env.scoreboard.sectors[SLOTS].first_cycle != first + probe_at)
          env.scoreboard.error("the probe did not come when planned");
      end

      // Release the output and check the probe's fate at the ports
      env.sink.parked = 0;
      env.drain();
      expect_found(0);
      if (probe_at > 0) begin
        s = env.scoreboard.sectors[SLOTS];
        expect_lost_registers(expect_lost);
        if (expect_lost && (s.lost != 1 || s.out_data.size() != 0))
          env.scoreboard.error("the probe in the cycle of the report was not lost");
        if (!expect_lost && (s.lost != 2 || !s.closed))
          env.scoreboard.error("the probe in the cycle after the report was not processed");
      end
    endtask

    virtual task body();
      jeq_plan p;
      int old_even, new_even, old_odd, new_odd, beats, unused_old, unused_new;
      min_sectors  = 4 * SLOTS;
      cycle_budget = 11000;
      env.program_common(DataLen);
      p = env.plan();
      p.data_bits = 400;
      sector_stim = jeq_channel::write(p, env.prng);
      beats = sector_stim.beats();

      // Find the report's cycle from reads in even and then in odd cycles
      report_offset = 0;
      scenario(0, beats, Polls, 0, old_even, new_even);
      scenario(0, beats + 1, Polls, 0, old_odd, new_odd);
      report_offset = old_even > old_odd ? old_even : old_odd;
      if ((new_even < new_odd ? new_even : new_odd) != report_offset + 1 || report_offset < 0) begin
        env.scoreboard.error($sformatf(
                             "no single report cycle: last old %0d and %0d, first new %0d and %0d",
                             old_even,
                             old_odd,
                             new_even,
                             new_odd
                             ));
        return;
      end
      $display("report %0d cycles after the first beat, %0d after the gate's last beat",
               report_offset, report_offset - (beats - 1));
      if (report_offset > beats - 1 + REPORT_LIMIT)
        env.scoreboard.error("the report came later than the specification allows");
      if (report_offset < beats - 1 + SLOTS) begin
        env.scoreboard.error("the report came too soon for fifteen one-beat gates before it");
        return;
      end

      // A first beat in the report's cycle is lost, and one in the next cycle takes the slot
      scenario(report_offset, report_offset - 2, 3, 1, unused_old, unused_new);
      scenario(report_offset + 1, report_offset - 1, 3, 0, unused_old, unused_new);
    endtask
  endclass

  // Sectors back to back with the output always ready: a beat every cycle
  class jeq_test_back_to_back extends jeq_test;
    virtual task body();
      longint first, beats_before;
      min_sectors  = 6;
      cycle_budget = 7500;
      env.program_common(500);
      for (int i = 0; i < 6; i++) env.send_plan(env.plan());
      @(negedge env.vif.clk_i);
      first = env.cycle;
      beats_before = env.monitor.taken_beats;
      env.wait_sent();
      begin
        longint cycles = env.cycle - first;
        longint beats = env.monitor.taken_beats - beats_before;
        $display("throughput: %0d beats in %0d cycles", beats, cycles);
        if (beats < cycles - 1)
          env.scoreboard.error($sformatf("%0d beats taken in %0d cycles", beats, cycles));
      end
      env.drain();
      if (env.scoreboard.latency_checked == 0) env.scoreboard.error("no latency was measured");
    endtask
  endclass

  // Latency of every data symbol with the output ready
  class jeq_test_latency extends jeq_test;
    virtual task body();
      min_sectors  = 4;
      cycle_budget = 7000;
      env.program_common(800);
      for (int i = 0; i < 4; i++) begin
        jeq_plan p = env.plan();
        if (i == 3) p.beats = env.beats_to_symbol(p, p.preamble_bits + 16 + 400);
        env.send_plan(p);
        env.wait_sent();
        env.wait_cycles(env.prng.range(0, 40));
      end
      env.drain();
      if (env.scoreboard.latency_checked < 2000)
        env.scoreboard.error($sformatf("only %0d latencies measured", env.scoreboard.latency_checked
                             ));
    endtask
  endclass

  // Writes of taps, ratio and gains while sectors run take effect from the next sector
  class jeq_test_apb_during extends jeq_test;
    virtual task body();
      min_sectors  = 8;
      cycle_budget = 14000;
      env.program_common(700);
      env.write(RegLms, 32'h0000_0404);
      for (int i = 0; i < 8; i++) begin
        jeq_plan p = env.plan();
        env.send_plan(p);
        env.wait_cycles(env.prng.range(10, 300));
        for (int k = 0; k < 6; k++) begin
          int tap = env.prng.range(0, 19);
          case (env.prng.range(
              0, 3
          ))
            0: env.write(RegTap + 4 * tap, 32'(env.prng.range(-20000, 20000)));
            1:
            env.write(RegLoopGain, {
                      3'd0,
                      5'(env.prng.range(5, 7)),
                      3'd0,
                      5'(env.prng.range(4, 6)),
                      3'd0,
                      5'(env.prng.range(3, 5)),
                      3'd0,
                      5'(env.prng.range(3, 5))
                      });
            2:
            env.write(RegRatio, ratio_of(
                      1.0 + NominalRatio / 16777216.0 + env.prng.range(-20, 20) * 0.0001));
            default:
            env.write(RegLms, {20'd0, 4'(env.prng.range(3, 5)), 3'd0, 5'(env.prng.range(0, 6))});
          endcase
          env.wait_cycles(env.prng.range(0, 50));
        end
        // Several TAP writes in a row to make one wait for its set to start
        if (i == 5) begin
          for (int k = 0; k < 6; k++) begin
            env.send_noise(1);
            env.write(RegTap + 4 * env.prng.range(0, 19), 32'(env.prng.range(-9000, 9000)));
          end
        end
        env.wait_sent();
      end
    endtask
  endclass

  // Frequency carry on and off, and a sector at the clamp followed by a normal one
  class jeq_test_freq_carry extends jeq_test;
    virtual task body();
      jeq_plan p;
      real nominal = 1.0 + NominalRatio / 16777216.0;
      min_sectors  = 7;
      cycle_budget = 16000;
      env.program_common(1500);
      // Carry between sectors read at a small offset
      for (int i = 0; i < 3; i++) begin
        p = env.plan();
        p.spb = nominal * 1.001;
        env.send_plan(p);
      end
      env.wait_sent();
      // A RATIO write cancels the carry
      env.write(RegRatio, ratio_of(nominal));
      env.coverage.sample_meeting(5);
      p = env.plan();
      p.spb = nominal * 1.001;
      env.send_plan(p);
      env.wait_sent();
      // Start at the top of the frequency range with the gate read slower still, so that the
      // loop reaches the clamp, then a normal sector must find its mark
      env.write(RegRatio, 32'h007F_FFFF);
      p = env.plan();
      p.spb = 1.26;
      env.send_plan(p);
      env.wait_sent();
      env.write(RegRatio, ratio_of(nominal));
      p = env.plan();
      env.send_plan(p);
      p = env.plan();
      env.send_plan(p);
      env.drain();
      for (int i = 0; i < 3; i++) expect_found(i);
      if (!env.scoreboard.sectors[1].res.carried_in) env.scoreboard.error("no frequency carried");
      if (env.scoreboard.sectors[3].res.carried_in)
        env.scoreboard.error("a frequency was carried over a RATIO write");
      if (!env.scoreboard.sectors[4].res.clamp) env.scoreboard.error("the loop reached no clamp");
      expect_found(5);
      expect_found(6);
    endtask
  endclass

  // Acquisition lengths around the switch from the acquisition to the tracking delay
  class jeq_test_mode_switch extends jeq_test;
    virtual task body();
      int lengths[] = '{24, 25, 30, 33, 34, 35, 38, 39, 48, 96};
      min_sectors  = 10;
      cycle_budget = 9500;
      env.program_common(400);
      foreach (lengths[i]) begin
        env.write(RegLoopLen, lengths[i]);
        env.send_plan(env.plan());
        env.wait_sent();
      end
    endtask
  endclass

  // Asymmetric targets, against a symmetric one
  class jeq_test_asym_targets extends jeq_test;
    virtual task body();
      logic [31:0] targets[] = '{32'h0006_1310, 32'h0005_0E10, 32'h0010_2010, 32'h0006_1310};
      min_sectors  = 8;
      cycle_budget = 9500;
      env.program_common(500);
      foreach (targets[i]) begin
        env.write(RegTarget, targets[i]);
        for (int k = 0; k < 2; k++) begin
          jeq_plan p = env.plan();
          p.spb = p.spb * (k == 0 ? 1.001 : 0.999);
          env.send_plan(p);
        end
        env.wait_sent();
      end
      env.drain();
      // Each target must lead at least one of its two sectors to the mark
      for (int i = 0; i < 8; i += 2) begin
        jeq_sector a = env.scoreboard.sectors[i];
        jeq_sector b = env.scoreboard.sectors[i+1];
        if (!(a.modeled && a.res.found) && !(b.modeled && b.res.found))
          env.scoreboard.error($sformatf(
                               "target 0x%06h: neither sector found its mark", targets[i/2]));
      end
    endtask
  endclass

  // Single LMS updates: a few data symbols in a long sector, from reset, with the taps read back
  class jeq_test_lms_steps extends jeq_test;
    virtual task body();
      int lengths[] = '{1, 2, 4, 5, 9};
      logic [31:0] lms[] = '{32'h0000_0400, 32'h0000_0004, 32'h0000_0900, 32'h0000_0C02};
      logic [31:0] data;
      min_sectors  = 20;
      cycle_budget = 52000;
      foreach (lms[m]) begin
        foreach (lengths[i]) begin
          jeq_plan p;
          env.apply_reset(3);
          env.program_common(lengths[i]);
          env.write(RegLms, lms[m]);
          p = env.plan();
          p.data_bits = 300;
          env.send_plan(p);
          env.drain();
          for (int t = 0; t < NUM_TAPS; t++) env.read(RegTap + 4 * t, data);
        end
      end
    endtask
  endclass

  // Register map, reset values, errors, strobes, sticky flags, counters and their clear
  class jeq_test_registers extends jeq_test;
    // Post a write so that it completes in the cycle of the next stimulus's first beat
    task write_at_first_beat(int addr, logic [31:0] data, jeq_stim stim, int kind);
      jeq_apb_item item;
      @(negedge env.vif.clk_i);
      #1;
      stim.gap_before[0] = 1;
      item = env.apb.post(1, addr, data);
      env.send(stim);
      env.wait_sent();
      while (!item.done) @(negedge env.vif.clk_i);
      if (item.complete_cycle != env.scoreboard.sectors[$].first_cycle)
        env.scoreboard.error($sformatf(
                             "the write completed in cycle %0d, the first beat came in %0d",
                             item.complete_cycle,
                             env.scoreboard.sectors[$].first_cycle
                             ));
      env.coverage.sample_meeting(kind);
    endtask

    virtual task body();
      logic [31:0] data;
      int addrs[] = '{'h034, 'h038, 'h03C, 'h058, 'h05C, 'h074, 'h0FC, 'h150, 'hFFC};
      min_sectors  = 5;
      cycle_budget = 26000;

      // Reset values and the map
      env.read_all();
      foreach (addrs[i]) begin
        env.read(addrs[i], data);
        env.write(addrs[i], 32'hFFFF_FFFF);
      end
      env.write(RegId, 32'h0);
      for (int a = RegSectorCount; a <= RegClampCount; a += 4) env.write(a, 32'hFFFF_FFFF);
      for (int a = RegLastTag; a <= RegFinalPhase; a += 4) env.write(a, 32'hFFFF_FFFF);
      env.read_all();

      // Every read-write register with all ones, zeros and byte strobes
      for (int i = 0; i < RW_COUNT - 1; i++) begin
        env.write(RwAddr[i], 32'hFFFF_FFFF);
        env.read(RwAddr[i], data);
        env.write(RwAddr[i], 32'h0, 4'b0101);
        env.read(RwAddr[i], data);
        env.write(RwAddr[i], 32'(env.prng.next()), 4'(env.prng.next()));
        env.read(RwAddr[i], data);
        env.write(RwAddr[i], RwReset[i]);
      end
      env.write(RegCmd, 32'h1);
      env.read(RegCmd, data);

      // Sticky flags and counters from sectors that miss the mark and are cut
      env.program_common(300);
      begin
        jeq_plan p = env.plan();
        p.pattern = ~p.pattern;
        env.send_plan(p);
        p = env.plan();
        p.beats = env.beats_to_symbol(p, p.preamble_bits + 100);
        env.send_plan(p);
      end
      env.drain();
      env.read_all();
      env.write(RegStatus, 32'h0000_0008);
      env.read(RegStatus, data);
      env.write(RegStatus, 32'h0000_001F, 4'b0000);
      env.read(RegStatus, data);
      env.write(RegStatus, 32'h0000_001F);
      env.read(RegStatus, data);

      // A write, a TAP write and a counter clear in the cycle of a first beat
      write_at_first_beat(RegDataLen, 32'd120, jeq_channel::write(env.plan(), env.prng), 0);
      write_at_first_beat(RegTap + 4 * 7, 32'h0000_1234, jeq_channel::write(env.plan(), env.prng),
                          1);
      env.drain();
      env.read(RegSectorCount, data);
      write_at_first_beat(RegCmd, 32'h1, jeq_channel::noise_gate(env.take_tag(), 2, env.prng), 2);
      env.drain();
      env.read(RegSectorCount, data);
      if (data != 0) env.scoreboard.error("a clear in the cycle of a first beat left a count");
      env.read_all();

      // Hold 16 slots behind a stall, then lose sectors in the cycle of a STATUS clear and of a
      // counter clear
      env.sink.hold(3000);
      for (int i = 0; i < SLOTS; i++) env.send_noise(1);
      env.wait_sent();
      write_at_first_beat(RegStatus, 32'h0000_0002, jeq_channel::noise_gate(
                          env.take_tag(), 1, env.prng), 3);
      env.read(RegStatus, data);
      if (!data[StatusLost]) env.scoreboard.error("a clear in the cycle of a loss cleared LOST");
      write_at_first_beat(RegCmd, 32'h1, jeq_channel::noise_gate(env.take_tag(), 1, env.prng), 2);
      env.read(RegLostCount, data);
      env.read(RegSectorCount, data);
      if (env.scoreboard.lost_seen < 2)
        env.scoreboard.error("the sectors behind the stall were kept");
      env.drain();
      env.read_all();
    endtask
  endclass

  // Reset in the middle of a sector, with an access and a beat in the first cycle after it
  class jeq_test_reset_mid extends jeq_test;
    virtual task body();
      jeq_apb_item read_item;
      bit held;
      int held_count;
      min_sectors  = 4;
      cycle_budget = 12000;
      env.program_common(600);
      for (int i = 0; i < 3; i++) begin
        jeq_plan p = env.plan();
        env.send_plan(p);

        // Reset before the gate ends, so that a beat is held through it
        env.wait_cycles(env.prng.range(50, p.full_beats() - 20));
        env.write(RegTap + 4 * env.prng.range(0, 19), 32'(env.prng.range(-5000, 5000)));
        @(negedge env.vif.clk_i);
        env.vif.rst_ni <= 0;
        env.coverage.sample_meeting(6);
        @(negedge env.vif.clk_i);
        read_item = env.apb.post(0, RegSectorCount, 0);
        void'(env.apb.post(1, RegSyncPattern, 32'h0000_B38F));
        env.wait_cycles(env.prng.range(1, 4));
        held = env.source.presenting;
        env.vif.rst_ni <= 1;
        env.wait_cycles(RESET_GUARD_CYCLES + 1);
        env.coverage.sample_meeting(7);
        env.program_common(600);
        env.wait_sent();
        env.drain();

        // The waiting access and the held beat both complete in the first cycle after reset
        if (read_item.complete_cycle != env.monitor.release_cycle)
          env.scoreboard.error($sformatf(
                               "the access waiting through reset completed in cycle %0d, not %0d",
                               read_item.complete_cycle,
                               env.monitor.release_cycle
                               ));
        if (held && (env.scoreboard.sectors.size() == 0 ||
                     env.scoreboard.sectors[0].first_cycle != env.monitor.release_cycle))
          env.scoreboard.error(
              "the beat held through reset was not taken in the first cycle after it");
        held_count += held;
      end
      if (held_count == 0) env.scoreboard.error("no beat was held through a reset");
      env.send_plan(env.plan());
      env.send_plan(env.plan());
    endtask
  endclass

  // Long mixed regression: lengths, stalls, gaps, settings and register traffic
  class jeq_test_random extends jeq_test;
    virtual task body();
      int sectors;
      if (!$value$plusargs("SECTORS=%d", sectors)) sectors = 40;
      min_sectors  = sectors / 2;
      cycle_budget = 20000 + 1800 * sectors;
      env.program_common(400);
      env.sink.stall_percent = 1;
      env.sink.stall_min = 1;
      env.sink.stall_max = 80;
      for (int i = 0; i < sectors; i++) begin
        jeq_plan p;
        int pick = env.prng.range(0, 99);

        // Settings between sectors
        if (env.prng.chance(30)) env.write(RegDataLen, env.prng.range(1, 1200));
        if (env.prng.chance(15)) env.write(RegLoopLen, env.prng.range(20, 80));
        if (env.prng.chance(15))
          env.write(RegSkew, {
                    10'd0,
                    6'(env.prng.range(0, 63)),
                    2'd0,
                    6'(env.prng.range(0, 20)),
                    2'd0,
                    6'(env.prng.range(0, 20))
                    });
        if (env.prng.chance(10))
          env.write(RegTarget, env.prng.chance(50) ? 32'h0006_1310 : 32'h0010_2010);
        if (env.prng.chance(10))
          env.write(RegSyncCtrl, {
                    6'd0, 10'(env.prng.range(24, 100)), 6'd0, 2'(env.prng.range(0, 3)), 2'd0, 6'd16
                    });
        if (env.prng.chance(10))
          env.write(RegRatio, ratio_of(
                    1.0 + NominalRatio / 16777216.0 + env.prng.range(-50, 50) * 0.0001));
        if (env.prng.chance(10))
          env.write(RegTap + 4 * env.prng.range(0, 19), 32'(env.prng.range(-3000, 3000)));
        if (env.prng.chance(5)) env.write(RegCtrl, env.freeze | env.prng.range(0, 1));

        // Sector shape
        p = env.plan();
        p.spb *= 1.0 + env.prng.range(-15, 15) * 0.0001;
        p.gap_percent = env.prng.chance(30) ? env.prng.range(1, 20) : 0;
        p.gap_max = 4;
        if (pick < 10) begin
          env.send_noise(env.prng.range(1, 6));
          continue;
        end else if (pick < 30) begin
          p.beats = env.prng.range(1, p.full_beats());
        end
        env.send_plan(p);
        if (env.prng.chance(10)) env.sink.hold(env.prng.range(50, 2000));
        if (env.prng.chance(20)) begin
          logic [31:0] data;
          env.read(8'h40 + 4 * env.prng.range(0, 12), data);
        end
        if (env.prng.chance(10)) begin
          env.drain();
          env.read_all();
          if (env.prng.chance(50)) env.write(RegStatus, 32'h1F);
          if (env.prng.chance(50)) env.write(RegCmd, 32'h1);
        end
      end
    endtask
  endclass

  // Base of the tests that read each sector's report back and compare it with the model
  virtual class jeq_report_test extends jeq_test;
    bit polling;
    bit poll_flags;
    int polls;
    bit closing_waited;
    int closings;
    int slot_closings[SLOTS];
    int slot_stalled[SLOTS];

    // Read a register and compare the bits of mask with an expected value
    task expect_reg(int addr, logic [31:0] want, string what, output longint complete,
                    input logic [31:0] mask = 32'hFFFF_FFFF);
      jeq_apb_item item = new();
      item.write = 0;
      item.addr  = 12'(addr);
      env.apb.access(item);
      complete = item.complete_cycle;
      if ((item.rdata & mask) !== (want & mask))
        env.scoreboard.error($sformatf(
                             "%s: 0x%08h, expected 0x%08h", what, item.rdata & mask, want & mask));
    endtask

    // Wait until the newest sector must have been reported, then read every readout and count
    task check_report(int seq);
      jeq_sector s;
      jeq_sector_result r;
      longint complete;
      int kept = -1;
      string where;
      if (seq != env.scoreboard.sectors.size() - 1) begin
        env.scoreboard.error($sformatf("sector %0d is not the newest one", seq));
        return;
      end
      s = env.scoreboard.sectors[seq];
      while (!s.ended) env.next_cycle();
      if (env.cycle < s.end_cycle + REPORT_LIMIT - 1)
        env.until_cycle(s.end_cycle + REPORT_LIMIT - 1);

      // Read the newest kept sector's readouts
      for (int i = seq; i >= 0 && kept < 0; i--) begin
        if (env.scoreboard.sectors[i].lost == 2) kept = i;
      end
      if (kept >= 0) begin
        s = env.scoreboard.sectors[kept];
        if (!s.modeled) begin
          env.scoreboard.error($sformatf("sector %0d was not modeled by its report", kept));
          return;
        end
        r = s.res;
        where = $sformatf("sector %0d (tag %0d)", kept, s.tag);
        expect_reg(RegLastTag, 32'h100 | 32'(r.tag), {where, " LAST_TAG"}, complete);
        if (complete <= s.end_cycle + REPORT_LIMIT)
          env.scoreboard.error($sformatf(
                               "%s: the readouts were read before the report's limit", where));
        expect_reg(RegSyncPos, r.found ? (32'h8000_0000 | 32'(r.sync_pos)) : 32'h0, {
                   where, " SYNC_POS"}, complete);
        expect_reg(RegSse, 32'(r.sse), {where, " SSE"}, complete);
        expect_reg(RegFinalFreq, 32'(r.final_freq), {where, " FINAL_FREQ"}, complete);
        expect_reg(RegFinalPhase, 32'(r.final_phase), {where, " FINAL_PHASE"}, complete);
        $display(
            "%s: %0d groups, %0d data, found %0d at %0d, miss %0d, trunc %0d, SSE %0d, frequency %0d, phase 0x%04h",
            where, r.groups, r.data.size(), r.found, r.sync_pos, r.sync_miss, r.truncated, r.sse,
            r.final_freq, r.final_phase);
      end
      check_counts(seq);
    endtask

    // Counters and sticky flags of every sector up to seq since reset
    task check_counts(int seq);
      longint complete;
      logic [31:0] data;
      int miss = 0, truncated = 0, overflow = 0, lost = 0, clamp = 0;
      bit overflow_known = 1;
      bit flag;
      logic [31:0] status = 0;
      for (int i = 0; i <= seq; i++) begin
        jeq_sector s = env.scoreboard.sectors[i];
        if (s.lost == 1) begin
          lost++;
          continue;
        end
        if (s.lost == 0 || !s.modeled) begin
          env.scoreboard.error($sformatf("sector %0d is undecided at its count", i));
          return;
        end
        miss += s.res.sync_miss;
        truncated += s.res.truncated;
        clamp += s.res.clamp;
        if (env.scoreboard.overflow_known(s, flag)) overflow += flag;
        else overflow_known = 0;
      end
      status[StatusSyncMiss] = miss > 0;
      status[StatusTruncated] = truncated > 0;
      status[StatusClamp] = clamp > 0;
      status[StatusLost] = lost > 0;
      status[StatusOverflow] = overflow > 0;
      expect_reg(RegSectorCount, 32'(seq + 1), "SECTOR_COUNT", complete);
      expect_reg(RegSyncMissCount, 32'(miss), "SYNC_MISS_COUNT", complete);
      expect_reg(RegTruncatedCount, 32'(truncated), "TRUNCATED_COUNT", complete);
      expect_reg(RegClampCount, 32'(clamp), "CLAMP_COUNT", complete);
      expect_reg(RegLostCount, 32'(lost), "LOST_COUNT", complete);

      // A flag that no closing beat has shown yet is compared by the scoreboard once it has
      if (overflow_known) begin
        expect_reg(RegOverflowCount, 32'(overflow), "OVERFLOW_COUNT", complete);
        expect_reg(RegStatus, status, "STATUS", complete);
      end else begin
        env.read(RegOverflowCount, data);
        expect_reg(RegStatus, status, "STATUS", complete, overflow > 0 ? 32'h1F : 32'h0F);
      end
    endtask

    // Read the readouts, or STATUS and OVERFLOW_COUNT when poll_flags is set, in turn while
    // sectors run; the scoreboard matches every read against the reports that can have happened
    task start_polling();
      polling = 1;
      fork
        begin
          int readouts[] = '{RegLastTag, RegSyncPos, RegSse, RegFinalFreq, RegFinalPhase};
          int flags[] = '{RegStatus, RegOverflowCount};
          logic [31:0] data;
          while (polling) begin
            if (poll_flags) env.read(flags[polls%flags.size()], data);
            else env.read(readouts[polls%readouts.size()], data);
            polls++;
          end
        end
      join_none
    endtask

    task stop_polling();
      polling = 0;
      while (!env.apb.idle()) env.next_cycle();
      $display("%0d %0s reads while the sectors ran", polls, poll_flags ? "flag" : "readout");
    endtask

    // Count the closing beats taken since reset and those that waited on a stalled output. The
    // n-th sector that keeps its slot after reset uses slot n mod 16.
    task watch_closings();
      fork
        forever begin
          @(negedge env.vif.clk_i);
          #(SAMPLE_DELAY);
          if (env.vif.rst_ni !== 1'b1) begin
            closings = 0;
            closing_waited = 0;
          end else if (env.vif.m_axis_tvalid === 1'b1 && env.vif.m_axis_tlast === 1'b1) begin
            if (env.vif.m_axis_tready !== 1'b1) closing_waited = 1;
            else begin
              slot_closings[closings%SLOTS]++;
              if (closing_waited) slot_stalled[closings%SLOTS]++;
              closings++;
              closing_waited = 0;
            end
          end
        end
      join_none
    endtask

    // Run a copy of the model on the first beats of a gate, from the state the next sector
    // starts in, with the writes it would capture
    function jeq_sector_result probe(jeq_stim stim, int beats);
      jeq_model copy = new();
      jeq_scoreboard sb = env.scoreboard;
      model_cfg_t cfg = sb.capture(stim.tag);
      int r1[$], r2[$];
      for (int i = 0; i < 4 * beats; i++) begin
        r1.push_back(stim.r1[i]);
        r2.push_back(stim.r2[i]);
      end
      foreach (sb.tap_write_cycle[i]) begin
        if (sb.tap_write_cycle[i] > sb.previous_kept_first) begin
          cfg.tap_load_valid[sb.tap_write_index[i]] = 1;
          cfg.tap_load[sb.tap_write_index[i]] = sb.tap_write_value[i];
        end
      end
      foreach (sb.ratio_write_cycle[i]) begin
        if (sb.ratio_write_cycle[i] > sb.previous_kept_first) cfg.ratio_written = 1;
      end
      copy.carry_valid = sb.model.carry_valid;
      copy.carry_freq = sb.model.carry_freq;
      copy.taps = sb.model.taps;
      return copy.run_sector(cfg, r1, r2);
    endfunction

    // The first beats of a gate
    static function jeq_stim cut(jeq_stim stim, int beats);
      jeq_stim part = new();
      part.tag = stim.tag;
      for (int i = 0; i < 4 * beats; i++) begin
        part.r1.push_back(stim.r1[i]);
        part.r2.push_back(stim.r2[i]);
      end
      for (int b = 0; b < beats; b++) part.gap_before.push_back(stim.gap_before[b]);
      return part;
    endfunction

    // Fewest beats of a gate after which the model places the given number of groups; a beat
    // adds four samples and a group advances by at least four, so every count is reached
    function int beats_for_groups(jeq_stim stim, int groups);
      int low = 1, high = stim.beats();
      jeq_sector_result r = probe(stim, high);
      if (r.groups < groups) begin
        env.scoreboard.error($sformatf("a gate of %0d beats holds only %0d groups", high, r.groups
                             ));
        return high;
      end
      while (low < high) begin
        int middle = (low + high) / 2;
        r = probe(stim, middle);
        if (r.groups >= groups) high = middle;
        else low = middle + 1;
      end
      return low;
    endfunction

    // Jump of the zero-phase start, from the base positions around group G_zps. No error is
    // applied before group G_zps + D_acq, so group G_zps - 1 advances by four periods of the
    // start frequency before the jump.
    static function longint zps_jump(jeq_sector_result r);
      if (r.groups <= ZPS_APPLY) return -1;
      return r.base[ZPS_APPLY] - r.base[ZPS_APPLY-1] - 4 * (65536 + (r.start_freq >> 8));
    endfunction

    task wait_closed(jeq_sector s);
      longint start = env.cycle;
      while (!s.closed && env.cycle - start < DRAIN_LIMIT) env.next_cycle();
      if (!s.closed) env.scoreboard.error($sformatf("sector %0d never closed", s.seq));
    endtask
  endclass

  // The first sector after reset and after a reset in a sector, with every readout
  class jeq_test_first_sectors extends jeq_report_test;
    int jumps[$];

    // Send a gate as the newest sector and check its report
    task sector(jeq_stim stim, bit need_found, bit need_miss);
      int seq = env.scoreboard.sectors.size();
      env.send(stim);
      env.wait_sent();
      check_report(seq);
      if (env.scoreboard.sectors.size() <= seq) return;
      begin
        jeq_sector_result r = env.scoreboard.sectors[seq].res;
        longint jump = zps_jump(r);
        if (need_found && !r.found)
          env.scoreboard.error($sformatf("sector %0d: the model found no mark", seq));
        if (need_miss && !r.sync_miss)
          env.scoreboard.error($sformatf("sector %0d: the model gave no SYNC_MISS", seq));
        if (jump >= 0) begin
          jumps.push_back(int'(jump));
          $display("sector %0d: zero-phase jump %0d", seq, jump);
        end
      end
    endtask

    function jeq_stim missed();
      jeq_plan p = env.plan();
      p.pattern = ~p.pattern;
      return jeq_channel::write(p, env.prng);
    endfunction

    function jeq_stim found();
      return jeq_channel::write(env.plan(), env.prng);
    endfunction

    // Reset the block once the newest gate has given the sector the beats, with the output
    // parked meanwhile when asked. A flush drops the rest of the gate, otherwise it arrives as
    // the first sector after the reset.
    task reset_in_sector(jeq_stim stim, int beats, bit park, bit flush);
      int seq = env.scoreboard.sectors.size();
      $display("reset after %0d beats of the sector, output %0s, rest of the gate %0s", beats,
               park ? "parked" : "ready", flush ? "dropped" : "sent");
      env.sink.parked = park;
      env.send(stim);
      while (env.scoreboard.sectors.size() <= seq ||
             env.scoreboard.sectors[seq].r1.size() < 4 * beats)
        env.next_cycle();
      if (park && env.scoreboard.sectors[seq].out_data.size() != 0)
        env.scoreboard.error("a beat left while the output was parked");
      @(negedge env.vif.clk_i);
      env.vif.rst_ni <= 0;
      env.coverage.sample_meeting(6);
      env.wait_cycles(2);
      if (flush) begin
        env.source.queue.delete();
        env.source.current = null;
        env.source.presenting = 0;
      end
      env.sink.parked = 0;
      env.vif.rst_ni <= 1;
      env.wait_cycles(RESET_GUARD_CYCLES + 1);
    endtask

    virtual task body();
      jeq_plan p;
      jeq_stim stim;
      int points[6];
      min_sectors  = 18;
      cycle_budget = 18000;

      // Start after the power-on reset
      $display("after the power-on reset: two sectors that find their mark");
      env.program_common(200);
      sector(found(), 1, 0);
      sector(found(), 1, 0);

      // Miss the mark in the first sector
      $display("after a reset: a sector that misses its mark, then one that finds it");
      env.apply_reset(3);
      env.program_common(200);
      sector(missed(), 0, 1);
      sector(found(), 1, 0);

      // Cut the first sector before the jump
      $display("after a reset: a sector of fewer groups than the jump needs, then a whole one");
      env.apply_reset(3);
      env.program_common(200);
      p = env.plan();
      stim = jeq_channel::write(p, env.prng);
      sector(cut(stim, env.beats_to_symbol(p, 4 * ZPS_APPLY - 12)), 0, 0);
      sector(found(), 1, 0);

      // Reset in the estimate, at the jump, in the search and in the data
      p = env.plan();
      points = '{
          env.beats_to_symbol(p, 4 * ZPS_FIRST + 6),
          env.beats_to_symbol(p, 4 * (ZPS_APPLY - 1) + 2),
          env.beats_to_symbol(p, p.preamble_bits + 4),
          env.beats_to_symbol(p, p.preamble_bits + 80),
          env.beats_to_symbol(p, p.preamble_bits + 120),
          env.beats_to_symbol(p, 12)
      };
      foreach (points[i]) begin
        bit flush = i % 2 == 0;
        reset_in_sector(jeq_channel::write(env.plan(), env.prng), points[i], i == 4, flush);
        if (!flush) begin
          env.program_common(200);
          check_report(0);
        end else begin
          env.program_common(200);
          case (i)
            2: sector(missed(), 0, 1);
            4: begin
              p = env.plan();
              stim = jeq_channel::write(p, env.prng);
              sector(cut(stim, env.beats_to_symbol(p, 4 * ZPS_APPLY - 40)), 0, 0);
            end
            default: sector(found(), 1, 0);
          endcase
        end
        sector(found(), 1, 0);
      end

      // Check that the jumps moved the instants
      begin
        int moved = 0;
        foreach (jumps[i]) moved += jumps[i] != 0;
        $display("%0d of %0d zero-phase jumps moved the instants", moved, jumps.size());
        if (moved < 3) env.scoreboard.error("fewer than three sectors had a zero-phase jump");
      end
    endtask
  endclass

  // Closing beats in every slot and every slot reused, with the output parked and stalled
  class jeq_test_close_slots extends jeq_report_test;
    localparam int Kinds = 7;
    localparam int Acq = 28;
    localparam int Laps = 3;
    int kept;

    // Stimulus of one closing kind, with the data length it needs
    task make(int kind, int lap, output jeq_stim stim);
      int lengths[] = '{1, 2, 3, 5, 6, 7};
      jeq_plan p;
      case (kind)
        0: env.write(RegDataLen, 4);
        1: env.write(RegDataLen, lengths[lap%lengths.size()]);
        3: env.write(RegDataLen, 40);
        6: env.write(RegDataLen, 9 + lap % 4);
        7: env.write(RegDataLen, 400);
        default: env.write(RegDataLen, 4);
      endcase
      if (kind == 5) begin
        stim = jeq_channel::noise_gate(env.take_tag(), 1 + lap % 4, env.prng);
        return;
      end
      p = env.plan();
      if (kind == 2) p.pattern = ~p.pattern;
      stim = jeq_channel::write(p, env.prng);
      if (kind == 3) stim = cut(stim, beats_for_groups(stim, Acq + 14 + lap % 5));
      if (kind == 4) stim = cut(stim, env.beats_to_symbol(p, p.preamble_bits + 2 + lap % 8));
    endtask

    function string kind_name(int kind);
      string names[] = '{
          "one full beat",
          "a partial last beat",
          "a missed mark",
          "a gate cut in the data",
          "a gate cut in the search",
          "a noise gate",
          "three beats",
          "an overflow"
      };
      return names[kind];
    endfunction

    virtual task body();
      jeq_stim stim;
      int seq;
      min_sectors  = SLOTS * Laps;
      cycle_budget = 28000;
      watch_closings();
      env.program_common(4);
      env.write(RegLoopLen, Acq);

      // Hold all sixteen slots behind a parked output
      $display("sixteen sectors behind a parked output");
      env.sink.parked = 1;
      for (int i = 0; i < SLOTS; i++) begin
        make(kept % Kinds, kept / Kinds, stim);
        seq = env.scoreboard.sectors.size();
        $display("sector %0d in slot %0d: %s", seq, kept % SLOTS, kind_name(kept % Kinds));
        env.send(stim);
        env.wait_sent();
        check_report(seq);
        kept++;
      end

      // Lose a seventeenth sector while the slots are held
      seq = env.scoreboard.sectors.size();
      env.send_noise(1);
      env.wait_sent();
      env.wait_cycles(4);
      if (env.scoreboard.sectors[seq].lost != 1)
        env.scoreboard.error("a sector that came while sixteen slots were held was kept");
      check_report(seq);
      for (int i = 0; i < SLOTS; i++) begin
        if (env.scoreboard.sectors[i].out_data.size() != 0)
          env.scoreboard.error($sformatf("sector %0d left while the output was parked", i));
      end

      // Release the output with one ready cycle in three, so that each closing beat waits at the
      // head of the output. No sector may overflow, as the parked beats fit the FIFO.
      repeat (4 * SLOTS) begin
        env.sink.script.push_back(1);
        env.sink.script.push_back(0);
        env.sink.script.push_back(0);
      end
      env.sink.parked = 0;
      for (int i = 0; i < SLOTS; i++) begin
        wait_closed(env.scoreboard.sectors[i]);
        if (env.scoreboard.sectors[i].overflowed)
          env.scoreboard.error($sformatf("sector %0d overflowed with the parked beats", i));
      end

      // Reuse every slot twice more, with the closing beat meeting stalls of several kinds
      $display("two more laps of the slots, the closing beats meeting stalls");
      while (kept < SLOTS * Laps) begin
        int kind = kept == 20 || kept == 37 ? 7 : kept % Kinds;
        int mode = kept % 3;
        jeq_sector s;
        make(kind, kept / Kinds, stim);
        seq = env.scoreboard.sectors.size();
        $display("sector %0d in slot %0d: %s, stall mode %0d", seq, kept % SLOTS, kind_name(kind),
                 mode);
        if (kind == 7) begin
          // Stall from the first data beat for longer than the FIFO's space
          env.send(stim);
          while (env.scoreboard.sectors.size() <= seq ||
                 env.scoreboard.sectors[seq].out_data.size() == 0) begin
            env.next_cycle();
          end
          env.sink.hold(200);
          env.wait_sent();
          s = env.scoreboard.sectors[seq];
          check_report(seq);
          wait_closed(s);
          if (!s.overflowed) env.scoreboard.error($sformatf("sector %0d did not overflow", seq));
        end else if (mode == 0) begin
          // Park until the report, then take every beat but the closing one and stall it
          env.sink.parked = 1;
          env.send(stim);
          env.wait_sent();
          check_report(seq);
          s = env.scoreboard.sectors[seq];
          repeat (env.scoreboard.expected_beats(s) - 1) env.sink.script.push_back(1);
          repeat (1 + kept % 4) env.sink.script.push_back(0);
          env.sink.parked = 0;
          wait_closed(s);
        end else if (mode == 1) begin
          // Stall in about half of the cycles
          env.sink.stall_percent = 50;
          env.sink.stall_min = 1;
          env.sink.stall_max = 3;
          env.send(stim);
          env.wait_sent();
          check_report(seq);
          s = env.scoreboard.sectors[seq];
          wait_closed(s);
          env.sink.stall_percent = 0;
          while (env.sink.hold_left > 0) env.next_cycle();
        end else begin
          // Take the beats one at a time, each once it has waited at the head of the output
          int skip = 0;
          longint start = env.cycle;
          env.sink.parked = 1;
          env.send(stim);
          while (env.scoreboard.sectors.size() <= seq || !env.scoreboard.sectors[seq].closed) begin
            env.next_cycle();
            if (skip > 0) skip--;
            else if (env.vif.m_axis_tvalid === 1'b1) begin
              repeat (kept % 3) env.sink.script.push_back(0);
              env.sink.script.push_back(1);
              skip = kept % 3 + 1;
            end
            if (env.cycle - start > DRAIN_LIMIT) begin
              env.scoreboard.error($sformatf("sector %0d never closed", seq));
              break;
            end
          end
          env.sink.parked = 0;
          check_report(seq);
        end
        kept++;
      end
      env.drain();
      check_report(env.scoreboard.sectors.size() - 1);

      // Check the closings of each slot
      for (int i = 0; i < SLOTS; i++) begin
        $display("slot %0d: %0d closing beats, %0d of them stalled", i, slot_closings[i],
                 slot_stalled[i]);
        if (slot_closings[i] != Laps || slot_stalled[i] < 2)
          env.scoreboard.error($sformatf(
                               "slot %0d closed %0d sectors, %0d of them stalled",
                               i,
                               slot_closings[i],
                               slot_stalled[i]
                               ));
      end
    endtask
  endclass

  // Sectors that end a few groups into tracking, and around the group that lets the
  // frequency carry
  class jeq_test_short_tracking extends jeq_report_test;
    localparam int Acq = 40;

    // Send the first beats of a gate that give the sector its groups, and check its report
    task send_groups(jeq_stim stim, int groups);
      int beats = beats_for_groups(stim, groups);
      int seq = env.scoreboard.sectors.size();
      env.send(cut(stim, beats));
      env.wait_sent();
      check_report(seq);
      if (env.scoreboard.sectors[seq].res.groups != groups)
        env.scoreboard.error($sformatf(
                             "sector %0d has %0d groups, %0d planned",
                             seq,
                             env.scoreboard.sectors[seq].res.groups,
                             groups
                             ));
    endtask

    function jeq_plan offset_plan(int i);
      jeq_plan p = env.plan();
      p.data_bits = 160;
      p.spb = p.spb * (i % 2 == 0 ? 1.001 : 0.999);
      return p;
    endfunction

    virtual task body();
      int tails[] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 12, 13, 14, 15, 24, 25, 26};
      int extras[] = '{DELAY_TRK, DELAY_TRK - 1, DELAY_TRK, DELAY_TRK - 1};
      int found = 0;
      min_sectors  = tails.size() + 2 * extras.size();
      cycle_budget = 16000;
      env.program_common(24);
      env.write(RegLoopLen, Acq);
      env.write(RegSyncCtrl, 32'h0020_0110);

      // End gates a few groups into tracking
      foreach (tails[i]) begin
        $display("a sector of %0d groups after acquisition", tails[i]);
        send_groups(jeq_channel::write(offset_plan(i), env.prng), Acq + tails[i]);
        found += env.scoreboard.sectors[$].res.found;
      end
      if (found < 5)
        env.scoreboard.error($sformatf("only %0d short sectors found their mark", found));

      // Cut a sector at its mark's group plus D, which carries the frequency, and one group
      // earlier, which does not
      foreach (extras[i]) begin
        jeq_stim stim = jeq_channel::write(offset_plan(i), env.prng);
        jeq_sector_result r = probe(stim, stim.beats());
        int seq;
        if (!r.found) begin
          env.scoreboard.error("the probe found no mark");
          continue;
        end
        $display("a sector whose last group is %0d after the mark's group %0d", extras[i],
                 r.sync_pos / 4);
        send_groups(stim, r.sync_pos / 4 + extras[i] + 1);
        if (!env.scoreboard.sectors[$].res.found)
          env.scoreboard.error("the cut sector lost its mark");
        seq = env.scoreboard.sectors.size();
        env.send_plan(offset_plan(i));
        env.wait_sent();
        check_report(seq);
        if (env.scoreboard.sectors[seq].res.carried_in != (extras[i] >= DELAY_TRK))
          env.scoreboard.error($sformatf(
                               "sector %0d: carried %0d after a sector %0d groups past its mark",
                               seq,
                               env.scoreboard.sectors[seq].res.carried_in,
                               extras[i]
                               ));
      end
    endtask
  endclass

  // Gates of a few groups and sectors of the shortest setting back to back, so that one
  // sector's flush meets the next one's first groups
  class jeq_test_min_back_to_back extends jeq_report_test;
    int found;
    int undecided;
    int decided;

    // Figures of the sectors from first on
    function void tally(int first);
      for (int i = first; i < env.scoreboard.sectors.size(); i++) begin
        jeq_sector_result r = env.scoreboard.sectors[i].res;
        if (env.scoreboard.sectors[i].lost != 2 || r == null) continue;
        found += r.found;
        foreach (r.data_group[k]) begin
          if (r.data_group[k] >= r.groups - 4) undecided++;
          else decided++;
        end
      end
    endfunction

    // Shortest sectors of one data length, cut after the data, with noise gates between
    task train(int data_len, int count, bit noise);
      int cuts[] = '{20, 22, 24, 26, 28, 34};
      int first = env.scoreboard.sectors.size();
      env.write(RegDataLen, data_len);
      start_polling();
      for (int i = 0; i < count; i++) begin
        jeq_plan p = env.plan();
        p.data_bits = 16;
        p.beats =
            env.beats_to_symbol(p, p.preamble_bits + p.sync_len + data_len + cuts[i%cuts.size()]);
        env.send_plan(p);
        if (noise) env.send_noise(1 + i % 3);
      end
      env.wait_sent();
      stop_polling();
      env.drain();
      check_report(env.scoreboard.sectors.size() - 1);
      tally(first);
    endtask

    virtual task body();
      int lengths[] = '{1, 7, 2, 12, 5, 3, 9, 4, 14, 6, 8, 11, 10, 13};
      min_sectors  = 2 * lengths.size() + 30;
      cycle_budget = 10000;
      env.program_common(4);

      // Send gates of none to a dozen groups
      $display("gates of 1 to 14 beats back to back");
      start_polling();
      for (int k = 0; k < 2; k++) foreach (lengths[i]) env.send_noise(lengths[i]);
      env.wait_sent();
      stop_polling();
      env.drain();
      check_report(env.scoreboard.sectors.size() - 1);

      // Send the shortest sectors
      $display("shortest sectors back to back");
      env.write(RegLoopLen, 0);
      env.write(RegSyncPattern, 32'h0000_008F);
      env.write(RegSyncCtrl, 32'h0020_0008);
      train(1, 10, 0);
      train(5, 10, 1);
      $display(
          "%0d sectors found their mark, %0d data symbols decided, %0d in the last four groups",
          found, decided, undecided);
      if (found < 10)
        env.scoreboard.error($sformatf("only %0d shortest sectors found their mark", found));
      if (decided == 0 || undecided == 0)
        env.scoreboard.error("the data symbols did not fall both before and in the last groups");
    endtask
  endclass

  // STATUS and OVERFLOW_COUNT between the reports of sectors and the take of their closing beats
  class jeq_test_overflow_status extends jeq_report_test;
    localparam int LongData = 400;
    localparam int ShortData = 200;

    // From reset, send one gate, or two when second_len is not 0, behind a parked output, read
    // the flags once the last report is due, then release the output. STATUS and OVERFLOW_COUNT
    // must show every flag from the report on, and a clear of OVERFLOW in that window must hold
    // after the closing beats.
    task scenario(int first_len, int second_len, bit clear_in_window);
      int lengths[$];
      int first, held = 0, overflows = 0;
      longint complete;
      bit want[$];
      lengths.push_back(first_len);
      if (second_len > 0) lengths.push_back(second_len);
      $display("%0s behind a parked output%0s", second_len > 0 ? $sformatf
               ("sectors of %0d and %0d data symbols", first_len, second_len) : $sformatf
               ("a sector of %0d data symbols", first_len),
               clear_in_window ? ", OVERFLOW cleared before the closing beat" : "");
      env.apply_reset(3);
      env.program_common(first_len);
      first = env.scoreboard.sectors.size();

      // Send the gates and read the flags all the while
      env.sink.parked = 1;
      poll_flags = 1;
      polls = 0;
      start_polling();
      foreach (lengths[i]) begin
        env.write(RegDataLen, lengths[i]);
        env.send_plan(env.plan());
        env.wait_sent();
      end
      env.until_cycle(env.scoreboard.sectors[$].end_cycle + REPORT_LIMIT + 8);
      stop_polling();
      check_report(env.scoreboard.sectors.size() - 1);

      // Nothing leaves, so a sector overflows when its data beats do not fit the space left
      for (int i = first; i < env.scoreboard.sectors.size(); i++) begin
        jeq_sector s = env.scoreboard.sectors[i];
        int data_beats = s.modeled ? env.scoreboard.expected_beats(s) - 1 : 0;
        expect_found(i);
        want.push_back(held + data_beats > FIFO_BEATS);
        overflows += want[$];
        held = held + data_beats > FIFO_BEATS ? FIFO_BEATS : held + data_beats;
        if (s.out_data.size() != 0)
          env.scoreboard.error($sformatf("sector %0d left while the output was parked", i));
      end

      // Read the flags between the reports and the closing beats
      expect_reg(RegStatus, 32'(overflows > 0) << StatusOverflow,
                 "STATUS.OVERFLOW before the closing beats", complete, 32'h1 << StatusOverflow);
      expect_reg(RegOverflowCount, 32'(overflows), "OVERFLOW_COUNT before the closing beats",
                 complete);
      if (env.scoreboard.sectors[first].closed)
        env.scoreboard.error("a closing beat was taken before the reads of the flags");
      if (clear_in_window) begin
        env.write(RegStatus, 32'h1 << StatusOverflow);
        expect_reg(RegStatus, 32'h0, "STATUS.OVERFLOW after its clear", complete,
                   32'h1 << StatusOverflow);
      end

      // Release the output and check the closing beats and the flags after them
      start_polling();
      env.sink.parked = 0;
      for (int i = first; i < env.scoreboard.sectors.size(); i++) begin
        jeq_sector s = env.scoreboard.sectors[i];
        wait_closed(s);
        if (s.overflowed != want[i-first])
          env.scoreboard.error(
              $sformatf(
              "sector %0d closed with OVERFLOW %0d, expected %0d", i, s.overflowed, want[i-first]));
      end
      stop_polling();
      expect_reg(RegStatus, 32'(overflows > 0 && !clear_in_window) << StatusOverflow,
                 "STATUS.OVERFLOW after the closing beats", complete, 32'h1 << StatusOverflow);
      expect_reg(RegOverflowCount, 32'(overflows), "OVERFLOW_COUNT after the closing beats",
                 complete);
    endtask

    virtual task body();
      min_sectors  = 5;
      cycle_budget = 9000;
      scenario(LongData, 0, 0);
      scenario(ShortData, 0, 0);
      scenario(LongData, ShortData, 0);
      scenario(LongData, 0, 1);
    endtask
  endclass

  // Test by name
  class jeq_test_factory;
    static function jeq_test create(string name);
      jeq_test_smoke smoke;
      jeq_test_sector_lengths sector_lengths;
      jeq_test_full_length full_length;
      jeq_test_gate_ends gate_ends;
      jeq_test_sync_lanes sync_lanes;
      jeq_test_ratio_ends ratio_ends;
      jeq_test_skew skew;
      jeq_test_stall_lost stall_lost;
      jeq_test_stall_64_low_ratio stall_64_low_ratio;
      jeq_test_slot_free_taken_last slot_free_taken_last;
      jeq_test_slot_free_report_last slot_free_report_last;
      jeq_test_back_to_back back_to_back;
      jeq_test_latency latency;
      jeq_test_apb_during apb_during;
      jeq_test_freq_carry freq_carry;
      jeq_test_mode_switch mode_switch;
      jeq_test_asym_targets asym_targets;
      jeq_test_registers registers;
      jeq_test_lms_steps lms_steps;
      jeq_test_reset_mid reset_mid;
      jeq_test_random random;
      jeq_test_first_sectors first_sectors;
      jeq_test_close_slots close_slots;
      jeq_test_short_tracking short_tracking;
      jeq_test_min_back_to_back min_back_to_back;
      jeq_test_overflow_status overflow_status;
      case (name)
        "smoke": begin
          smoke = new();
          return smoke;
        end
        "sector_lengths": begin
          sector_lengths = new();
          return sector_lengths;
        end
        "full_length": begin
          full_length = new();
          return full_length;
        end
        "gate_ends": begin
          gate_ends = new();
          return gate_ends;
        end
        "sync_lanes": begin
          sync_lanes = new();
          return sync_lanes;
        end
        "ratio_ends": begin
          ratio_ends = new();
          return ratio_ends;
        end
        "skew": begin
          skew = new();
          return skew;
        end
        "stall_lost": begin
          stall_lost = new();
          return stall_lost;
        end
        "stall_64_low_ratio": begin
          stall_64_low_ratio = new();
          return stall_64_low_ratio;
        end
        "slot_free_taken_last": begin
          slot_free_taken_last = new();
          return slot_free_taken_last;
        end
        "slot_free_report_last": begin
          slot_free_report_last = new();
          return slot_free_report_last;
        end
        "back_to_back": begin
          back_to_back = new();
          return back_to_back;
        end
        "latency": begin
          latency = new();
          return latency;
        end
        "apb_during": begin
          apb_during = new();
          return apb_during;
        end
        "freq_carry": begin
          freq_carry = new();
          return freq_carry;
        end
        "mode_switch": begin
          mode_switch = new();
          return mode_switch;
        end
        "asym_targets": begin
          asym_targets = new();
          return asym_targets;
        end
        "lms_steps": begin
          lms_steps = new();
          return lms_steps;
        end
        "registers": begin
          registers = new();
          return registers;
        end
        "reset_mid": begin
          reset_mid = new();
          return reset_mid;
        end
        "random": begin
          random = new();
          return random;
        end
        "first_sectors": begin
          first_sectors = new();
          return first_sectors;
        end
        "close_slots": begin
          close_slots = new();
          return close_slots;
        end
        "short_tracking": begin
          short_tracking = new();
          return short_tracking;
        end
        "min_back_to_back": begin
          min_back_to_back = new();
          return min_back_to_back;
        end
        "overflow_status": begin
          overflow_status = new();
          return overflow_status;
        end
        default: return null;
      endcase
    endfunction
  endclass

endpackage
