// Timing loop testbench classes

package timing_tb_pkg;

  import bhr_jeq_pkg::*;
  import bhr_jeq_interp_pkg::COEF;

  localparam longint PosOne = 64'd65536;
  localparam longint FreqLimit = 64'd4194304;
  localparam longint AdvanceLow = 4 * PosOne;
  localparam longint AdvanceHigh = 5 * PosOne;
  localparam int QueueKeys = 32;
  localparam int DelayTrk = DELAY_TRK;
  localparam int DelayAcq = DELAY_ACQ;
  localparam int ZpsApply = ZPS_APPLY;
  localparam int ZpsFirst = ZPS_FIRST;
  localparam int ZpsGroups = ZPS_GROUPS;
  localparam int AcqMin = ACQ_MIN;
  localparam int WindowDepth = WINDOW_DEPTH;
  localparam int QueueDepth = SECTOR_QUEUE_DEPTH;
  localparam int Angles[CORDIC_STEPS] = '{2048, 1209, 639, 324, 163, 81, 41, 20, 10, 5};

  // Random numbers of the testbench, the same in every simulator
  class tb_random;
    longint unsigned state;

    function new(int seed);
      state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
      void'(next());
    endfunction

    function longint unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    // Integer in [low, high]
    function int range(int low, int high);
      return low + int'(next() % longint'(high - low + 1));
    endfunction

    function real unit();
      return real'(next() >> 11) / 9007199254740992.0;
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  // Values of one placed group
  typedef struct {
    int index;
    bit apply;
    bit acq;
    int source;
    longint freq;
    longint period;
    longint base;
    longint x[LANES];
    longint advance;
    bit clamp;
    bit freq_low;
    bit freq_high;
    bit advance_low;
    bit advance_high;
    bit jump;
  } step_s;

  // One read gate and the channel behind it
  class sector_plan;
    int number;
    jeq_cfg_t cfg;
    int beats;
    int gap_percent;
    real symbol_period;
    real phase;
    real gain;
    int noise;
    bit bits[];
    int raw1[];
    int raw2[];
    bit lost;
    int mark_group;
    int slot;

    // Raw sample j of a reader, 0 before the sector
    function int raw(int reader, longint j);
      if (j < 0) return 0;
      return reader == 0 ? raw1[j] : raw2[j];
    endfunction

    // Symbol bit j, with the preamble continued before symbol 0
    function bit bit_at(int j);
      if (j < 0) return ((j % 4) + 4) % 4 < 2;
      if (j >= bits.size()) return 1'b0;
      return bits[j];
    endfunction

    function int ideal_of(bit b0, bit b1, bit b2);
      return int'(cfg.g0) * (b0 ? 1 : -1) + int'(cfg.g1) * (b1 ? 1 : -1) +
          int'(cfg.g2) * (b2 ? 1 : -1);
    endfunction

    function int ideal_at(int j);
      return ideal_of(bit_at(j), bit_at(j - 1), bit_at(j - 2));
    endfunction

    // Symbol time of a sample position
    function real symbol_time(longint position);
      return real'(position) / real'(PosOne) / symbol_period - phase;
    endfunction

    // Equalized value at a sample position, 4 fraction bits
    function int y_at(longint position, tb_random rng);
      real time_now, fraction, value;
      int whole, result;
      time_now = symbol_time(position);
      whole = $floor(time_now);
      fraction = time_now - real'(whole);
      value = 16.0 *
          ((1.0 - fraction) * real'(ideal_at(whole)) + fraction * real'(ideal_at(whole + 1)));
      result = int'($floor(value + 0.5));
      if (noise > 0) result += rng.range(-noise, noise);
      if (result > 32767) result = 32767;
      if (result < -32768) result = -32768;
      return result;
    endfunction
  endclass

  // Largest group phase error seen by any model
  longint largest_error = 0;

  // Loop model of one sector, written from the interface specification
  class timing_model;
    sector_plan plan;
    int acq_end;
    int delay[READERS];
    longint skew2;
    int base_addr;

    longint t;
    longint f;
    bit clamp;
    int placed;
    longint last_f;
    longint last_t;
    int last_tap[READERS];

    int y[int];
    int d[int];
    bit bits[int];
    longint error[int];

    longint zps_x;
    longint zps_y;
    bit phase_ready;
    int phi;
    bit jump_used;

    bit found;
    int found_group;

    function new(sector_plan plan, longint f_start, int base_addr);
      this.plan = plan;
      acq_end = (int'(plan.cfg.acq_groups) < AcqMin) ? AcqMin : int'(plan.cfg.acq_groups);
      delay[0] = int'(plan.cfg.r1_delay);
      delay[1] = int'(plan.cfg.r2_delay);
      skew2 = longint'(plan.cfg.r2_frac) * 1024;
      this.base_addr = base_addr;
      t = 0;
      f = f_start;
      clamp = 1'b0;
      placed = 0;
      last_f = 0;
      last_t = 0;
      last_tap = '{0, 0};
      zps_x = 0;
      zps_y = 0;
      phase_ready = 1'b0;
      phi = 0;
      jump_used = 1'b0;
      found = 1'b0;
      found_group = 0;
    endfunction

    // Where the error of group m comes from
    function void error_source(int m, output bit apply, output bit acq, output int source);
      apply = 1'b0;
      acq = 1'b0;
      source = 0;
      if (m - DelayAcq >= ZpsApply && m - DelayAcq < acq_end) begin
        apply = 1'b1;
        acq = 1'b1;
        source = m - DelayAcq;
      end else if (m - DelayTrk >= acq_end) begin
        apply  = 1'b1;
        source = m - DelayTrk;
      end
    endfunction

    // Steps 1 to 5 of the next group, without changing the state
    function bit predict(output step_s step, output string problem);
      longint e, f_raw, prop, adv_raw;
      int kp, ki;
      problem = "";
      step.index = placed;
      error_source(placed, step.apply, step.acq, step.source);
      step.freq = f;
      step.clamp = 1'b0;
      step.freq_low = 1'b0;
      step.freq_high = 1'b0;
      step.advance_low = 1'b0;
      step.advance_high = 1'b0;
      step.jump = 1'b0;
      prop = 0;
      if (step.apply) begin
        if (!error.exists(step.source)) begin
          problem = $sformatf("no error of group %0d for group %0d", step.source, placed);
          return 1'b0;
        end
        e = error[step.source];
        kp = step.acq ? int'(plan.cfg.kp_acq) : int'(plan.cfg.kp_trk);
        ki = step.acq ? int'(plan.cfg.ki_acq) : int'(plan.cfg.ki_trk);
        f_raw = f - (e >>> ki);
        if (f_raw < 0) begin
          step.freq = 0;
          step.freq_low = 1'b1;
        end else if (f_raw > FreqLimit) begin
          step.freq = FreqLimit;
          step.freq_high = 1'b1;
        end else begin
          step.freq = f_raw;
        end
        prop = e >>> kp;
      end
      step.period = PosOne + (step.freq >> 8);
      step.base   = t;
      for (int k = 0; k < LANES; k++) step.x[k] = t + (k + 1) * step.period;
      adv_raw = 4 * step.period - prop;
      if (adv_raw < AdvanceLow) begin
        step.advance = AdvanceLow;
        step.advance_low = 1'b1;
      end else if (adv_raw > AdvanceHigh) begin
        step.advance = AdvanceHigh;
        step.advance_high = 1'b1;
      end else begin
        step.advance = adv_raw;
      end
      step.clamp = step.freq_low || step.freq_high || step.advance_low || step.advance_high;
      if (placed == ZpsApply - 1) begin
        if (!phase_ready) begin
          problem = $sformatf("no zero-phase start before group %0d", ZpsApply - 1);
          return 1'b0;
        end
        step.jump = 1'b1;
        step.advance += (longint'(phi) * step.period) >> 6;
      end
      return 1'b1;
    endfunction

    function longint reader_position(step_s step, int lane, int reader);
      return step.x[lane] + (reader == 1 ? skew2 : 0);
    endfunction

    // Raw sample index of tap 0 of an instant
    function longint tap_index(step_s step, int lane, int reader);
      return (reader_position(step, lane, reader) >>> 16) - INTERP_LEAD - delay[reader];
    endfunction

    // Both delayed streams hold the group's last tap
    function bit placeable(step_s step, longint count);
      for (int reader = 0; reader < READERS; reader++) begin
        if ((reader_position(step, LANES - 1, reader) >>> 16) + 4 >= count) return 1'b0;
      end
      return 1'b1;
    endfunction

    function jeq_instant_t instant(step_s step, int lane, int reader);
      jeq_instant_t value;
      longint position, tap0;
      position = reader_position(step, lane, reader);
      tap0 = tap_index(step, lane, reader);
      value.addr = WINDOW_ADDR_W'(longint'(base_addr) + tap0);
      value.zeros = (tap0 >= 0) ? 4'd0 : (tap0 <= -8) ? 4'd8 : 4'(-tap0);
      value.phase = PHASE_W'(position >> 10);
      return value;
    endfunction

    // Step 6, once the group is placed
    function void commit(step_s step);
      f = step.freq;
      clamp = clamp || step.clamp;
      last_f = step.freq;
      last_t = step.base;
      for (int reader = 0; reader < READERS; reader++) begin
        last_tap[reader] = int'(tap_index(step, 0, reader));
      end
      t = t + step.advance;
      placed++;
      if (step.jump) jump_used = 1'b1;
    endfunction

    // Preamble decision for the signs of y[k-1] and y[k]
    function int preamble_ideal(int earlier, int later);
      int g0, g1, g2;
      g0 = int'(plan.cfg.g0);
      g1 = int'(plan.cfg.g1);
      g2 = int'(plan.cfg.g2);
      if (earlier >= 0 && later >= 0) return -g0 + g1 + g2;
      if (earlier >= 0 && later < 0) return -g0 - g1 + g2;
      if (earlier < 0 && later < 0) return g0 - g1 - g2;
      return g0 + g1 - g2;
    endfunction

    function longint reduce(int value);
      return longint'(value) >>> 2;
    endfunction

    // The equalized values of a group, as the FIR gives them
    function void take_y(int group, int values[LANES]);
      for (int k = 0; k < LANES; k++) y[4*group+k] = values[k];
      if (group >= ZpsFirst && group < ZpsFirst + ZpsGroups) begin
        zps_x += reduce(values[0]) - reduce(values[2]);
        zps_y += reduce(values[1]) - reduce(values[3]);
        if (group == ZpsFirst + ZpsGroups - 1) zero_phase();
      end
      if (group >= ZpsApply && group < acq_end) begin
        longint sum;
        sum = 0;
        for (int k = 4 * group; k < 4 * group + 4; k++) begin
          sum += reduce(y[k-1]) * preamble_ideal(y[k-1], y[k]) -
              reduce(y[k]) * preamble_ideal(y[k-2], y[k-1]);
        end
        error[group] = sum;
        if (sum > largest_error || -sum > largest_error) largest_error = sum < 0 ? -sum : sum;
      end
    endfunction

    // The decisions of a group, as the Viterbi gives them
    function void take_decisions(int group, int ideal[LANES]);
      for (int k = 0; k < LANES; k++) d[4*group+k] = ideal[k];
      if (group >= acq_end) begin
        longint sum;
        sum = 0;
        for (int k = 4 * group; k < 4 * group + 4; k++) begin
          sum += reduce(y[k-1]) * d[k] - reduce(y[k]) * d[k-1];
        end
        error[group] = sum;
        if (sum > largest_error || -sum > largest_error) largest_error = sum < 0 ? -sum : sum;
      end
    endfunction

    // CORDIC angle of a vector, a quarter turn being 4096
    function int angle(longint vx, longint vy);
      longint x, y, x_next, y_next;
      int z;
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
          x_next = x + (y >>> i);
          y_next = y - (x >>> i);
          z += Angles[i];
        end else begin
          x_next = x - (y >>> i);
          y_next = y + (x >>> i);
          z -= Angles[i];
        end
        x = x_next;
        y = y_next;
      end
      return z;
    endfunction

    function void zero_phase();
      int g0, g1, g2, z_m, z_t;
      g0 = int'(plan.cfg.g0);
      g1 = int'(plan.cfg.g1);
      g2 = int'(plan.cfg.g2);
      z_m = angle(zps_x, zps_y);
      z_t = angle(g0 + g1 - g2, -g0 + g1 + g2);
      phi = ((z_m - z_t + 32) >>> 6) & 63;
      phase_ready = 1'b1;
    endfunction

    // The frequency term carries when the mark's group had its tracking error applied
    function bit carries();
      return found && found_group + DelayTrk <= placed - 1 && !clamp;
    endfunction
  endclass

  // Record waiting for its cycle on a stream
  typedef struct {
    longint cycle;
    jeq_hdr_t hdr;
    jeq_y_lanes_t y;
    jeq_decision_t dec;
    bit mark;
    int mark_group;
  } pending_s;

  // What the placement record of the last cycle must hold
  typedef struct {
    bit valid;
    jeq_hdr_t hdr;
    jeq_instants_t [READERS-1:0] instants;
    jeq_end_t end_state;
    longint base;
  } expect_s;

  // What the interpolators must give for a record
  typedef struct {
    longint cycle;
    jeq_hdr_t hdr;
    jeq_u_lanes_t u[READERS];
    jeq_end_t end_state;
  } u_expect_s;

  class timing_test;
    virtual timing_if bus;
    tb_random rng;
    string profile;
    int sector_target;
    int fir_delay;
    int vit_delay;
    int errors;

    // Sectors in order, and the one whose beats arrive
    sector_plan plans[$];
    int input_sector;
    int input_beat;
    int wptr;
    bit slot_busy[SLOTS];
    int next_slot;

    // Intake model
    jeq_sector_t queue[$];
    int queue_plan[$];

    // Loop model of the sector being placed
    timing_model model;
    int model_sector;
    bit carry_valid;
    longint carry_freq;
    expect_s expected;

    // Streams into the unit
    pending_s fir_stream[$];
    pending_s dec_stream[$];
    pending_s mark_stream[$];
    jeq_decision_t held_decisions[$];
    int slot_release[SLOTS];

    longint cycle;
    int sectors_done;
    int groups_checked;
    int acq_applied;
    int trk_applied;
    int coasted;
    int jumps;
    int clamp_freq_low;
    int clamp_freq_high;
    int clamp_advance_low;
    int clamp_advance_high;
    int carries_taken;
    int carries_refused;
    int empty_sectors;
    int max_queue;
    int max_held;
    longint jump_wait_from;
    int jump_latency;
    int lost_sectors;
    int resets;
    int u_checked;
    real lock_square;
    int lock_count;
    u_expect_s u_expected[$];

    function new(virtual timing_if bus, string profile, int seed, int sectors, int fir_delay,
                 int vit_delay);
      this.bus = bus;
      this.profile = profile;
      rng = new(seed);
      sector_target = sectors;
      this.fir_delay = fir_delay;
      this.vit_delay = vit_delay;
      errors = 0;
      resets = 0;
      lock_square = 0.0;
      lock_count = 0;
      input_sector = 0;
      input_beat = 0;
      wptr = 0;
      next_slot = 0;
      model_sector = 0;
      carry_valid = 1'b0;
      carry_freq = 0;
      expected.valid = 1'b0;
      jump_wait_from = -1;
      cycle = 0;
      foreach (slot_busy[slot]) begin
        slot_busy[slot] = 1'b0;
        slot_release[slot] = -1;
      end
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= 20) $display("ERROR: cycle %0d: %s", cycle, message);
    endfunction

    // Draw the configuration and channel of a sector for the profile
    function sector_plan make_plan(int number);
      sector_plan plan;
      string kind;
      int symbols;
      real offset;
      plan = new();
      plan.number = number;
      kind = profile;
      if (profile == "random" || profile == "reset") begin
        case (rng.range(
            0, 5
        ))
          0: kind = "lock";
          1: kind = "clamp";
          2: kind = "short";
          3: kind = "skew";
          4: kind = "carry";
          default: kind = "switch";
        endcase
      end
      plan.cfg = '0;
      plan.cfg.tag = TAG_W'(number);
      plan.cfg.g0 = SAMPLE_W'(rng.range(8, 24));
      plan.cfg.g1 = SAMPLE_W'(rng.range(20, 40));
      plan.cfg.g2 = SAMPLE_W'(rng.range(4, 24));
      plan.cfg.ratio = FREQ_W'(rng.range(83886, 4110418));
      plan.cfg.ratio_written = rng.chance(20);
      plan.cfg.r1_delay = '0;
      plan.cfg.r2_delay = SKEW_W'(rng.range(0, 3));
      plan.cfg.r2_frac = PHASE_W'(rng.range(0, 63));
      plan.cfg.kp_acq = SHIFT_W'(rng.range(3, 5));
      plan.cfg.ki_acq = SHIFT_W'(rng.range(5, 8));
      plan.cfg.kp_trk = SHIFT_W'(rng.range(5, 7));
      plan.cfg.ki_trk = SHIFT_W'(rng.range(8, 11));
      plan.cfg.acq_groups = 8'(rng.range(24, 48));
      plan.beats = rng.range(150, 400);
      plan.gap_percent = rng.range(0, 10);
      offset = (rng.unit() - 0.5) * 0.004;
      plan.phase = rng.unit();
      plan.gain = 1.0;
      plan.noise = rng.range(0, 8);
      plan.mark_group = -1;
      plan.lost = 1'b0;
      case (kind)
        "lock": begin
          // Start from RATIO, because a carried term belongs to another sector's period
          plan.cfg.ratio_written = 1'b1;
          // Register reset gains
          plan.cfg.kp_acq = 5'd4;
          plan.cfg.ki_acq = 5'd4;
          plan.cfg.kp_trk = 5'd5;
          plan.cfg.ki_trk = 5'd6;
        end
        "clamp": begin
          // Drive the loop into both clamps with the largest steps
          plan.cfg.g0 = SAMPLE_W'(rng.range(-128, 127));
          plan.cfg.g1 = SAMPLE_W'(rng.range(-128, 127));
          plan.cfg.g2 = SAMPLE_W'(rng.range(-128, 127));
          plan.cfg.ratio = rng.chance(50) ? FREQ_W'(0) :
              FREQ_W'(rng.chance(50) ? 4194304 : 8388607);
          offset = rng.chance(50) ? 0.3 : -0.3;
          plan.cfg.kp_acq = SHIFT_W'(rng.range(0, 2));
          plan.cfg.ki_acq = SHIFT_W'(rng.range(0, 3));
          plan.cfg.kp_trk = SHIFT_W'(rng.range(0, 2));
          plan.cfg.ki_trk = SHIFT_W'(rng.range(0, 3));
          plan.noise = rng.range(0, 400);
          plan.beats = rng.range(60, 250);
          // Saturate y in some sectors, for the largest phase errors
          if (rng.chance(40)) plan.gain = 2.0 + 8.0 * rng.unit();
          // or silent, which leaves the zero-phase start a zero vector
          if (rng.chance(10)) begin
            plan.gain  = 0.0;
            plan.noise = 0;
          end
          // or make it full-scale noise, with the targets at their rails
          if (rng.chance(20)) begin
            plan.gain   = 0.0;
            plan.noise  = 40000;
            plan.cfg.g0 = rng.chance(50) ? 8'sd127 : -8'sd128;
            plan.cfg.g1 = rng.chance(50) ? 8'sd127 : -8'sd128;
            plan.cfg.g2 = rng.chance(50) ? 8'sd127 : -8'sd128;
          end
        end
        "short": begin
          plan.beats = rng.chance(60) ? rng.range(1, 4) : rng.range(5, 40);
          plan.gap_percent = 0;
          plan.lost = rng.chance(15);
          // One beat at the largest delays, which places no group
          if (rng.chance(30)) begin
            plan.beats = 1;
            plan.cfg.r1_delay = SKEW_W'(63);
            plan.cfg.r2_delay = SKEW_W'(63);
          end else if (rng.chance(30)) begin
            plan.cfg.r1_delay = SKEW_W'(rng.range(0, 63));
            plan.cfg.r2_delay = SKEW_W'(rng.range(0, 63));
          end
        end
        "skew": begin
          plan.cfg.r1_delay = SKEW_W'(rng.range(0, 63));
          plan.cfg.r2_delay = SKEW_W'(rng.range(0, 63));
          plan.beats = rng.range(20, 200);
        end
        "carry": begin
          plan.cfg.ratio_written = rng.chance(30);
          plan.cfg.acq_groups = 8'(rng.range(24, 30));
          plan.beats = rng.range(70, 160);
        end
        "switch": begin
          plan.cfg.acq_groups = 8'(rng.range(0, 90));
          plan.beats = rng.range(100, 300);
        end
        default: ;
      endcase
      plan.symbol_period = (1.0 + real'(plan.cfg.ratio > 4194304 ? 4194304 : plan.cfg.ratio) /
                            16777216.0) * (1.0 + offset);
      if (plan.symbol_period < 0.8) plan.symbol_period = 0.8;
      symbols   = int'(real'(plan.beats * LANES) / plan.symbol_period) + 64;
      plan.bits = new[symbols];
      for (int j = 0; j < symbols; j++) begin
        if (j < 4 * (int'(plan.cfg.acq_groups) + 8)) plan.bits[j] = (j % 4) < 2;
        else plan.bits[j] = rng.chance(50);
      end
      plan.raw1 = new[plan.beats * LANES];
      plan.raw2 = new[plan.beats * LANES];
      foreach (plan.raw1[j]) begin
        plan.raw1[j] = rng.range(-128, 127);
        plan.raw2[j] = rng.range(-128, 127);
      end

      // Mark group, early enough to carry or not
      if (kind != "short" && rng.chance(75)) begin
        int acq_end;
        acq_end = int'(plan.cfg.acq_groups) < AcqMin ? AcqMin : int'(plan.cfg.acq_groups);
        plan.mark_group = acq_end + rng.range(0, 40);
        // Aim at the last group whose tracking error is applied, on either side
        if (kind == "carry" && rng.chance(60)) begin
          int groups;
          groups = int'((real'(plan.beats * LANES) - 8.0) / (real'(LANES) * plan.symbol_period));
          plan.mark_group = groups - 1 - DelayTrk + rng.range(-2, 2);
          if (plan.mark_group < acq_end) plan.mark_group = acq_end;
        end
      end
      return plan;
    endfunction

    // Beat source: sectors in order, with gaps, each waiting for a free slot unless it is lost
    function void drive_input(output bit beat, output bit first, output bit last,
                              output int plan_index);
      sector_plan plan;
      beat = 1'b0;
      first = 1'b0;
      last = 1'b0;
      plan_index = input_sector;
      bus.s_valid = 1'b0;
      bus.s_data = '0;
      bus.s_user = '0;
      bus.s_last = 1'b0;
      bus.slot_free = !slot_busy[next_slot];
      bus.slot_next = SLOT_W'(next_slot);
      if (input_sector >= sector_target) return;
      if (input_sector >= plans.size()) plans.push_back(make_plan(input_sector));
      plan = plans[input_sector];
      if (rng.chance(plan.gap_percent)) return;
      if (input_beat == 0) begin
        if (plan.lost) begin
          bus.slot_free = 1'b0;
        end else begin
          if (slot_busy[next_slot]) return;
          plan.slot = next_slot;
          bus.cfg_table[next_slot] = plan.cfg;
        end
        first = 1'b1;
      end
      beat = 1'b1;
      bus.s_valid = 1'b1;
      bus.s_user = plan.cfg.tag;
      for (int k = 0; k < LANES; k++) begin
        bus.s_data[k*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'(plan.raw1[input_beat*LANES+k]);
        bus.s_data[(LANES+k)*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'(plan.raw2[input_beat*LANES+k]);
      end
      input_beat++;
      if (input_beat == plan.beats) begin
        bus.s_last = 1'b1;
        last = 1'b1;
        input_beat = 0;
        input_sector++;
      end
    endfunction

    // Check the slot request of a first beat
    function void check_take(bit beat, bit first, int plan_index);
      sector_plan plan;
      bit want_take, want_lost;
      want_take = 1'b0;
      want_lost = 1'b0;
      if (beat && first) begin
        plan = plans[plan_index];
        want_take = !plan.lost;
        want_lost = plan.lost;
      end
      if (bus.take !== want_take || bus.lost !== want_lost) begin
        fail(
            $sformatf(
            "slot request take %b lost %b, expected %b %b", bus.take, bus.lost, want_take, want_lost
            ));
      end else if (want_take && (bus.take_slot !== SLOT_W'(plan.slot) ||
                                 bus.take_tag !== plan.cfg.tag)) begin
        fail($sformatf(
             "slot %0d tag %0d taken, expected %0d %0d",
             bus.take_slot,
             bus.take_tag,
             plan.slot,
             plan.cfg.tag
             ));
      end
      if (want_take) begin
        slot_busy[plan.slot] = 1'b1;
        next_slot = (next_slot + 1) % SLOTS;
      end
      if (want_lost) lost_sectors++;
      if (bus.s_ready !== 1'b1) fail("the intake is not ready outside reset");
    endfunction

    // Intake queue update at the end of the cycle
    function void update_queue(bit beat, bit first, bit last, int plan_index);
      if (bus.pop) begin
        void'(queue.pop_front());
        void'(queue_plan.pop_front());
      end
      if (beat && plans[plan_index].lost) begin
        if (last) sectors_done++;
        beat = 1'b0;
      end
      if (beat && first && queue.size() >= QueueDepth) fail("sector queue full at a first beat");
      if (beat && first) begin
        jeq_sector_t entry;
        entry.slot  = SLOT_W'(plans[plan_index].slot);
        entry.base  = WINDOW_ADDR_W'(wptr);
        entry.count = COUNT_W'(LANES);
        entry.ended = last;
        queue.push_back(entry);
        queue_plan.push_back(plan_index);
      end else if (beat) begin
        queue[queue.size()-1].count += COUNT_W'(LANES);
        queue[queue.size()-1].ended = last;
      end
      if (beat) wptr = (wptr + LANES) % WindowDepth;
      if (queue.size() > max_queue) max_queue = queue.size();
    endfunction

    // The intake's queue against the model's
    function void check_queue();
      if (bus.head_valid !== (queue.size() > 0) || bus.next_valid !== (queue.size() > 1)) begin
        fail($sformatf(
             "intake holds valid %b %b, the model %0d sectors",
             bus.head_valid,
             bus.next_valid,
             queue.size()
             ));
        return;
      end
      if (queue.size() > 0 && bus.head !== queue[0]) begin
        fail($sformatf("intake head %p, expected %p", bus.head, queue[0]));
      end
      if (queue.size() > 1 && bus.next !== queue[1]) begin
        fail($sformatf("intake next %p, expected %p", bus.next, queue[1]));
      end
    endfunction

    // Cycles from the placement of the zero-phase start's last group to the jump
    function void measure_jump();
      if (bus.dut_start) jump_wait_from = -1;
      if (jump_wait_from >= 0 && bus.dut_jump_valid) begin
        if (int'(cycle - jump_wait_from) > jump_latency)
          jump_latency = int'(cycle - jump_wait_from);
        jump_wait_from = -1;
      end
      if (bus.dut_place && int'(bus.dut_index) == ZpsFirst + ZpsGroups - 1) begin
        jump_wait_from = cycle;
      end
    endfunction

    // Start the model on the sector the unit takes next
    function void start_model(int position);
      sector_plan plan;
      longint ratio, f_start;
      plan  = plans[queue_plan[position]];
      ratio = longint'(plan.cfg.ratio) > FreqLimit ? FreqLimit : longint'(plan.cfg.ratio);
      if (carry_valid && !plan.cfg.ratio_written) begin
        f_start = carry_freq;
        carries_taken++;
      end else begin
        f_start = ratio;
        if (carry_valid) carries_refused++;
      end
      model = new(plan, f_start, int'(queue[position].base));
      model_sector = queue_plan[position];
    endfunction

    // Symbol values of a placed group and its genie decisions
    function void produce(step_s step);
      sector_plan plan;
      int values[LANES];
      int ideal[LANES];
      jeq_hdr_t hdr;
      pending_s record;
      jeq_decision_t decision;
      plan = model.plan;
      for (int k = 0; k < LANES; k++) values[k] = plan.y_at(step.x[k], rng);
      model.take_y(step.index, values);

      hdr = '{
          valid: 1'b1,
          last: 1'b0,
          slot: SLOT_W'(plan.slot),
          index: GROUP_W'(step.index),
          acq: step.index < model.acq_end
      };
      record.cycle = cycle + 1 + fir_delay;
      record.hdr = hdr;
      for (int k = 0; k < LANES; k++) record.y[k] = Y_W'(values[k]);
      fir_stream.push_back(record);

      // The Viterbi decides the bit nearest each instant
      decision = '0;
      decision.hdr = hdr;
      decision.decided = 1'b1;
      for (int k = 0; k < LANES; k++) begin
        int symbol;
        bit b0, b1, b2;
        symbol = 4 * step.index + k;
        b0 = plan.bit_at(int'($floor(plan.symbol_time(step.x[k]) + 0.5)));
        decision.bits[k] = b0;
        model.bits[symbol] = b0;
        b1 = (symbol >= 1) ? model.bits[symbol-1] : plan.bit_at(-1);
        b2 = (symbol >= 2) ? model.bits[symbol-2] : plan.bit_at(-2);
        ideal[k] = plan.ideal_of(b0, b1, b2);
        decision.ideal[k] = IDEAL_W'(ideal[k]);
        decision.y[k] = Y_W'(values[k]);
      end
      model.take_decisions(step.index, ideal);
      held_decisions.push_back(decision);

      // A group's decisions leave after group g + 4
      if (held_decisions.size() > 4) release_decision(1'b1);
    endfunction

    function void release_decision(bit decided);
      pending_s record;
      jeq_decision_t decision;
      decision = held_decisions.pop_front();
      decision.decided = decided;
      record.cycle = cycle + 1 + vit_delay;
      record.dec = decision;
      dec_stream.push_back(record);
      if (decided && int'(decision.hdr.index) == model.plan.mark_group) begin
        pending_s mark;
        mark.cycle = record.cycle + 2;
        mark.mark = 1'b1;
        mark.mark_group = int'(decision.hdr.index);
        mark.hdr = decision.hdr;
        mark_stream.push_back(mark);
      end
    endfunction

    // Check a group the unit places in this cycle
    function void check_place();
      step_s step;
      string problem;
      bit apply, acq;
      int source;
      if (model == null) begin
        fail("a group is placed before any sector");
        return;
      end
      if (!model.predict(step, problem)) begin
        fail(problem);
        return;
      end
      if (int'(bus.dut_index) != step.index) begin
        fail($sformatf("placed group %0d, the model is at group %0d", bus.dut_index, step.index));
      end
      if (!model.placeable(step, longint'(bus.head.count))) begin
        fail($sformatf(
             "group %0d placed before its last tap arrived (count %0d)", step.index, bus.head.count
             ));
      end

      // The error read now is the one of the group after the next
      model.error_source(step.index + 2, apply, acq, source);
      if (bus.dut_read != apply) begin
        fail($sformatf(
             "error read %0b at group %0d, the model applies %0b at group %0d",
             bus.dut_read,
             step.index,
             apply,
             step.index + 2
             ));
      end else if (apply && int'(bus.dut_read_key) != source % QueueKeys) begin
        fail($sformatf(
             "error of key %0d read for group %0d, expected group %0d",
             bus.dut_read_key,
             step.index + 2,
             source
             ));
      end

      // Timing error against the nearest symbol over the last 16 acquisition groups
      // Groups before the jump are left out, because their phase is still the channel's.
      if (step.index >= model.acq_end - 16 && step.index >= ZpsApply &&
          step.index < model.acq_end) begin
        for (int k = 0; k < LANES; k++) begin
          real offset;
          offset = model.plan.symbol_time(step.x[k]);
          offset = offset - $floor(offset + 0.5);
          lock_square += offset * offset;
          lock_count++;
        end
      end

      if (step.apply && step.acq) acq_applied++;
      else if (step.apply) trk_applied++;
      else if (step.index >= ZpsApply + DelayAcq) coasted++;
      if (step.jump && model.phi != 0) jumps++;
      if (step.freq_low) clamp_freq_low++;
      if (step.freq_high) clamp_freq_high++;
      if (step.advance_low) clamp_advance_low++;
      if (step.advance_high) clamp_advance_high++;

      expected.valid = 1'b1;
      expected.hdr = '{
          valid: 1'b1,
          last: 1'b0,
          slot: SLOT_W'(model.plan.slot),
          index: GROUP_W'(step.index),
          acq: step.index < model.acq_end
      };
      for (int reader = 0; reader < READERS; reader++) begin
        for (int k = 0; k < LANES; k++) begin
          expected.instants[reader][k] = model.instant(step, k, reader);
        end
      end
      expected.base = step.base;
      expect_u(step);
      model.commit(step);
      produce(step);
      groups_checked++;
    endfunction

    // Interpolated values of a group, from the raw samples and the table
    function void expect_u(step_s step);
      u_expect_s record;
      record.cycle = cycle + 3;
      record.hdr = expected.hdr;
      record.end_state = '0;
      for (int reader = 0; reader < READERS; reader++) begin
        for (int k = 0; k < LANES; k++) begin
          longint tap0, sum;
          int phase;
          tap0  = model.tap_index(step, k, reader);
          phase = int'((model.reader_position(step, k, reader) >> 10) & 63);
          sum   = 32;
          for (int i = 0; i < INTERP_TAPS; i++) begin
            sum += longint'(COEF[phase][i]) * longint'(model.plan.raw(reader, tap0 + i));
          end
          record.u[reader][k] = U_W'(sum >>> 6);
        end
      end
      u_expected.push_back(record);
    endfunction

    // Check what the interpolators give in this cycle
    function void check_u();
      u_expect_s record;
      bit due;
      due = u_expected.size() > 0 && u_expected[0].cycle == cycle;
      for (int reader = 0; reader < READERS; reader++) begin
        if (bus.u_hdr[reader].valid && !due) begin
          fail($sformatf("interpolator %0d gives a record unexpected", reader + 1));
        end else if (due && !bus.u_hdr[reader].valid) begin
          fail($sformatf("interpolator %0d misses group %0d", reader + 1, u_expected[0].hdr.index));
        end
      end
      if (!due) return;
      record = u_expected.pop_front();
      for (int reader = 0; reader < READERS; reader++) begin
        if (bus.u_hdr[reader] !== record.hdr) begin
          fail($sformatf(
               "interpolator %0d header %p, expected %p", reader + 1, bus.u_hdr[reader], record.hdr
               ));
        end else if (record.hdr.last && bus.u_end[reader] !== record.end_state) begin
          fail($sformatf(
               "interpolator %0d end state %p, expected %p",
               reader + 1,
               bus.u_end[reader],
               record.end_state
               ));
        end else if (!record.hdr.last && bus.u[reader] !== record.u[reader]) begin
          fail($sformatf(
               "interpolator %0d group %0d u %p, expected %p",
               reader + 1,
               record.hdr.index,
               bus.u[reader],
               record.u[reader]
               ));
        end
      end
      if (!record.hdr.last) u_checked++;
    endfunction

    // Check a sector the unit closes in this cycle
    function void check_finish();
      step_s step;
      string problem;
      pending_s record;
      if (model == null) begin
        fail("a sector closes before any sector");
        return;
      end
      if (!bus.head.ended) fail("a sector closes before its last beat");
      if (int'(bus.dut_index) != model.placed) begin
        fail($sformatf("sector closes at group %0d, the model at %0d", bus.dut_index, model.placed
             ));
      end
      if (model.predict(step, problem) && model.placeable(step, longint'(bus.head.count))) begin
        fail($sformatf("sector closes though group %0d can be placed", model.placed));
      end
      if (!bus.pop) fail("the closing sector is not popped");

      expected.valid = 1'b1;
      expected.hdr = '{
          valid: 1'b1,
          last: 1'b1,
          slot: SLOT_W'(model.plan.slot),
          index: GROUP_W'(model.placed),
          acq: 1'b0
      };
      if (model.placed == 0) begin
        expected.end_state = '0;
        empty_sectors++;
      end else begin
        expected.end_state = '{
            clamp: model.clamp,
            freq: FREQ_W'(model.last_f),
            phase: POS_FRAC'(model.last_t)
        };
      end

      begin
        u_expect_s end_record;
        end_record.cycle = cycle + 3;
        end_record.hdr = expected.hdr;
        end_record.end_state = expected.end_state;
        u_expected.push_back(end_record);
      end

      // End records down both streams, after the last four groups leave undecided
      record.cycle = cycle + 1 + fir_delay;
      record.hdr = expected.hdr;
      record.y = '0;
      fir_stream.push_back(record);
      while (held_decisions.size() > 0) release_decision(1'b0);
      record.dec = '0;
      record.dec.hdr = expected.hdr;
      record.dec.end_state = expected.end_state;
      record.cycle = cycle + 1 + vit_delay;
      dec_stream.push_back(record);
      slot_release[model.plan.slot] = int'(cycle) + vit_delay + 16;

      carry_valid = model.carries();
      carry_freq = model.last_f;
      sectors_done++;
      model = null;
    endfunction

    // Check the record the unit registered in the last cycle
    function void check_record();
      if (!expected.valid) begin
        if (bus.place_hdr.valid) fail("placement record without a placed group");
        return;
      end
      expected.valid = 1'b0;
      if (bus.place_hdr !== expected.hdr) begin
        fail($sformatf("header %p, expected %p", bus.place_hdr, expected.hdr));
        return;
      end
      if (expected.hdr.last) begin
        if (bus.place_end !== expected.end_state) begin
          fail($sformatf(
               "end state of sector %0d %p, expected %p",
               model_sector,
               bus.place_end,
               expected.end_state
               ));
        end
        return;
      end
      if (longint'(bus.dut_base) != expected.base) begin
        fail(
            $sformatf(
            "base_q %0d of group %0d, expected %0d", bus.dut_base, expected.hdr.index, expected.base
            ));
      end
      for (int reader = 0; reader < READERS; reader++) begin
        for (int k = 0; k < LANES; k++) begin
          if (bus.place_instants[reader][k] !== expected.instants[reader][k]) begin
            fail($sformatf(
                 "group %0d reader %0d lane %0d instant %p, expected %p",
                 expected.hdr.index,
                 reader + 1,
                 k,
                 bus.place_instants[reader][k],
                 expected.instants[reader][k]
                 ));
          end
        end
      end
    endfunction

    // Samples held in the windows: from the last placed tap 0 of the head sector on
    function void check_held();
      int held;
      if (queue.size() == 0 || model == null) return;
      for (int reader = 0; reader < READERS; reader++) begin
        int oldest;
        oldest = model.placed == 0 ? 0 : (model.last_tap[reader] < 0 ? 0 : model.last_tap[reader]);
        held   = int'(queue[0].count) - oldest;
        for (int entry = 1; entry < queue.size(); entry++) held += int'(queue[entry].count);
        if (held > max_held) max_held = held;
        if (held > WindowDepth) begin
          fail($sformatf("reader %0d holds %0d samples in its window", reader + 1, held));
        end
      end
    endfunction

    function void idle_inputs();
      bus.s_valid = 1'b0;
      bus.s_data = '0;
      bus.s_user = '0;
      bus.s_last = 1'b0;
      bus.slot_free = 1'b1;
      bus.slot_next = '0;
      drive_streams();
    endfunction

    function void drive_streams();
      bus.fir_hdr = '0;
      bus.fir_y = '0;
      bus.dec = '0;
      bus.mark_valid = 1'b0;
      bus.mark_slot = '0;
      bus.mark_group = '0;
      if (fir_stream.size() > 0 && fir_stream[0].cycle <= cycle) begin
        pending_s record;
        record = fir_stream.pop_front();
        bus.fir_hdr = record.hdr;
        bus.fir_y = record.y;
      end
      if (dec_stream.size() > 0 && dec_stream[0].cycle <= cycle) begin
        pending_s record;
        record  = dec_stream.pop_front();
        bus.dec = record.dec;
      end
      if (mark_stream.size() > 0 && mark_stream[0].cycle <= cycle) begin
        pending_s record;
        record = mark_stream.pop_front();
        bus.mark_valid = 1'b1;
        bus.mark_slot = record.hdr.slot;
        bus.mark_group = GROUP_W'(record.mark_group);
        if (model != null && SLOT_W'(model.plan.slot) == record.hdr.slot && !model.found) begin
          model.found = 1'b1;
          model.found_group = record.mark_group;
        end
      end
    endfunction

    // Reset the unit in the middle of its work and forget everything in flight
    task reset_in_flight();
      int cycles;
      cycles = rng.range(1, 4);
      bus.rst_ni = 1'b0;
      idle_inputs();
      if (input_beat != 0) begin
        if (plans[input_sector].lost) sectors_done++;
        input_beat = 0;
        input_sector++;
      end
      sectors_done += queue.size();
      queue.delete();
      queue_plan.delete();
      model = null;
      expected.valid = 1'b0;
      u_expected.delete();
      fir_stream.delete();
      dec_stream.delete();
      mark_stream.delete();
      held_decisions.delete();
      carry_valid = 1'b0;
      wptr = 0;
      next_slot = 0;
      foreach (slot_busy[slot]) begin
        slot_busy[slot] = 1'b0;
        slot_release[slot] = -1;
      end
      resets++;
      repeat (cycles) begin
        // Offer beats, which the intake must refuse in reset
        bus.s_valid = rng.chance(50);
        bus.s_last = rng.chance(50);
        bus.slot_free = rng.chance(50);
        #1;
        if (bus.s_ready !== 1'b0 || bus.take !== 1'b0 || bus.lost !== 1'b0) begin
          fail($sformatf(
               "the intake answers a beat in reset: ready %b take %b lost %b",
               bus.s_ready,
               bus.take,
               bus.lost
               ));
        end
        @(negedge bus.clk_i);
        cycle++;
      end
      idle_inputs();
      bus.rst_ni = 1'b1;
    endtask

    task run();
      bit beat, first, last;
      int plan_index;
      int idle;
      $display("timing test: profile %s, %0d sectors, FIR delay %0d, Viterbi delay %0d", profile,
               sector_target, fir_delay, vit_delay);
      idle = 0;
      idle_inputs();
      while (sectors_done < sector_target && idle < 5000) begin
        @(negedge bus.clk_i);
        cycle++;
        if (profile == "reset" && rng.range(0, 1999) == 0) begin
          reset_in_flight();
          continue;
        end

        // Free the slots of finished sectors
        foreach (slot_release[slot]) begin
          if (slot_release[slot] >= 0 && longint'(slot_release[slot]) <= cycle) begin
            slot_busy[slot] = 1'b0;
            slot_release[slot] = -1;
          end
        end

        drive_streams();
        drive_input(beat, first, last, plan_index);
        #1;

        check_queue();
        check_take(beat, first, plan_index);
        check_u();
        check_record();
        if (bus.dut_place && bus.dut_finish) fail("place and close in one cycle");
        if (bus.dut_start) begin
          if (queue.size() == 0) fail("a sector starts with an empty queue");
          else if (bus.dut_active) begin
            if (!bus.dut_finish) fail("a sector starts while another is open");
          end
        end
        measure_jump();
        if (bus.dut_place) check_place();
        else if (bus.dut_active && model != null && !bus.dut_finish) begin
          step_s step;
          string problem;
          if (model.predict(step, problem) && model.placeable(step, longint'(bus.head.count))) begin
            fail($sformatf("group %0d can be placed but waits", model.placed));
          end
        end
        if (bus.dut_finish) check_finish();
        else if (bus.pop) fail("pop without a closing sector");

        // The model takes the sector the unit starts
        if (bus.dut_start) start_model(bus.dut_active ? 1 : 0);

        update_queue(beat, first, last, plan_index);
        check_held();
        idle = (bus.dut_place || bus.dut_finish || beat) ? 0 : idle + 1;
        if (sectors_done > 0 && bus.dut_finish && sectors_done % 10 == 0) begin
          $display("cycle %0d: %0d sectors, %0d groups checked, %0d errors", cycle, sectors_done,
                   groups_checked, errors);
        end
      end
      if (sectors_done < sector_target) fail($sformatf("only %0d sectors closed", sectors_done));
      $display(
          "sectors %0d (%0d without groups), groups %0d, errors applied %0d acquisition %0d tracking, %0d coasting",
          sectors_done, empty_sectors, groups_checked, acq_applied, trk_applied, coasted);
      $display("jumps %0d, clamps f low %0d f high %0d advance low %0d advance high %0d", jumps,
               clamp_freq_low, clamp_freq_high, clamp_advance_low, clamp_advance_high);
      $display("carries taken %0d refused %0d, sector queue up to %0d, window up to %0d samples",
               carries_taken, carries_refused, max_queue, max_held);
      $display("lost sectors %0d, resets %0d, interpolated groups checked %0d", lost_sectors,
               resets, u_checked);
      $display("jump ready up to %0d cycles after the placement of group %0d", jump_latency,
               ZpsFirst + ZpsGroups - 1);
      $display("largest group phase error %0d (2^%0.2f)", largest_error, largest_error > 0 ? $ln
               (real'(largest_error)) / $ln(2.0) : 0.0);
      if (lock_count > 0) begin
        $display(
            "RMS timing error over the last 16 acquisition groups after the jump: %0.2f%% of a symbol",
            100.0 * $sqrt(lock_square / real'(lock_count)));
      end
    endtask
  endclass

endpackage
