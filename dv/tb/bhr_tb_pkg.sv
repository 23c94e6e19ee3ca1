// Top-level testbench classes

package bhr_tb_pkg;

  import bhr_pkg::S_TDATA_W;
  import bhr_pkg::S_TUSER_W;
  import bhr_pkg::M_TDATA_W;
  import bhr_pkg::M_TUSER_W;
  import bhr_pkg::TAG_W;
  import bhr_model_pkg::*;

  localparam int WIN_BEATS = bhr_pkg::WIN_BEATS;
  localparam int MAX_SECTOR_BITS = bhr_pkg::MAX_SECTOR_BITS;
  localparam int STATUS_DEPTH = bhr_pkg::STATUS_DEPTH;

  // Drivers act on the falling edge, monitors sample this long after it
  localparam time SAMPLE_DELAY = 4;

  localparam int MAX_SECTOR_BEATS = MAX_SECTOR_BITS / 2;

  // Port-level limits of the specification
  localparam int RESET_GUARD_CYCLES = 2;
  localparam int INIT_PASS_CYCLES = 200;
  localparam int STATUS_APPLY_CYCLES = 6;
  localparam int THROUGHPUT_LIMIT = 20576;
  localparam int LATENCY_LIMIT = 320;

  // Checks of the testbench itself
  localparam int APB_WAIT_LIMIT = 400;
  localparam int QUIET_LAG = 64;
  localparam int REPORT_LIMIT = 20;

  typedef class bhr_env;

  typedef int bhr_int3_t[3];

  // Fast generator for bulk stimulus, identical on every simulator
  class bhr_prng;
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

    // Roughly normal, from four uniform draws
    function int noise(int sigma);
      int sum = 0;
      for (int draw = 0; draw < 4; draw++) sum += range(-1000, 1000);
      return (sum * sigma * 866) / 1000000;
    endfunction
  endclass

  // Sector transaction
  typedef enum int {
    LEN_ONE_BEAT,
    LEN_SHORT,
    LEN_MULTIPLE,
    LEN_PARTIAL,
    LEN_RANDOM,
    LEN_FULL,
    LEN_FIXED
  } length_kind_e;

  typedef enum int {
    NOISE_LOW,
    NOISE_MID,
    NOISE_HIGH,
    NOISE_UNIFORM
  } noise_kind_e;

  typedef enum int {
    APRI_NONE,
    APRI_RANDOM,
    APRI_EXTREME,
    APRI_AGREE
  } apri_kind_e;

  typedef enum int {
    ERASE_NONE,
    ERASE_WINDOW_EDGE,
    ERASE_SECTOR_END,
    ERASE_SECTOR_START,
    ERASE_RANDOM,
    ERASE_SINGLES
  } erase_kind_e;

  typedef enum int {
    GAP_NONE,
    GAP_RANDOM,
    GAP_BURSTY
  } gap_kind_e;

  class bhr_sector;
    rand length_kind_e length_kind;
    rand int unsigned length_draw;
    rand noise_kind_e noise_kind;
    rand apri_kind_e apri_kind;
    rand erase_kind_e erase_kind;
    rand gap_kind_e gap_kind;
    rand int unsigned clip_percent;
    rand bit [TAG_W-1:0] tag;
    rand bit training;
    rand int unsigned data_seed;

    // Limits and fixed choices set before randomize()
    int max_beats = 2048;
    int fixed_beats = 32;
    bit fixed_length;

    // Choices that override the random kinds (negative: keep the random one)
    int erase_choice = -1;
    int apri_choice = -1;
    int gap_choice = -1;
    int noise_choice = -1;
    int clip_choice = -1;
    int target[3] = '{16, 32, 16};
    int pause_after_beat = -1;
    int pause_cycles = 0;

    // Payload, filled in post_randomize()
    int beats;
    int id;
    logic [S_TDATA_W-1:0] tdata[$];
    logic [S_TUSER_W-1:0] tuser[$];
    int gap_before[$];

    constraint kinds_c {
      length_kind dist {
        LEN_ONE_BEAT := 1,
        LEN_SHORT := 2,
        LEN_MULTIPLE := 2,
        LEN_PARTIAL := 3,
        LEN_RANDOM := 3
      };
      noise_kind dist {
        NOISE_LOW := 3,
        NOISE_MID := 4,
        NOISE_HIGH := 2,
        NOISE_UNIFORM := 1
      };
      apri_kind dist {
        APRI_NONE := 3,
        APRI_RANDOM := 3,
        APRI_EXTREME := 1,
        APRI_AGREE := 2
      };
      erase_kind dist {
        ERASE_NONE := 4,
        ERASE_WINDOW_EDGE := 2,
        ERASE_SECTOR_END := 1,
        ERASE_SECTOR_START := 1,
        ERASE_RANDOM := 1,
        ERASE_SINGLES := 1
      };
      gap_kind dist {
        GAP_NONE   := 2,
        GAP_RANDOM := 2,
        GAP_BURSTY := 1
      };
      clip_percent dist {
        0 := 6,
        [1 : 5] := 3,
        [6 : 30] := 1
      };
    }

    function int bits();
      return 2 * beats;
    endfunction

    function int sample_of(int index);
      return int'($signed(tdata[index/2][8*(index%2)+:8]));
    endfunction

    function int apri_of(int index);
      return int'($signed(tdata[index/2][16+8*(index%2)+:6]));
    endfunction

    function bit erase_of(int index);
      return tuser[index/2][index%2];
    endfunction

    // Beats from the length kind
    function int draw_beats(bhr_prng prng);
      int limit = (max_beats < 1) ? 1 : max_beats;
      int windows = (limit + WIN_BEATS - 1) / WIN_BEATS;
      case (length_kind)
        LEN_ONE_BEAT: return 1;
        LEN_SHORT:
        return (limit < 2) ? 1 : prng.range(2, (limit < WIN_BEATS - 1) ? limit : WIN_BEATS - 1);
        LEN_MULTIPLE: begin
          if (limit < WIN_BEATS) return limit;
          return WIN_BEATS * prng.range(1, limit / WIN_BEATS);
        end
        LEN_PARTIAL: begin
          int window_count;
          if (limit <= WIN_BEATS) return prng.range(1, limit);
          window_count = prng.range(1, windows - 1);
          return window_count * WIN_BEATS + prng.range(1, WIN_BEATS - 1);
        end
        LEN_FULL: return MAX_SECTOR_BEATS;
        LEN_FIXED: return fixed_beats;
        default: return prng.range(1, limit);
      endcase
    endfunction

    function void post_randomize();
      bhr_prng prng = new(longint'(data_seed) ^ (longint'(id) << 32));
      int count;
      bit data_bits[$];
      int symbols[$];
      int y[$];
      int apri[$];
      bit erase[$];
      int sigma;
      int burst_start = 0;
      int burst_length = 0;

      if (fixed_length) length_kind = LEN_FIXED;
      if (erase_choice >= 0) erase_kind = erase_kind_e'(erase_choice);
      if (apri_choice >= 0) apri_kind = apri_kind_e'(apri_choice);
      if (gap_choice >= 0) gap_kind = gap_kind_e'(gap_choice);
      if (noise_choice >= 0) noise_kind = noise_kind_e'(noise_choice);
      if (clip_choice >= 0) clip_percent = clip_choice;
      beats = draw_beats(prng);
      if (beats > MAX_SECTOR_BEATS && length_kind != LEN_FIXED) beats = MAX_SECTOR_BEATS;
      count = 2 * beats;

      // Draw the data bits, sometimes in long runs
      for (int k = 0; k < count; k++) begin
        bit value = prng.range(0, 1);
        if (k > 0 && prng.chance(noise_kind == NOISE_LOW ? 40 : 10)) value = data_bits[k-1];
        data_bits.push_back(value);
        symbols.push_back(value ? 1 : -1);
      end

      // Shape the samples with the target and add noise
      case (noise_kind)
        NOISE_LOW: sigma = 2;
        NOISE_MID: sigma = 8;
        default:   sigma = 20;
      endcase
      for (int k = 0; k < count; k++) begin
        int level = target[0] * symbols[k];
        int value;
        if (k >= 1) level += target[1] * symbols[k-1];
        if (k >= 2) level += target[2] * symbols[k-2];
        value = (noise_kind == NOISE_UNIFORM) ? prng.range(-128, 127) : level + prng.noise(sigma);
        if (clip_percent > 0 && prng.chance(clip_percent)) value = prng.chance(50) ? 127 : -128;
        if (value > 127) value = 127;
        if (value < -128) value = -128;
        y.push_back(value);
      end

      // Choose a-priori LLRs
      for (int k = 0; k < count; k++) begin
        int value = 0;
        case (apri_kind)
          APRI_RANDOM: if (prng.chance(50)) value = prng.range(-32, 31);
          APRI_EXTREME: value = prng.chance(50) ? -32 : 31;
          APRI_AGREE: begin
            if (prng.chance(70)) value = prng.range(1, 31);
            value = data_bits[k] ? -value : value;
            if (prng.chance(10)) value = -value;
            if (value > 31) value = 31;
          end
          default: value = 0;
        endcase
        apri.push_back(value);
      end

      // Place erasures
      for (int k = 0; k < count; k++) erase.push_back(0);
      case (erase_kind)
        ERASE_WINDOW_EDGE: begin
          if (count > WIN_BITS) begin
            int boundary = WIN_BITS * prng.range(1, (count - 1) / WIN_BITS);
            burst_length = prng.range(1, 40);
            burst_start  = boundary - prng.range(0, burst_length);
          end else begin
            burst_length = prng.range(1, 8);
            burst_start  = 0;
          end
        end
        ERASE_SECTOR_END: begin
          burst_length = prng.range(1, 80);
          burst_start  = count - burst_length + prng.range(0, 2);
        end
        ERASE_SECTOR_START: begin
          burst_length = prng.range(1, 20);
          burst_start  = 0;
        end
        ERASE_RANDOM: begin
          burst_length = prng.range(1, 600);
          burst_start  = prng.range(0, count - 1);
        end
        ERASE_SINGLES: begin
          for (int k = 0; k < count; k++) begin
            int offset = k % WIN_BITS;
            if ((offset == 0 || offset == WIN_BITS - 1) && prng.chance(30)) erase[k] = 1;
            if (prng.chance(1)) erase[k] = 1;
          end
        end
        default: ;
      endcase
      for (int k = burst_start; k < burst_start + burst_length; k++) begin
        if (k >= 0 && k < count) erase[k] = 1;
      end

      // Pack the beats, with noise in the ignored bits
      tdata = {};
      tuser = {};
      gap_before = {};
      for (int beat = 0; beat < beats; beat++) begin
        logic [S_TDATA_W-1:0] data;
        logic [S_TUSER_W-1:0] user;
        int gap = 0;
        data[7:0] = 8'(y[2*beat]);
        data[15:8] = 8'(y[2*beat+1]);
        data[21:16] = 6'(apri[2*beat]);
        data[23:22] = 2'(prng.range(0, 3));
        data[29:24] = 6'(apri[2*beat+1]);
        data[31:30] = 2'(prng.range(0, 3));
        user[1:0] = {erase[2*beat+1], erase[2*beat]};
        user[3:2] = {data_bits[2*beat+1], data_bits[2*beat]};
        user[4] = training;
        user[8:5] = tag;
        tdata.push_back(data);
        tuser.push_back(user);
        case (gap_kind)
          GAP_RANDOM: if (prng.chance(30)) gap = prng.range(1, 3);
          GAP_BURSTY: if (prng.chance(2)) gap = prng.range(4, 100);
          default: gap = 0;
        endcase
        if (beat == pause_after_beat + 1) gap += pause_cycles;
        gap_before.push_back(gap);
      end
    endfunction

    // Same payload under another id
    function bhr_sector clone();
      bhr_sector other = new();
      other.length_kind = length_kind;
      other.beats = beats;
      other.tag = tag;
      other.training = training;
      other.tdata = tdata;
      other.tuser = tuser;
      other.gap_before = gap_before;
      other.erase_kind = erase_kind;
      other.apri_kind = apri_kind;
      other.clip_percent = clip_percent;
      return other;
    endfunction

    function string describe();
      return $sformatf(
          "sector %0d (%0d bits, tag %0d, %s, %s, %s)",
          id,
          bits(),
          tag,
          length_kind.name(),
          erase_kind.name(),
          apri_kind.name()
      );
    endfunction
  endclass

  // APB transfer
  class bhr_apb_item;
    bit write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
    logic [2:0] prot;
    logic [31:0] rdata;
    bit slverr;
    bit done;
    longint complete_cycle;
  endclass

  // Decoder status
  class bhr_status_item;
    int tag;
    bit pass;
    int gap;
  endclass

  // Values whose update lags the event that the model sees
  class bhr_lagged_value;
    longint cycles[$];
    longint unsigned values[$];

    function void reset(longint cycle, longint unsigned value);
      cycles = {cycle};
      values = {value};
    endfunction

    function void update(longint cycle, longint unsigned value);
      cycles.push_back(cycle);
      values.push_back(value);
      while (cycles.size() > 2 && cycles[1] < cycle - 4 * QUIET_LAG) begin
        void'(cycles.pop_front());
        void'(values.pop_front());
      end
    endfunction

    // Was the value in force at some cycle of [cycle - lag, cycle - 1]?
    function bit allows(longint cycle, longint unsigned value, int lag);
      for (int index = 0; index < cycles.size(); index++) begin
        bit last = (index == cycles.size() - 1);
        longint ends = last ? cycle : cycles[index+1];
        if (values[index] == value && ends >= cycle - lag && cycles[index] <= cycle - 1) return 1;
      end
      return 0;
    endfunction

    function longint last_change();
      return cycles[cycles.size()-1];
    endfunction
  endclass

  // Port-level coverage
  class bhr_coverage extends bhr_model_observer;
    int length_class;
    int erase_place;
    int stall_length;
    int stall_phase;
    addr_class_e addr_class;
    bit apb_write;
    bit apb_error;
    int meeting_kind;
    int windows_ahead;
    bit input_blocked;

    // Event counts that directed tests require
    int sectors_by_class[8];
    int erase_places[8];
    int stalls_by_length[8];
    int meetings[4];
    int addr_classes[16];
    int max_windows_ahead;
    int blocked_long_stalls;
    int status_full_seen;
    int apri_extremes[2];
    int clipped_bits[2];

    // Adaptation, status, statistics and quality counts, indexed by the model's enums
    int issue_outcomes[4];
    int status_outcomes[5];
    int divergence_reads;
    int bank_during_updates;
    int clear_meetings[2];
    int quality_captures[2];

    // Sampled values of the adaptation covergroups
    issue_outcome_e issue_kind;
    bit issue_training;
    status_outcome_e status_kind;
    bit bank_waited;
    bit bank_write;
    int clear_kind;
    int quality_bits;

    covergroup sector_cg;
      option.per_instance = 1;
      length_cp: coverpoint length_class {
        bins one_beat = {0};
        bins under_window = {1};
        bins window_multiple = {2};
        bins short_last_window = {3};
        bins full_length = {4};
        bins over_length = {5};
      }
    endgroup

    covergroup erase_cg;
      option.per_instance = 1;
      place_cp: coverpoint erase_place {
        bins window_start = {0};
        bins window_end = {1};
        bins sector_start = {2};
        bins sector_end = {3};
        bins window_straddle = {4};
      }
    endgroup

    covergroup stall_cg;
      option.per_instance = 1;
      length_cp: coverpoint stall_length {
        bins single = {1};
        bins short_stall = {[2 : 15]};
        bins middle_stall = {[16 : 255]};
        bins long_stall = {[256 : 1023]};
        bins very_long = {[1024 : 4095]};
        bins huge = {[4096 : $]};
      }
      phase_cp: coverpoint stall_phase {
        bins window_start = {0}; bins mid_window = {[1 : 30]}; bins window_end = {31};
      }
      length_phase_cross: cross length_cp, phase_cp;
    endgroup

    covergroup apb_cg;
      option.per_instance = 1;
      class_cp: coverpoint addr_class {
        bins id = {ADDR_ID};
        bins control = {ADDR_CONTROL};
        bins command = {ADDR_CMD};
        bins status = {ADDR_STATUS};
        bins error = {ADDR_ERROR};
        bins counter = {ADDR_COUNTER};
        bins quality = {ADDR_QUALITY};
        bins shadow = {ADDR_SHADOW};
        bins active = {ADDR_ACTIVE};
        bins entry_state = {ADDR_ENTRY_STATE};
        bins window_hole = {ADDR_WINDOW_HOLE};
        bins unmapped = {ADDR_UNMAPPED};
      }
      write_cp: coverpoint apb_write;
      error_cp: coverpoint apb_error;
      class_write_cross: cross class_cp, write_cp;
    endgroup

    covergroup meeting_cg;
      option.per_instance = 1;
      kind_cp: coverpoint meeting_kind {
        bins register_write = {1}; bins command = {2}; bins bank_write = {3};
      }
    endgroup

    covergroup buffer_cg;
      option.per_instance = 1;
      ahead_cp: coverpoint windows_ahead {
        bins few = {[0 : 3]};
        bins four = {4};
        bins five = {5};
        bins six = {6};
        bins seven = {7};
        bins many = {[8 : $]};
      }
      blocked_cp: coverpoint input_blocked;
      ahead_blocked_cross: cross ahead_cp, blocked_cp;
    endgroup

    covergroup issue_cg;
      option.per_instance = 1;
      outcome_cp: coverpoint issue_kind {
        bins issued = {ISSUE_UPDATE};
        bins hold_skip = {ISSUE_HOLD_SKIP};
        bins busy_skip = {ISSUE_BUSY_SKIP};
        bins owner_skip = {ISSUE_OWNER_SKIP};
      }
      training_cp: coverpoint issue_training;
      outcome_training_cross: cross outcome_cp, training_cp;
    endgroup

    covergroup status_cg;
      option.per_instance = 1;
      outcome_cp: coverpoint status_kind {
        bins passed = {STATUS_PASSED};
        bins failed = {STATUS_FAILED};
        bins dropped = {STATUS_DROPPED};
        bins waited_sector = {STATUS_WAITED_SECTOR};
        bins waited_flight = {STATUS_WAITED_FLIGHT};
      }
    endgroup

    covergroup divergence_cg;
      option.per_instance = 1;
      seen_cp: coverpoint divergence_reads {bins seen = {[1 : $]};}
    endgroup

    covergroup bank_access_cg;
      option.per_instance = 1;
      waited_cp: coverpoint bank_waited {bins idle = {0}; bins during_updates = {1};}
      write_cp: coverpoint bank_write;
      waited_write_cross: cross waited_cp, write_cp;
    endgroup

    covergroup clear_cg;
      option.per_instance = 1;
      meeting_cp: coverpoint clear_kind {
        bins no_event = {0}; bins event_cleared = {1}; bins event_kept = {2}; bins both = {3};
      }
    endgroup

    covergroup quality_cg;
      option.per_instance = 1;
      length_cp: coverpoint quality_bits {
        bins under_window = {[2 : WIN_BITS - 1]};
        bins windows = {[WIN_BITS : MAX_SECTOR_BITS - 1]};
        bins full_length = {[MAX_SECTOR_BITS : $]};
      }
    endgroup

    function new();
      issue_cg = new();
      status_cg = new();
      divergence_cg = new();
      bank_access_cg = new();
      clear_cg = new();
      quality_cg = new();
      sector_cg = new();
      erase_cg = new();
      stall_cg = new();
      apb_cg = new();
      meeting_cg = new();
      buffer_cg = new();
    endfunction

    function void sample_sector(int bits, bit erased[$], int apri[$], int y[$], bit clip_erase);
      int windows = (bits + WIN_BITS - 1) / WIN_BITS;
      if (bits == 2) length_class = 0;
      else if (bits < WIN_BITS) length_class = 1;
      else if (bits > MAX_SECTOR_BITS) length_class = 5;
      else if (bits == MAX_SECTOR_BITS) length_class = 4;
      else if (bits % WIN_BITS == 0) length_class = 2;
      else length_class = 3;
      sectors_by_class[length_class]++;
      sector_cg.sample();
      for (int k = 0; k < bits; k++) begin
        int offset = k % WIN_BITS;
        if (apri[k] == -32) apri_extremes[0]++;
        if (apri[k] == 31) apri_extremes[1]++;
        if (y[k] == 127 || y[k] == -128) clipped_bits[clip_erase]++;
        if (!erased[k]) continue;
        if (offset == 0) sample_erase(0);
        if (offset == WIN_BITS - 1) sample_erase(1);
        if (k == 0) sample_erase(2);
        if (k == bits - 1) sample_erase(3);
        if (offset == WIN_BITS - 1 && k + 1 < bits && erased[k+1]) sample_erase(4);
      end
    endfunction

    function void sample_erase(int place);
      erase_place = place;
      erase_places[place]++;
      erase_cg.sample();
    endfunction

    function void sample_stall(int length, int phase);
      int bin;
      stall_length = length;
      stall_phase  = phase;
      if (length <= 1) bin = 0;
      else if (length < 16) bin = 1;
      else if (length < 256) bin = 2;
      else if (length < 1024) bin = 3;
      else if (length < 4096) bin = 4;
      else bin = 5;
      stalls_by_length[bin]++;
      stall_cg.sample();
    endfunction

    function void sample_apb(addr_class_e kind, bit write, bit error);
      addr_class = kind;
      apb_write  = write;
      apb_error  = error;
      addr_classes[int'(kind)]++;
      apb_cg.sample();
    endfunction

    function void sample_meeting(int kind);
      meeting_kind = kind;
      meetings[kind]++;
      meeting_cg.sample();
    endfunction

    function void sample_buffers(int ahead, bit blocked);
      windows_ahead = ahead;
      input_blocked = blocked;
      if (blocked && ahead > max_windows_ahead) max_windows_ahead = ahead;
      buffer_cg.sample();
    endfunction

    // Outcomes of the model
    virtual function void issue_outcome(issue_outcome_e outcome, int pattern, bit training);
      issue_kind = outcome;
      issue_training = training;
      issue_outcomes[int'(outcome)]++;
      issue_cg.sample();
    endfunction

    virtual function void status_outcome(status_outcome_e outcome);
      status_kind = outcome;
      status_outcomes[int'(outcome)]++;
      status_cg.sample();
    endfunction

    virtual function void bank_access(bit waited_for_updates, bit write);
      bank_waited = waited_for_updates;
      bank_write  = write;
      if (waited_for_updates) bank_during_updates++;
      bank_access_cg.sample();
    endfunction

    virtual function void clear_meeting(bit cleared, bit kept);
      clear_kind = int'(cleared) + 2 * int'(kept);
      if (cleared) clear_meetings[0]++;
      if (kept) clear_meetings[1]++;
      clear_cg.sample();
    endfunction

    virtual function void quality_capture(int bits);
      quality_bits = bits;
      quality_captures[(bits<WIN_BITS)?0 : 1]++;
      quality_cg.sample();
    endfunction

    function void sample_divergence_read();
      divergence_reads++;
      divergence_cg.sample();
    endfunction

    function void report();
      $display(
          "coverage: issue checks issued %0d, hold %0d, in flight %0d, owner %0d; bank accesses during updates %0d",
          issue_outcomes[ISSUE_UPDATE], issue_outcomes[ISSUE_HOLD_SKIP],
          issue_outcomes[ISSUE_BUSY_SKIP], issue_outcomes[ISSUE_OWNER_SKIP], bank_during_updates);
      $display(
          "coverage: statuses passed %0d, failed %0d, dropped %0d, waited for a sector %0d, waited for updates %0d",
          status_outcomes[STATUS_PASSED], status_outcomes[STATUS_FAILED],
          status_outcomes[STATUS_DROPPED], status_outcomes[STATUS_WAITED_SECTOR],
          status_outcomes[STATUS_WAITED_FLIGHT]);
      $display(
          "coverage: divergence reads %0d; clears meeting an event cleared %0d, kept %0d; quality short %0d, long %0d",
          divergence_reads, clear_meetings[0], clear_meetings[1], quality_captures[0],
          quality_captures[1]);
      $display(
          "coverage: sectors one-beat %0d, under-window %0d, multiple %0d, short-last %0d, full %0d, over %0d",
          sectors_by_class[0], sectors_by_class[1], sectors_by_class[2], sectors_by_class[3],
          sectors_by_class[4], sectors_by_class[5]);
      $display(
          "coverage: erasures window-start %0d, window-end %0d, sector-start %0d, sector-end %0d, straddle %0d",
          erase_places[0], erase_places[1], erase_places[2], erase_places[3], erase_places[4]);
      $display("coverage: stalls 1:%0d 2-15:%0d 16-255:%0d 256-1023:%0d 1024-4095:%0d 4096+:%0d",
               stalls_by_length[0], stalls_by_length[1], stalls_by_length[2], stalls_by_length[3],
               stalls_by_length[4], stalls_by_length[5]);
      $display(
          "coverage: meetings register %0d, command %0d, bank %0d; most windows ahead while blocked %0d",
          meetings[1], meetings[2], meetings[3], max_windows_ahead);
      $display(
          "coverage: a-priori -32 %0d, +31 %0d; clipped bits erase-off %0d, erase-on %0d; status queue full %0d",
          apri_extremes[0], apri_extremes[1], clipped_bits[0], clipped_bits[1], status_full_seen);
    endfunction
  endclass

  // Expected and observed traffic of one sector
  class bhr_sector_record extends bhr_model_sector;
    bhr_sector plan;
    int beats_out;
    int beats_checked;
    logic [M_TDATA_W-1:0] out_data[$];
    logic [M_TUSER_W-1:0] out_user[$];
    bit out_last[$];
    longint out_cycle[$];
  endclass

  // Further checks of every output beat, attached by the testbench top
  virtual class bhr_beat_check;
    pure virtual function void output_beat(bhr_sector_record record, int beat);
    pure virtual function void report();
  endclass

  // Port events, logged in real time and replayed by the timeline
  class bhr_port_event;
    longint cycle;
    bhr_sector_record record;
    int beat;
    bit first;
    bit last;
    bit write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] rdata;
    logic [8:0] user;
    logic [3:0] strb;
    bit slverr;
    int tag;
    bit pass;
  endclass

  // Handshake levels from a cycle on
  class bhr_level_event;
    longint cycle;
    bit s_ready;
    bit status_ready;
    bit status_valid;
  endclass

  // Scoreboard: compares the ports with the model. Port events are logged with their cycle,
  // and the model's timeline replays them cycle by cycle behind real time. The timeline stops
  // at an issue check whose sector has no detected results yet, because decisions and APP
  // magnitudes exist only once the sector's last beat is in.
  class bhr_scoreboard;
    bhr_env env;
    bhr_block_model block;
    bhr_bank_model model;
    bhr_coverage coverage;
    bhr_sector_record records[$];
    bhr_sector_record open_record;
    int next_id;
    int errors;
    int sectors_done;
    int beats_in;
    int beats_out;
    int statuses;
    longint max_latency;
    longint latency_sum;
    longint latency_count;
    bit measure_latency;
    string test_name;
    int unsigned seed;
    bhr_beat_check beat_checks[$];

    // Event logs and the timeline
    bhr_port_event input_log[$];
    bhr_port_event output_log[$];
    bhr_port_event select_log[$];
    bhr_port_event status_log[$];
    bhr_port_event apb_log[$];
    bhr_level_event level_log[$];
    bhr_level_event levels;
    bit status_refused;
    longint timeline_cycle;
    longint observed_cycle;
    longint blocked_since;
    longint release_cycle;

    // Results by the source's sector id, for comparisons between sectors
    int observed_log[int][$];
    longint sector_max_latency[int];
    longint sector_first_in[int];
    longint sector_last_in[int];
    longint sector_last_out[int];

    function new(bhr_env env, bhr_coverage coverage);
      this.env = env;
      this.coverage = coverage;
      block = new();
      block.observer = coverage;
      model = block.bank;
      reset_model(0);
    endfunction

    function void error(string message);
      errors++;
      if (errors <= REPORT_LIMIT) begin
        $display("MISMATCH [%s seed %0d cycle %0d] %s", test_name, seed, env.cycle, message);
      end else if (errors == REPORT_LIMIT + 1) begin
        $display("further mismatches are counted but not printed");
      end
    endfunction

    function void reset_model(longint cycle);
      block.reset(cycle);
      input_log = {};
      output_log = {};
      select_log = {};
      status_log = {};
      apb_log = {};
      level_log = {};
      levels = null;
      status_refused = 0;
      timeline_cycle = cycle - 1;
      blocked_since = -1;
      release_cycle = cycle;
    endfunction

    // Reset: replay what happened before it, check what arrived and drop the rest
    function void on_reset(longint cycle);
      advance(cycle - 1, 1);
      report_unprocessed("at reset");
      foreach (records[index]) begin
        bhr_sector_record record = records[index];
        if (record.expected != null) compare_pending(record);
        else if (record.out_data.size() > 0) begin
          error($sformatf(
                "sector %0d: %0d output beats before reset and no plan to check them",
                record.id,
                record.out_data.size()
                ));
        end
      end
      records = {};
      open_record = null;
    endfunction

    // Release of reset: the pass after reset starts with the block
    function void on_release(longint cycle);
      reset_model(cycle);
    endfunction

    // Expected values of a sector cut short by reset, from the source's plan
    function void expect_from_plan(bhr_sector_record record);
      int y[$];
      int apri[$];
      bit erase[$];
      bit known[$];
      for (int k = 0; k < record.plan.bits(); k++) begin
        y.push_back(record.plan.sample_of(k));
        apri.push_back(record.plan.apri_of(k));
        erase.push_back(record.plan.erase_of(k));
        known.push_back(record.plan.tuser[k/2][2+k%2]);
      end
      record.set_expected(bhr_detector::detect(record.snap, y, apri, erase), y, erase, known);
    endfunction

    // Detect a sector once its last beat is in and the timeline has taken its snapshot
    function void try_detect(bhr_sector_record record);
      bit erased[$];
      if (!record.complete || record.snap == null || record.expected != null) return;
      record.set_expected(bhr_detector::detect(record.snap, record.y, record.apri, record.erase),
                          record.y, record.erase, record.known);
      bhr_detector::erased_bits(record.snap, record.y, record.erase, erased);
      coverage.sample_sector(record.y.size(), erased, record.apri, record.y,
                             record.snap.clip_erase);
      compare_pending(record);
    endfunction

    // Input beat accepted
    function void input_beat(longint cycle, logic [S_TDATA_W-1:0] data, logic [S_TUSER_W-1:0] user,
                             bit last, bhr_sector plan);
      bhr_sector_record record = open_record;
      bhr_port_event item = new();
      int index;
      if (record == null) begin
        record = new();
        record.id = next_id++;
        record.tag = int'(user[8:5]);
        record.training = user[4];
        record.plan = plan;
        records.push_back(record);
        open_record = record;
        item.first  = 1;
      end
      index = record.beats_in();

      // Check the beat against the source's plan
      if (record.plan != null) begin
        if (index >= record.plan.beats || record.plan.tdata[index] != data ||
            record.plan.tuser[index] != user || (index == record.plan.beats - 1) != last) begin
          error(
              $sformatf(
              "sector %0d beat %0d: accepted beat differs from the source's plan", record.id, index
              ));
        end
      end

      record.accept_cycle.push_back(cycle);
      for (int lane = 0; lane < 2; lane++) begin
        record.y.push_back(int'($signed(data[8*lane+:8])));
        record.apri.push_back(int'($signed(data[16+8*lane+:6])));
        record.erase.push_back(user[lane]);
        record.known.push_back(user[2+lane]);
      end
      beats_in++;

      item.cycle  = cycle;
      item.record = record;
      item.beat   = index;
      item.data   = data;
      item.user   = user;
      item.last   = last;
      input_log.push_back(item);

      if (last) begin
        record.complete = 1;
        open_record = null;
        try_detect(record);
      end
    endfunction

    // Output beat transferred
    function void output_beat(longint cycle, logic [M_TDATA_W-1:0] data, logic [M_TUSER_W-1:0] user,
                              bit last);
      bhr_sector_record record = null;
      bhr_port_event item = new();
      beats_out++;
      foreach (records[index]) begin
        if (!records[index].complete || records[index].beats_out < records[index].beats_in()) begin
          record = records[index];
          break;
        end
      end
      if (record == null) begin
        error($sformatf(
              "extra output beat %04h tag %0d last %0d with no input beat outstanding",
              data,
              user,
              last
              ));
        return;
      end
      if (record.beats_out >= record.beats_in()) begin
        error($sformatf(
              "sector %0d: output beat %0d leaves before its input beat was accepted",
              record.id,
              record.beats_out
              ));
      end
      record.out_data.push_back(data);
      record.out_user.push_back(user);
      record.out_last.push_back(last);
      record.out_cycle.push_back(cycle);
      record.beats_out++;

      item.cycle  = cycle;
      item.record = record;
      item.beat   = record.beats_out - 1;
      item.last   = record.complete && item.beat == record.beats_in() - 1;
      output_log.push_back(item);

      foreach (beat_checks[index]) beat_checks[index].output_beat(record, record.beats_out - 1);
      if (record.expected != null) compare_pending(record);
    endfunction

    // Compare every observed beat not yet compared
    function void compare_pending(bhr_sector_record record);
      while (record.beats_checked < record.out_data.size()) begin
        int beat = record.beats_checked;
        logic [M_TDATA_W-1:0] data = record.out_data[beat];
        int expected_llr[2];
        int seen_llr[2];
        bit expected_last = record.complete && beat == record.beats_in() - 1;
        if (2 * beat + 1 >= record.expected.llr.size()) begin
          error($sformatf(
                "sector %0d: output beat %0d is past the sector's %0d beats",
                record.id,
                beat,
                record.expected.llr.size() / 2
                ));
          record.beats_checked++;
          continue;
        end
        for (int lane = 0; lane < 2; lane++) begin
          expected_llr[lane] = record.expected.llr[2*beat+lane];
          seen_llr[lane] = int'($signed(data[8*lane+:6]));
        end
        if (seen_llr[0] != expected_llr[0] || seen_llr[1] != expected_llr[1] ||
            data[7:6] != 0 || data[15:14] != 0) begin
          error($sformatf(
                "sector %0d beat %0d (bits %0d-%0d): expected LLRs %0d %0d, seen %0d %0d (data %04h)",
                record.id,
                beat,
                2 * beat,
                2 * beat + 1,
                expected_llr[0],
                expected_llr[1],
                seen_llr[0],
                seen_llr[1],
                data
                ));
        end
        if (int'(record.out_user[beat]) != record.tag) begin
          error($sformatf(
                "sector %0d beat %0d: expected tag %0d, seen %0d",
                record.id,
                beat,
                record.tag,
                record.out_user[beat]
                ));
        end
        if (record.out_last[beat] != expected_last) begin
          error($sformatf(
                "sector %0d beat %0d of %0d: expected tlast %0d, seen %0d",
                record.id,
                beat,
                record.beats_in(),
                expected_last,
                record.out_last[beat]
                ));
        end
        if (record.complete) note_latency(record.out_cycle[beat] - record.accept_cycle[beat]);
        record.beats_checked++;
        if (record.complete && record.beats_checked == record.beats_in()) finish_record(record);
      end
    endfunction

    function void note_latency(longint latency);
      if (!measure_latency) return;
      if (latency > max_latency) max_latency = latency;
      latency_sum += latency;
      latency_count++;
    endfunction

    function void finish_record(bhr_sector_record record);
      sectors_done++;
      if (record.plan != null) begin
        int llrs[$];
        longint worst = 0;
        int key = record.plan.id;
        foreach (record.out_cycle[beat]) begin
          if (record.out_cycle[beat] - record.accept_cycle[beat] > worst) begin
            worst = record.out_cycle[beat] - record.accept_cycle[beat];
          end
        end
        observed_llrs(record, llrs);
        observed_log[key] = llrs;
        sector_max_latency[key] = worst;
        sector_first_in[key] = record.accept_cycle[0];
        sector_last_in[key] = record.accept_cycle[record.beats_in()-1];
        sector_last_out[key] = record.out_cycle[record.beats_in()-1];
      end
      if (sectors_done % 10 == 0) begin
        $display("[%0d] %0d sectors checked, %0d beats in, %0d beats out, %0d mismatches",
                 env.cycle, sectors_done, beats_in, beats_out, errors);
      end
      while (records.size() > 0 && records[0].complete &&
             records[0].beats_checked == records[0].beats_in()) begin
        void'(records.pop_front());
      end
    endfunction

    // Observed LLRs of a finished sector, for comparisons between sectors
    function void observed_llrs(bhr_sector_record record, output int llrs[$]);
      llrs = {};
      foreach (record.out_data[beat]) begin
        llrs.push_back(int'($signed(record.out_data[beat][5:0])));
        llrs.push_back(int'($signed(record.out_data[beat][13:8])));
      end
    endfunction

    // Model state at the present, for tests
    function bit model_quiet();
      return timeline_cycle == observed_cycle && block.quiet() && input_log.size() == 0 &&
          output_log.size() == 0 && status_log.size() == 0 && apb_log.size() == 0;
    endfunction

    // Value of a read completing in the cycle after the timeline's last
    function logic [31:0] expected_register(int addr);
      logic [31:0] rdata;
      logic [31:0] free;
      bit slverr;
      longint saved = block.cycle;
      block.cycle = timeline_cycle + 1;
      block.read_register(16'(addr), rdata, free, slverr);
      block.cycle = saved;
      return rdata;
    endfunction

    // Beats still owed by the block
    function int outstanding();
      int count = 0;
      foreach (records[index]) count += records[index].beats_in() - records[index].beats_out;
      if (open_record != null) count++;
      return count;
    endfunction

    // APB transfer selected for the first time
    function void apb_select(longint cycle, logic [15:0] addr, bit write);
      bhr_port_event item = new();
      item.cycle = cycle;
      item.addr  = addr;
      item.write = write;
      select_log.push_back(item);
    endfunction

    // APB transfer completed
    function void apb_complete(longint cycle, bit write, logic [15:0] addr, logic [31:0] wdata,
                               logic [3:0] strb, logic [31:0] rdata, bit slverr);
      int pattern;
      int field;
      bhr_port_event item = new();
      addr_class_e kind = bhr_bank_model::classify(addr, pattern, field);
      coverage.sample_apb(kind, write, slverr);
      item.cycle  = cycle;
      item.write  = write;
      item.addr   = addr;
      item.data   = wdata;
      item.strb   = strb;
      item.rdata  = rdata;
      item.slverr = slverr;
      apb_log.push_back(item);
    endfunction

    // Status accepted
    function void status_accept(longint cycle, int tag, bit pass);
      bhr_port_event item = new();
      statuses++;
      item.cycle = cycle;
      item.tag   = tag;
      item.pass  = pass;
      status_log.push_back(item);
    endfunction

    // Handshake levels of this cycle, kept when they change
    function void ready_levels(longint cycle, bit s_ready, bit status_ready, bit status_valid);
      bhr_level_event last_level = (level_log.size() > 0) ? level_log[$] : levels;
      bhr_level_event item;
      if (last_level != null && last_level.s_ready == s_ready &&
          last_level.status_ready == status_ready && last_level.status_valid == status_valid) begin
        return;
      end
      item = new();
      item.cycle = cycle;
      item.s_ready = s_ready;
      item.status_ready = status_ready;
      item.status_valid = status_valid;
      level_log.push_back(item);
    endfunction

    // Replay the logs up to a cycle, as far as the sectors' results allow. At a reset, a
    // sector cut short takes its results from the source's plan.
    function void advance(longint now, bit resetting = 0);
      observed_cycle = now;
      while (timeline_cycle < now) begin
        longint cycle = timeline_cycle + 1;
        if (!block.checks_ready(cycle)) begin
          bhr_model_check   check = block.first_blocked(cycle);
          bhr_sector_record record;
          if (!$cast(record, check.sector) || !resetting || record.plan == null) begin
            if (blocked_since < 0) blocked_since = cycle;
            return;
          end
          expect_from_plan(record);
        end
        blocked_since = -1;
        replay(cycle);
        timeline_cycle = cycle;
      end
    endfunction

    // One cycle of the timeline
    function void replay(longint cycle);
      block.begin_cycle(cycle);

      // Handshake levels
      while (level_log.size() > 0 && level_log[0].cycle <= cycle) levels = level_log.pop_front();
      if (levels != null && cycle >= release_cycle) begin
        block.ready_levels(levels.s_ready, levels.status_ready);
        if (levels.status_valid && !levels.status_ready) begin
          if (!status_refused && block.status_level() == STATUS_QUEUE_DEPTH) begin
            coverage.status_full_seen++;
          end
          status_refused = 1;
        end else begin
          status_refused = 0;
        end
      end

      // Port events of the cycle, in the order the model takes them
      if (input_log.size() > 0 && input_log[0].cycle == cycle) begin
        bhr_port_event item = input_log.pop_front();
        block.input_beat(item.record, item.beat, item.data, item.user, item.first);
        if (item.first) try_detect(item.record);
      end
      if (output_log.size() > 0 && output_log[0].cycle == cycle) begin
        bhr_port_event item = output_log.pop_front();
        block.output_transfer(item.record, item.beat, item.last);
      end
      if (select_log.size() > 0 && select_log[0].cycle == cycle) begin
        bhr_port_event item = select_log.pop_front();
        block.apb_select(item.addr, item.write);
      end
      if (status_log.size() > 0 && status_log[0].cycle == cycle) begin
        bhr_port_event item = status_log.pop_front();
        block.status_accept(item.tag, item.pass);
      end
      if (apb_log.size() > 0 && apb_log[0].cycle == cycle) begin
        compare_apb(apb_log.pop_front());
      end
      block.end_cycle();

      // The model's own checks
      while (block.messages.size() > 0) error(block.messages.pop_front());
    endfunction

    // Read data and error of an APB completion
    function void compare_apb(bhr_port_event item);
      logic [31:0] expected_data;
      logic [31:0] free;
      bit expected_error;
      int pattern;
      int field;
      addr_class_e kind = bhr_bank_model::classify(item.addr, pattern, field);
      block.apb_complete(item.write, item.addr, item.data, item.strb, expected_data, free,
                         expected_error);
      if (item.slverr != expected_error) begin
        error($sformatf(
              "APB %s %04h in cycle %0d: expected PSLVERR %0d, seen %0d",
              item.write ? "write" : "read",
              item.addr,
              item.cycle,
              expected_error,
              item.slverr
              ));
      end
      if (item.write) return;
      if ((item.rdata & ~free) != (expected_data & ~free)) begin
        error($sformatf(
              "APB read %04h (%s) in cycle %0d: expected %08h, seen %08h%s",
              item.addr,
              kind.name(),
              item.cycle,
              expected_data,
              item.rdata,
              (free != 0) ? $sformatf(
                  " (bits %08h free)", free
              ) : ""
              ));
      end else if (int'({item.addr[15:2], 2'b00}) == REG_DIVERGE_COUNT && item.rdata != 0) begin
        coverage.sample_divergence_read();
      end
    endfunction

    // Events the timeline never reached
    function void report_unprocessed(string when);
      int left = input_log.size() + output_log.size() + status_log.size() + apb_log.size() +
          select_log.size();
      if (left == 0) return;
      error($sformatf(
            "%s: %0d port events never replayed by the model, timeline at cycle %0d (blocked since %0d)",
            when,
            left,
            timeline_cycle,
            blocked_since
            ));
      input_log  = {};
      output_log = {};
      select_log = {};
      status_log = {};
      apb_log    = {};
    endfunction

    // End of the test: replay everything and report what is left
    function void finish_timeline();
      bhr_model_check check;
      advance(env.cycle);
      check = block.first_blocked(env.cycle + ADAPT_ISSUE_LAT);
      if (check != null) begin
        error($sformatf(
              "sector %0d beat %0d: issue check never decided", check.sector.id, check.beat));
      end
      report_unprocessed("end of test");
    endfunction
  endclass

  // AXI4-Stream source
  class bhr_source;
    virtual bhr_tb_if vif;
    bhr_env env;
    bhr_sector queue[$];
    bhr_sector current;
    int beat_index;
    int gap_left;
    bit accepted;
    int reset_generation;
    int sectors_sent;

    // Offer the next first beat only in a cycle where an APB transfer completes
    bit meet_apb;
    bit hold;

    function new(virtual bhr_tb_if vif, bhr_env env);
      this.vif = vif;
      this.env = env;
    endfunction

    function void push(bhr_sector sector);
      queue.push_back(sector);
    endfunction

    function bit idle();
      return current == null && queue.size() == 0;
    endfunction

    task run();
      vif.s_axis_tvalid = 1'b0;
      vif.s_axis_tdata  = '0;
      vif.s_axis_tuser  = '0;
      vif.s_axis_tlast  = 1'b0;
      forever begin
        @(negedge vif.clk_i);
        step();
        #(SAMPLE_DELAY);
        accepted = vif.s_axis_tvalid && vif.s_axis_tready && vif.rst_ni;
      end
    endtask

    task step();
      // Abandon the sector in flight at reset
      if (reset_generation != env.reset_generation) begin
        reset_generation = env.reset_generation;
        if (current != null) begin
          $display("[%0d] source: sector %0d cut by reset after %0d of %0d beats", env.cycle,
                   current.id, beat_index, current.beats);
        end
        current  = null;
        accepted = 0;
      end

      // Move past an accepted beat
      if (current != null && accepted) begin
        beat_index++;
        accepted = 0;
        if (beat_index == current.beats) begin
          sectors_sent++;
          current = null;
        end else begin
          gap_left = current.gap_before[beat_index];
        end
      end

      // Take the next sector
      if (current == null && queue.size() > 0 && !hold) begin
        current = queue.pop_front();
        beat_index = 0;
        gap_left = current.gap_before[0];
      end

      if (current == null || gap_left > 0) begin
        if (gap_left > 0) gap_left--;
        vif.s_axis_tvalid = 1'b0;
        vif.s_axis_tdata  = 32'(env.prng.next());
        vif.s_axis_tuser  = 9'(env.prng.next());
        vif.s_axis_tlast  = 1'(env.prng.next());
        return;
      end

      // Offer a wanted meeting only with an APB completion, then hold the beat
      if (beat_index == 0 && meet_apb && !vif.s_axis_tvalid) begin
        #1;
        if (!(vif.psel && vif.penable && vif.pready && vif.s_axis_tready && vif.rst_ni)) return;
      end

      vif.s_axis_tvalid = 1'b1;
      vif.s_axis_tdata  = current.tdata[beat_index];
      vif.s_axis_tuser  = current.tuser[beat_index];
      vif.s_axis_tlast  = (beat_index == current.beats - 1);
    endtask
  endclass

  // AXI4-Stream sink with random and scheduled stalls
  class bhr_sink;
    virtual bhr_tb_if vif;
    bhr_env env;
    int ready_percent = 100;
    int long_stall_per_mille = 0;
    int long_stall_min = 1000;
    int long_stall_max = 4000;
    bit hold;
    int stall_left;

    // Stall once after this many output beats
    int stall_after_beats = -1;
    int stall_cycles;

    function new(virtual bhr_tb_if vif, bhr_env env);
      this.vif = vif;
      this.env = env;
    endfunction

    task run();
      vif.m_axis_tready = 1'b0;
      forever begin
        bit ready;
        @(negedge vif.clk_i);
        if (stall_after_beats >= 0 && env.scoreboard.beats_out >= stall_after_beats) begin
          stall_left = stall_cycles;
          stall_after_beats = -1;
        end
        if (stall_left == 0 && long_stall_per_mille > 0 && env.prng.range(
                0, 999
            ) < long_stall_per_mille) begin
          stall_left = env.prng.range(long_stall_min, long_stall_max);
        end
        if (stall_left > 0) begin
          stall_left--;
          ready = 0;
        end else begin
          ready = env.prng.chance(ready_percent);
        end
        vif.m_axis_tready = ready && !hold;
      end
    endtask
  endclass

  // Status port driver
  class bhr_status_driver;
    virtual bhr_tb_if vif;
    bhr_env env;
    bhr_status_item queue[$];
    bhr_status_item current;
    int gap_left;
    bit accepted;
    int sent;

    function new(virtual bhr_tb_if vif, bhr_env env);
      this.vif = vif;
      this.env = env;
    endfunction

    function void push(int tag, bit pass, int gap);
      bhr_status_item item = new();
      item.tag  = tag;
      item.pass = pass;
      item.gap  = gap;
      queue.push_back(item);
    endfunction

    function bit idle();
      return current == null && queue.size() == 0;
    endfunction

    task run();
      vif.status_valid = 1'b0;
      vif.status_tag   = '0;
      vif.status_pass  = 1'b0;
      forever begin
        @(negedge vif.clk_i);
        if (current != null && accepted) begin
          sent++;
          current  = null;
          accepted = 0;
        end
        if (current == null && queue.size() > 0) begin
          current  = queue.pop_front();
          gap_left = current.gap;
        end
        if (current == null || gap_left > 0) begin
          if (gap_left > 0) gap_left--;
          vif.status_valid = 1'b0;
          vif.status_tag   = 4'(env.prng.next());
          vif.status_pass  = 1'(env.prng.next());
        end else begin
          vif.status_valid = 1'b1;
          vif.status_tag   = 4'(current.tag);
          vif.status_pass  = current.pass;
        end
        #(SAMPLE_DELAY);
        accepted = vif.status_valid && vif.status_ready && vif.rst_ni;
      end
    endtask
  endclass

  // APB4 master
  class bhr_apb_driver;
    virtual bhr_tb_if vif;
    bhr_env env;
    bhr_apb_item queue[$];
    bhr_apb_item current;
    bit access_phase;
    bit completed;

    function new(virtual bhr_tb_if vif, bhr_env env);
      this.vif = vif;
      this.env = env;
    endfunction

    function bit idle();
      return current == null && queue.size() == 0;
    endfunction

    task run();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
      forever begin
        @(negedge vif.clk_i);
        if (current != null && completed) begin
          current.done = 1;
          current = null;
          completed = 0;
        end
        if (current == null && queue.size() > 0) begin
          current = queue.pop_front();
          access_phase = 0;
          vif.psel = 1'b1;
          vif.penable = 1'b0;
          vif.pwrite = current.write;
          vif.paddr = current.addr;
          vif.pwdata = current.write ? current.wdata : 32'(env.prng.next());
          vif.pstrb = current.write ? current.strb : 4'h0;
          vif.pprot = current.prot;
        end else if (current != null) begin
          access_phase = 1;
          vif.penable  = 1'b1;
        end else begin
          vif.psel = 1'b0;
          vif.penable = 1'b0;
          vif.paddr = 16'(env.prng.next());
          vif.pwdata = 32'(env.prng.next());
        end
        #(SAMPLE_DELAY);
        if (current != null && access_phase && vif.pready && vif.rst_ni) begin
          current.rdata = vif.prdata;
          current.slverr = vif.pslverr;
          current.complete_cycle = env.cycle;
          completed = 1;
        end
      end
    endtask

    // Blocking transfers
    task access (bhr_apb_item item);
      item.done = 0;
      queue.push_back(item);
      while (!item.done) @(negedge vif.clk_i);
    endtask

    task write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF, output bit slverr);
      bhr_apb_item item = new();
      item.write = 1;
      item.addr  = addr;
      item.wdata = data;
      item.strb  = strb;
      item.prot  = 3'(env.prng.next());
      access (item);
      slverr = item.slverr;
    endtask

    task read(logic [15:0] addr, output logic [31:0] data, output bit slverr);
      bhr_apb_item item = new();
      item.write = 0;
      item.addr  = addr;
      item.prot  = 3'(env.prng.next());
      access (item);
      data   = item.rdata;
      slverr = item.slverr;
    endtask

    // Queue a transfer without waiting
    function bhr_apb_item post(bit write, logic [15:0] addr, logic [31:0] data,
                               logic [3:0] strb = 4'hF);
      bhr_apb_item item = new();
      item.write = write;
      item.addr  = addr;
      item.wdata = data;
      item.strb  = strb;
      item.prot  = 3'(env.prng.next());
      item.done  = 0;
      queue.push_back(item);
      return item;
    endfunction
  endclass

  // Port monitor: feeds the scoreboard in cycle order and checks the protocol
  class bhr_monitor;
    virtual bhr_tb_if vif;
    bhr_env env;
    bhr_scoreboard scoreboard;
    bhr_coverage coverage;
    int guard_left;
    bit in_reset;

    // Protocol state
    bit apb_setup_seen;
    bit apb_selected;
    int apb_wait;
    int stall_run;
    int stall_phase;
    bit held_valid;
    logic [M_TDATA_W-1:0] held_data;
    logic [M_TUSER_W-1:0] held_user;
    bit held_last;
    int blocked_run;
    longint blocked_cycles;

    // First beats and their timing, for the measurements
    longint first_beat_cycles[$];
    longint release_cycle;
    longint first_ready_cycle;

    function new(virtual bhr_tb_if vif, bhr_env env, bhr_scoreboard scoreboard,
                 bhr_coverage coverage);
      this.vif = vif;
      this.env = env;
      this.scoreboard = scoreboard;
      this.coverage = coverage;
      in_reset = 1;
      first_ready_cycle = -1;
    endfunction

    task run();
      forever begin
        @(negedge vif.clk_i);
        env.cycle++;
        #(SAMPLE_DELAY);
        observe();
      end
    endtask

    function void check_quiet(string when);
      if (vif.s_axis_tready !== 1'b0 || vif.status_ready !== 1'b0 || vif.pready !== 1'b0 ||
          vif.m_axis_tvalid !== 1'b0) begin
        scoreboard.error($sformatf(
                         "%s: s_axis_tready %b status_ready %b pready %b m_axis_tvalid %b",
                         when,
                         vif.s_axis_tready,
                         vif.status_ready,
                         vif.pready,
                         vif.m_axis_tvalid
                         ));
      end
    endfunction

    function void observe();
      longint cycle = env.cycle;
      bit s_fire;
      bit m_fire;
      bit apb_fire;
      bit status_fire;
      int meeting = 0;

      // Reset and the two cycles after it
      if (!vif.rst_ni) begin
        if (!in_reset) begin
          $display("[%0d] reset asserted", cycle);
          scoreboard.on_reset(cycle);
        end
        in_reset = 1;
        guard_left = RESET_GUARD_CYCLES;
        held_valid = 0;
        apb_setup_seen = 0;
        apb_selected = 0;
        stall_run = 0;
        return;
      end
      if (in_reset) begin
        check_quiet("first cycles after reset");
        apb_setup_seen = vif.psel && !vif.penable;
        guard_left--;
        if (guard_left == 0) begin
          in_reset = 0;
          release_cycle = cycle + 1;
          first_ready_cycle = -1;
          scoreboard.on_release(cycle + 1);
          env.reset_released = 1;
        end
        return;
      end

      s_fire = vif.s_axis_tvalid && vif.s_axis_tready;
      m_fire = vif.m_axis_tvalid && vif.m_axis_tready;
      apb_fire = vif.psel && vif.penable && vif.pready;
      status_fire = vif.status_valid && vif.status_ready;
      if (vif.s_axis_tready && first_ready_cycle < 0) first_ready_cycle = cycle;
      if (first_ready_cycle < 0 && cycle == release_cycle + INIT_PASS_CYCLES + 8) begin
        scoreboard.error($sformatf(
                         "s_axis_tready still low %0d cycles after reset", cycle - release_cycle));
      end

      check_output_rules(cycle);
      check_apb_rules(cycle);
      scoreboard.ready_levels(cycle, vif.s_axis_tready, vif.status_ready, vif.status_valid);
      if (vif.psel && !apb_selected) begin
        scoreboard.apb_select(cycle, vif.paddr, vif.pwrite);
        apb_selected = 1;
      end

      // Input first, with the snapshot taken before this cycle's APB effects
      if (s_fire) begin
        bit first = (scoreboard.open_record == null);
        if (first) begin
          first_beat_cycles.push_back(cycle);
          if (apb_fire && vif.pwrite) begin
            int pattern;
            int field;
            addr_class_e kind = bhr_bank_model::classify(vif.paddr, pattern, field);
            if (kind == ADDR_CONTROL) meeting = 1;
            else if (kind == ADDR_CMD) meeting = 2;
            else if (kind == ADDR_SHADOW) meeting = 3;
            if (meeting != 0) coverage.sample_meeting(meeting);
          end
        end
        scoreboard.input_beat(cycle, vif.s_axis_tdata, vif.s_axis_tuser, vif.s_axis_tlast,
                              env.source.current);
      end
      if (apb_fire) begin
        scoreboard.apb_complete(cycle, vif.pwrite, vif.paddr, vif.pwdata, vif.pstrb, vif.prdata,
                                vif.pslverr);
        apb_selected = 0;
      end
      if (status_fire) begin
        scoreboard.status_accept(cycle, int'(vif.status_tag), vif.status_pass);
      end
      if (m_fire) begin
        scoreboard.output_beat(cycle, vif.m_axis_tdata, vif.m_axis_tuser, vif.m_axis_tlast);
      end

      // Lane occupancy as the ports show it
      if (vif.s_axis_tvalid && !vif.s_axis_tready) begin
        blocked_run++;
        blocked_cycles++;
      end else begin
        blocked_run = 0;
      end
      if (blocked_run == 64 && stall_run > 64) begin
        coverage.blocked_long_stalls++;
        coverage.sample_buffers((scoreboard.beats_in - scoreboard.beats_out) / WIN_BEATS, 1);
      end
      if (cycle % 256 == 0) begin
        coverage.sample_buffers((scoreboard.beats_in - scoreboard.beats_out) / WIN_BEATS, 0);
      end

      // Let the model catch up with this cycle
      scoreboard.advance(cycle);
    endfunction

    // Output payload held while stalled, and stall lengths
    function void check_output_rules(longint cycle);
      if (held_valid) begin
        if (!vif.m_axis_tvalid || vif.m_axis_tdata !== held_data ||
            vif.m_axis_tuser !== held_user || vif.m_axis_tlast !== held_last) begin
          scoreboard.error($sformatf(
                           "output beat changed while stalled: %04h/%0d/%0d became %b %04h/%0d/%0d",
                           held_data,
                           held_user,
                           held_last,
                           vif.m_axis_tvalid,
                           vif.m_axis_tdata,
                           vif.m_axis_tuser,
                           vif.m_axis_tlast
                           ));
        end
      end
      if ($isunknown(
              vif.m_axis_tvalid
          ) || (vif.m_axis_tvalid && $isunknown(
              {vif.m_axis_tdata, vif.m_axis_tuser, vif.m_axis_tlast}
          ))) begin
        scoreboard.error("output beat has unknown bits");
      end
      held_valid = vif.m_axis_tvalid && !vif.m_axis_tready;
      held_data  = vif.m_axis_tdata;
      held_user  = vif.m_axis_tuser;
      held_last  = vif.m_axis_tlast;

      if (vif.m_axis_tvalid && !vif.m_axis_tready) begin
        if (stall_run == 0) stall_phase = scoreboard.beats_out % WIN_BEATS;
        stall_run++;
      end else if (stall_run > 0) begin
        coverage.sample_stall(stall_run, stall_phase);
        stall_run = 0;
      end
    endfunction

    // Check access wait states
    function void check_apb_rules(longint cycle);
      if (vif.psel && vif.penable) begin
        int pattern;
        int field;
        addr_class_e kind = bhr_bank_model::classify(vif.paddr, pattern, field);
        bit bank = bhr_bank_model::is_bank_window(kind);
        bit at_once = (!bank && kind != ADDR_UNMAPPED) || (kind == ADDR_ACTIVE && vif.pwrite);
        if (apb_setup_seen && at_once && vif.pready !== 1'b1) begin
          scoreboard.error($sformatf(
                           "access %04h did not complete in its first access cycle", vif.paddr));
        end
        apb_wait++;
        if (apb_wait > APB_WAIT_LIMIT) begin
          scoreboard.error(
              $sformatf("APB access %04h waits more than %0d cycles", vif.paddr, APB_WAIT_LIMIT));
          apb_wait = 0;
        end
        if (vif.pready) apb_wait = 0;
        if ($isunknown(vif.pready)) scoreboard.error("pready is unknown in an access cycle");
        if (vif.pready && $isunknown({vif.pslverr, vif.pwrite ? 32'h0 : vif.prdata})) begin
          scoreboard.error($sformatf("APB %04h completes with unknown PRDATA or PSLVERR", vif.paddr
                           ));
        end
      end
      apb_setup_seen = vif.psel && !vif.penable;
    endfunction

  endclass

  // Everything a test drives and checks
  class bhr_env;
    virtual bhr_tb_if vif;
    bhr_prng prng;
    bhr_coverage coverage;
    bhr_scoreboard scoreboard;
    bhr_source source;
    bhr_sink sink;
    bhr_status_driver status;
    bhr_apb_driver apb;
    bhr_monitor monitor;
    longint cycle;
    int reset_generation;
    bit reset_released;
    int next_sector_id;
    int unsigned seed;

    function new(virtual bhr_tb_if vif, string test_name, int unsigned seed);
      this.vif = vif;
      this.seed = seed;
      prng = new(seed);
      coverage = new();
      scoreboard = new(this, coverage);
      scoreboard.test_name = test_name;
      scoreboard.seed = seed;
      source = new(vif, this);
      sink = new(vif, this);
      status = new(vif, this);
      apb = new(vif, this);
      monitor = new(vif, this, scoreboard, coverage);
    endfunction

    task start();
      fork
        source.run();
        sink.run();
        status.run();
        apb.run();
        monitor.run();
      join_none
    endtask

    // Reset from a random length
    task apply_reset(int cycles);
      @(negedge vif.clk_i);
      vif.rst_ni = 1'b0;
      reset_generation++;
      reset_released = 0;
      repeat (cycles) @(negedge vif.clk_i);
      vif.rst_ni = 1'b1;
    endtask

    task wait_cycles(int cycles);
      repeat (cycles) @(negedge vif.clk_i);
    endtask

    task wait_released();
      while (!reset_released) @(negedge vif.clk_i);
    endtask

    // New sector with the usual randomization
    function bhr_sector new_sector(int max_beats = 2048);
      bhr_sector sector = new();
      sector.id = next_sector_id++;
      sector.max_beats = max_beats;
      sector.target = current_target();
      sector.srandom(prng.next());
      if (!sector.randomize()) begin
        scoreboard.error("sector randomization failed");
      end
      return sector;
    endfunction

    // Sector of a fixed length and chosen kinds
    function bhr_sector fixed_sector(
        int beats, erase_kind_e erase_kind = ERASE_NONE, apri_kind_e apri_kind = APRI_NONE,
        gap_kind_e gap_kind = GAP_NONE, noise_kind_e noise_kind = NOISE_MID);
      bhr_sector sector = new();
      sector.id = next_sector_id++;
      sector.fixed_beats = beats;
      sector.fixed_length = 1;
      sector.target = current_target();
      sector.erase_choice = int'(erase_kind);
      sector.apri_choice = int'(apri_kind);
      sector.gap_choice = int'(gap_kind);
      sector.noise_choice = int'(noise_kind);
      sector.clip_choice = 0;
      sector.srandom(prng.next());
      if (!sector.randomize()) begin
        scoreboard.error("sector randomization failed");
      end
      return sector;
    endfunction

    // Sector of a fixed length with one tag and training flag on every beat
    function bhr_sector adapt_sector(
        int beats, int tag, bit training, erase_kind_e erase_kind = ERASE_NONE,
        noise_kind_e noise_kind = NOISE_LOW, gap_kind_e gap_kind = GAP_NONE);
      bhr_sector sector = fixed_sector(beats, erase_kind, APRI_NONE, gap_kind, noise_kind);
      set_tag(sector, tag, training);
      return sector;
    endfunction

    static function void set_tag(bhr_sector sector, int tag, bit training);
      sector.tag = 4'(tag);
      sector.training = training;
      foreach (sector.tuser[beat]) begin
        sector.tuser[beat][8:5] = 4'(tag);
        sector.tuser[beat][4]   = training;
      end
    endfunction

    // Known bits of every beat, for training on a chosen pattern
    static function void fill_known(bhr_sector sector, bit value);
      foreach (sector.tuser[beat]) sector.tuser[beat][3:2] = {value, value};
    endfunction

    // Erase bits first to first + count - 1
    static function void erase_bits(bhr_sector sector, int first, int count);
      for (int k = first; k < first + count && k < sector.bits(); k++) begin
        if (k >= 0) sector.tuser[k/2][k%2] = 1'b1;
      end
    endfunction

    function int current_target_tap(int index);
      return scoreboard.model.target_tap(index);
    endfunction

    function bhr_int3_t current_target();
      bhr_int3_t taps;
      for (int index = 0; index < 3; index++) taps[index] = current_target_tap(index);
      return taps;
    endfunction

    // Wait until every driver is idle and every expected beat has arrived
    task drain(int limit);
      int waited = 0;
      while (!(source.idle() && apb.idle() && status.idle()) && waited < limit) begin
        @(negedge vif.clk_i);
        waited++;
      end
      while (scoreboard.outstanding() > 0 && waited < limit) begin
        @(negedge vif.clk_i);
        waited++;
      end
      if (waited >= limit) begin
        scoreboard.error($sformatf(
                         "drain: %0d output beats still owed after %0d cycles (source idle %0d, APB idle %0d)",
                         scoreboard.outstanding(),
                         limit,
                         source.idle(),
                         apb.idle()
                         ));
      end
    endtask
  endclass

  // Base test: reset, body, drain, final register check and verdict
  class bhr_test;
    virtual bhr_tb_if vif;
    bhr_env env;
    string name;
    int unsigned seed;
    longint max_cycles = 300000;
    int drain_limit = 100000;
    int measurement_failures;
    bit background_stop;

    function void setup(virtual bhr_tb_if vif, string name, int unsigned seed);
      this.vif  = vif;
      this.name = name;
      this.seed = seed;
    endfunction

    virtual function void configure();
    endfunction

    virtual task body();
    endtask

    task run();
      int reset_cycles;
      longint limit;
      vif.rst_ni = 1'b0;
      env = new(vif, name, seed);
      configure();
      if ($value$plusargs("MAX_CYCLES=%d", limit)) max_cycles = limit;
      $display("test %s, seed %0d, watchdog %0d cycles", name, seed, max_cycles);
      env.start();
      fork
        watchdog();
      join_none

      // Hold reset for a random time from a random start state
      reset_cycles = env.prng.range(2, 20);
      env.wait_cycles(reset_cycles);
      vif.rst_ni = 1'b1;
      env.wait_released();

      check_constants();
      body();
      stop_background();
      env.drain(drain_limit);
      final_check();
      finish();
    endtask

    // The design's package must agree with the specification
    function void check_constants();
      if (bhr_pkg::NPAT != NPAT || bhr_pkg::NSTATE != NSTATE || bhr_pkg::WIN_BITS != WIN_BITS ||
          bhr_pkg::COST_D != COST_D || bhr_pkg::COST_CAP != COST_CAP ||
          bhr_pkg::APRI_CAP != APRI_CAP || bhr_pkg::METRIC_W != METRIC_W ||
          bhr_pkg::LLR_MAX != LLR_MAX || 32'(bhr_pkg::INIT_VAR_RESET) != INIT_VAR_RESET ||
          bhr_pkg::INIT_DELTA_RESET != INIT_DELTA_RESET ||
          bhr_pkg::SA_RESET != LLR_SCALE_RESET[11:0] || bhr_pkg::SO_RESET != LLR_SCALE_RESET[23:16]) begin
        env.scoreboard.error("a constant of the design's package differs from the specification");
      end

      // Check the widths that the cost range sets
      if (bhr_pkg::LTERM_MAX != LTERM_MAX || (1 << bhr_pkg::LOG_W) - 1 != LTERM_MAX ||
          (1 << bhr_pkg::GAMMA_W) <= COST_MAX + APRI_CAP) begin
        env.scoreboard.error($sformatf(
                             "the design's LTERM_MAX %0d, LOG_W %0d or GAMMA_W %0d does not fit C + L + A",
                             bhr_pkg::LTERM_MAX,
                             bhr_pkg::LOG_W,
                             bhr_pkg::GAMMA_W
                             ));
      end
      if (4 * (COST_MAX + APRI_CAP) >= (1 << (METRIC_W - 1)) ||
          5 * COST_MAX + APRI_CAP >= (1 << (METRIC_W - 1))) begin
        env.scoreboard.error($sformatf(
                             "costs up to %0d do not fit %0d-bit metrics", COST_MAX, METRIC_W));
      end
    endfunction

    task watchdog();
      while (env.cycle < max_cycles) @(negedge vif.clk_i);
      env.scoreboard.error($sformatf("watchdog: test still running after %0d cycles", max_cycles));
      finish();
    endtask

    function void finish();
      env.scoreboard.finish_timeline();
      $display(
          "summary: %0d sectors checked, %0d beats in, %0d beats out, %0d statuses, %0d cycles",
          env.scoreboard.sectors_done, env.scoreboard.beats_in, env.scoreboard.beats_out,
          env.scoreboard.statuses, env.cycle);
      env.coverage.report();
      foreach (env.scoreboard.beat_checks[index]) env.scoreboard.beat_checks[index].report();
      if (env.scoreboard.errors == 0 && measurement_failures == 0) begin
        $display("TEST PASSED");
      end else begin
        $display("%0d mismatches, %0d missed measurements", env.scoreboard.errors,
                 measurement_failures);
        $display("TEST FAILED");
      end
      $finish;
    endfunction

    // Register accesses, each checked by the scoreboard
    task reg_write(int addr, logic [31:0] data, logic [3:0] strb = 4'hF);
      bit slverr;
      env.apb.write(16'(addr), data, strb, slverr);
    endtask

    task reg_read(int addr, output logic [31:0] data);
      bit slverr;
      env.apb.read(16'(addr), data, slverr);
    endtask

    task read_only(int addr);
      logic [31:0] data;
      reg_read(addr, data);
    endtask

    static function int shadow_addr(int pattern, int field);
      return SHADOW_BASE + WINDOW_STRIDE * pattern + 4 * field;
    endfunction

    static function int active_addr(int pattern, int field);
      return ACTIVE_BASE + WINDOW_STRIDE * pattern + 4 * field;
    endfunction

    // Wait for the pass to end, within the specification's bound
    task wait_init_done();
      logic [31:0] value;
      longint start = env.cycle;
      do begin
        reg_read(REG_STATUS, value);
        if (env.cycle - start > INIT_PASS_CYCLES + 40) begin
          env.scoreboard.error("STATUS.INIT_BUSY still reads 1 after the pass limit");
          break;
        end
      end while (value[0]);
    endtask

    // Random field value with the usual ranges, sometimes any bit pattern
    function logic [31:0] random_field(int field);
      bhr_prng prng = env.prng;
      if (prng.chance(10)) return 32'(prng.next());
      case (field)
        FIELD_T1, FIELD_T2: return 32'(prng.range(-(1 << 21), 1 << 21));
        FIELD_M0, FIELD_M1, FIELD_M2:
        return 32'(prng.range(-70, 70) * 16384 + prng.range(-8192, 8192));
        FIELD_VAR: begin
          int msb = prng.range(0, 23);
          return 32'((longint'(1) << msb) | (prng.next() & ((longint'(1) << msb) - 1)));
        end
        default: return 32'(prng.next());
      endcase
    endfunction

    // Write random whole entries through the shadow window
    task program_bank(int patterns, bit commit);
      for (int count = 0; count < patterns; count++) begin
        int pattern = env.prng.range(0, NPAT - 1);
        for (int field = 0; field < NUM_FIELDS; field++) begin
          if (env.prng.chance(70)) reg_write(shadow_addr(pattern, field), random_field(field));
        end
      end
      if (commit) reg_write(REG_CMD, 32'h2);
    endtask

    // Realistic bank: means near the programmed target, small taps, moderate variance
    task program_realistic_bank(bit commit);
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        for (int field = FIELD_T1; field <= FIELD_VAR; field++) begin
          logic [31:0] value;
          case (field)
            FIELD_T1, FIELD_T2: value = 32'(env.prng.range(-(1 << 20), 1 << 20));
            FIELD_VAR: value = 32'(env.prng.range(256 * 4, 256 * 600));
            default: begin
              int level = 0;
              for (int tap = 0; tap < 3; tap++) begin
                level += env.current_target_tap(tap) *
                    bhr_bank_model::symbol(pattern, field - FIELD_M0 + tap);
              end
              value = 32'(level * 16384 + env.prng.range(-30000, 30000));
            end
          endcase
          reg_write(shadow_addr(pattern, field), value);
        end
      end
      if (commit) reg_write(REG_CMD, 32'h2);
    endtask

    // Read every window field and entry state
    task read_bank();
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        for (int field = 0; field < NUM_FIELDS; field++) begin
          read_only(shadow_addr(pattern, field));
          read_only(active_addr(pattern, field));
        end
        read_only(ENTRY_STATE_BASE + 4 * pattern);
      end
    endtask

    task set_controls(bit clip_erase, int sa, int so);
      reg_write(REG_CTRL, 32'(clip_erase));
      reg_write(REG_LLR_SCALE, (32'(so) << 16) | 32'(sa));
    endtask

    task random_controls();
      int sa = env.prng.chance(20) ? env.prng.range(0, 4095) : env.prng.range(256, 2048);
      int so = env.prng.chance(20) ? env.prng.range(0, 255) : env.prng.range(16, 128);
      set_controls(env.prng.chance(50), sa, so);
    endtask

    task send(bhr_sector sector);
      env.source.push(sector);
    endtask

    task wait_source_idle();
      while (!env.source.idle()) @(negedge vif.clk_i);
    endtask

    task wait_outputs();
      int waited = 0;
      while (env.scoreboard.outstanding() > 0 && waited < drain_limit) begin
        @(negedge vif.clk_i);
        waited++;
      end
      if (waited >= drain_limit) begin
        env.scoreboard.error(
            $sformatf(
            "%0d output beats still owed after %0d cycles", env.scoreboard.outstanding(), waited));
      end
    endtask

    // Random register and bank traffic while sectors run
    task background_traffic(bit with_commands);
      while (!background_stop) begin
        int choice = env.prng.range(0, 99);
        int pattern = env.prng.range(0, NPAT - 1);
        int field = env.prng.range(0, NUM_FIELDS - 1);
        if (choice < 30) begin
          logic [3:0] strb = env.prng.chance(70) ? 4'hF : 4'(env.prng.range(0, 15));
          reg_write(shadow_addr(pattern, field), random_field(field), strb);
        end else if (choice < 45) begin
          read_only(shadow_addr(pattern, field));
        end else if (choice < 55) begin
          read_only(active_addr(pattern, field));
        end else if (choice < 60) begin
          read_only(ENTRY_STATE_BASE + 4 * pattern);
        end else if (choice < 68) begin
          random_controls();
        end else if (choice < 74 && with_commands) begin
          reg_write(REG_CMD, env.prng.chance(60) ? 32'h2 : 32'h4);
        end else if (choice < 80) begin
          read_only(4 * env.prng.range(0, 11));
        end else begin
          env.wait_cycles(env.prng.range(1, 60));
        end
      end
    endtask

    task start_background(bit with_commands);
      background_stop = 0;
      fork
        background_traffic(with_commands);
      join_none
    endtask

    task stop_background();
      background_stop = 1;
      while (!env.apb.idle()) @(negedge vif.clk_i);
    endtask

    // Registers at a quiet point, when no lagged event can be in flight
    task final_check();
      env.wait_cycles(QUIET_LAG + 8);
      read_only(REG_ID);
      read_only(REG_CTRL);
      read_only(REG_LLR_SCALE);
      read_only(REG_PR_TARGET);
      read_only(REG_INIT_VAR);
      read_only(REG_INIT_DELTA);
      read_only(REG_CMD);
      read_only(REG_STATUS);
      read_only(REG_ERROR);
      for (int addr = REG_ADAPT_CTRL; addr <= REG_QUALITY_CTRL; addr += 4) read_only(addr);
      read_statistics();
      read_bank();

      // Nothing may leave after the last expected beat
      env.wait_cycles(200);
      if (env.scoreboard.outstanding() != 0) begin
        env.scoreboard.error($sformatf(
                             "%0d output beats missing at the end", env.scoreboard.outstanding()));
      end
    endtask

    function void measure(string what, longint value, longint limit);
      $display("make test measurement, %s: %0d (limit %0d) %s", what, value, limit,
               value <= limit ? "met" : "MISSED");
      if (value > limit) measurement_failures++;
    endfunction

    function void require(bit condition, string what);
      if (!condition) env.scoreboard.error($sformatf("corner not reached: %s", what));
    endfunction

    // Adaptation controls, each written through APB and so captured by the model
    task enable_adaptation(bit train_en, bit dd_en, int forget_k = 8, int threshold = 8,
                           int margin = 4);
      reg_write(REG_ADAPT_CTRL, {
                10'd0, 6'(margin), 2'd0, 6'(threshold), 4'(forget_k), 2'd0, dd_en, train_en});
    endtask

    task disable_adaptation();
      logic [31:0] value;
      reg_read(REG_ADAPT_CTRL, value);
      reg_write(REG_ADAPT_CTRL, value & ~32'h3);
    endtask

    task set_divergence_limits(logic [31:0] p_limit, int var_floor, int var_ceil);
      reg_write(REG_P_LIMIT, p_limit);
      reg_write(REG_VAR_FLOOR, 32'(var_floor));
      reg_write(REG_VAR_CEIL, 32'(var_ceil));
    endtask

    task set_low_thresh(int threshold);
      reg_write(REG_QUALITY_CTRL, 32'(threshold));
    endtask

    task clear_stats();
      reg_write(REG_CMD, 32'(1) << CMD_CLEAR_STATS);
    endtask

    // Decoder statuses
    task send_status(int tag, bit pass, int gap = 0);
      env.status.push(tag, pass, gap);
    endtask

    task wait_statuses();
      while (!env.status.idle()) @(negedge vif.clk_i);
    endtask

    // Bank reads, each compared with the model when it completes
    task read_entry(int pattern, bit active, output logic [31:0] values[NUM_FIELDS]);
      for (int field = 0; field < NUM_FIELDS; field++) begin
        reg_read(active ? active_addr(pattern, field) : shadow_addr(pattern, field), values[field]);
      end
    endtask

    task read_entry_state(int pattern, output logic [31:0] value);
      reg_read(ENTRY_STATE_BASE + 4 * pattern, value);
    endtask

    // Every counter and quality register, each compared with the model
    task read_statistics();
      for (int addr = REG_FRAMING_COUNT; addr <= REG_FW_TOOK_COUNT; addr += 4) read_only(addr);
      for (int addr = REG_QUALITY; addr <= REG_SECTOR_COUNT; addr += 4) read_only(addr);
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        read_only(UPDATE_COUNT_BASE + 4 * pattern);
        read_only(SKIP_COUNT_BASE + 4 * pattern);
      end
    endtask

    // Wait until the block and the model are quiet: every driver idle, every beat out, the
    // model's timeline at the present, no pass, no update in flight and no status queued
    task wait_quiet(int limit = 50000);
      int waited = 0;
      while (!(env.source.idle() && env.apb.idle() && env.status.idle()) && waited < limit) begin
        @(negedge vif.clk_i);
        waited++;
      end
      while (!(env.scoreboard.outstanding() == 0 && env.scoreboard.model_quiet()) &&
             waited < limit) begin
        @(negedge vif.clk_i);
        waited++;
      end
      if (waited >= limit) begin
        env.scoreboard.error($sformatf(
                             "wait_quiet: block or model still busy after %0d cycles", limit));
      end
      env.wait_cycles(QUALITY_LAT + COUNT_LAT + ERROR_LAT);
    endtask

    // The model's value of a register for a read completing in the next cycle. Call it once
    // wait_quiet() has returned, when the model has caught up with the present.
    function logic [31:0] expected_register(int addr);
      return env.scoreboard.expected_register(addr);
    endfunction
  endclass

  // A handful of sectors of assorted lengths
  class bhr_test_smoke extends bhr_test;
    virtual task body();
      int lengths[6] = '{1, 20, 32, 45, 100, 700};
      wait_init_done();
      read_only(REG_ID);
      foreach (lengths[index]) send(env.fixed_sector(lengths[index]));
      wait_source_idle();
    endtask
  endclass

  // Every length class, back to back and with gaps and stalls
  class bhr_test_sector_lengths extends bhr_test;
    int random_sectors = 30;

    virtual function void configure();
      void'($value$plusargs("SECTORS=%d", random_sectors));
      max_cycles = 100000 + 3000 * random_sectors;
    endfunction

    virtual task body();
      int lengths[] = '{1, 2, 31, 32, 33, 63, 64, 65, 96, 97, 160, 1, 1, 250, 31, 1};
      wait_init_done();
      program_realistic_bank(1);

      $display("[%0d] back-to-back sectors, output ready held high", env.cycle);
      foreach (lengths[index]) send(env.fixed_sector(lengths[index]));
      wait_source_idle();
      wait_outputs();

      $display("[%0d] random sectors with input gaps and output stalls", env.cycle);
      env.sink.ready_percent = 70;
      for (int count = 0; count < random_sectors; count++) begin
        send(env.new_sector(1024));
        if (count % 6 == 5) begin
          wait_source_idle();
          random_controls();
        end
      end
      wait_source_idle();
      require(
          env.coverage.sectors_by_class[0] > 0 && env.coverage.sectors_by_class[1] > 0 &&
              env.coverage.sectors_by_class[2] > 0 && env.coverage.sectors_by_class[3] > 0,
          "every length class");
    endtask
  endclass

  // Output stalls of thousands of cycles started at every phase of a window period
  class bhr_test_stall_finding1 extends bhr_test;
    int stall_points = 12;

    virtual function void configure();
      void'($value$plusargs("STALLS=%d", stall_points));
      max_cycles = 100000 + 8000 * stall_points;
    endfunction

    virtual task body();
      wait_init_done();
      program_realistic_bank(1);
      for (int point = 0; point < stall_points; point++) begin
        bhr_sector sector = env.fixed_sector(
            WIN_BEATS * 24 + env.prng.range(0, WIN_BEATS - 1), ERASE_WINDOW_EDGE
        );
        int offset = (point * 2 * WIN_BEATS) / stall_points + env.prng.range(0, 1);
        env.sink.stall_after_beats = env.scoreboard.beats_out + WIN_BEATS * env.prng.range(2, 8) +
            offset % WIN_BEATS;
        env.sink.stall_cycles = env.prng.range(1000, 5000);
        $display("[%0d] stall %0d: %0d cycles from output beat offset %0d of a window", env.cycle,
                 point, env.sink.stall_cycles, offset % WIN_BEATS);
        send(sector);
        send(env.fixed_sector(env.prng.range(1, 200)));
        wait_source_idle();
        wait_outputs();
      end
      require(env.coverage.blocked_long_stalls > 0, "input blocked by a long output stall");
    endtask
  endclass

  // Random long stalls under random traffic
  class bhr_test_stall_random extends bhr_test;
    int sectors = 16;

    virtual function void configure();
      void'($value$plusargs("SECTORS=%d", sectors));
      max_cycles = 100000 + 10000 * sectors;
    endfunction

    virtual task body();
      wait_init_done();
      program_realistic_bank(1);
      env.sink.long_stall_per_mille = 2;
      env.sink.long_stall_min = 300;
      env.sink.long_stall_max = 6000;
      env.sink.ready_percent = 90;
      for (int count = 0; count < sectors; count++) send(env.new_sector(1500));
      wait_source_idle();
      require(env.coverage.stalls_by_length[4] + env.coverage.stalls_by_length[5] > 0,
              "an output stall of over 1,024 cycles");
    endtask
  endclass

  // Lanes finishing out of order under a stall (windows 0-2, 6-10 and 14 on)
  class bhr_test_stall_out_of_order extends bhr_test;
    virtual task body();
      for (int round = 0; round < 3; round++) begin
        int stall = 1500 + 1500 * round;
        int beats_before;
        int total;
        if (round > 0) begin
          env.apply_reset(env.prng.range(1, 5));
          env.wait_released();
        end
        wait_init_done();
        if (round == 2) program_realistic_bank(1);
        $display("[%0d] round %0d: output held for %0d cycles", env.cycle, round, stall);
        env.sink.hold = 1;
        beats_before  = env.scoreboard.beats_in;
        send(env.fixed_sector(3 * WIN_BEATS));
        send(env.fixed_sector(5 * WIN_BEATS));
        send(env.fixed_sector(20 * WIN_BEATS + 7));
        total = 28 * WIN_BEATS + 7;
        env.wait_cycles(stall);
        $display("[%0d] %0d of %0d beats accepted before release", env.cycle,
                 env.scoreboard.beats_in - beats_before, total);
        require(env.scoreboard.beats_in - beats_before < total,
                "input held back by the output stall");
        env.sink.hold = 0;
        wait_source_idle();
        wait_outputs();
      end
    endtask
  endclass

  // A one-beat sector between two sectors while the next one is held
  class bhr_test_one_beat_between extends bhr_test;
    virtual task body();
      int first_lengths[5] = '{5 * WIN_BEATS, 5 * WIN_BEATS - 11, 1, 2 * WIN_BEATS, WIN_BEATS + 1};
      wait_init_done();
      foreach (first_lengths[index]) begin
        $display("[%0d] %0d beats, one beat, then a long sector", env.cycle, first_lengths[index]);
        send(env.fixed_sector(first_lengths[index]));
        send(env.fixed_sector(1));
        if (index == 2) send(env.fixed_sector(1));
        send(env.fixed_sector(10 * WIN_BEATS));
        wait_source_idle();
        wait_outputs();
      end
    endtask
  endclass

  // The previous sector's tail must drain while the next one pauses after one beat
  class bhr_test_pause_after_one_beat extends bhr_test;
    virtual task body();
      wait_init_done();
      env.scoreboard.measure_latency = 1;
      for (int round = 0; round < 4; round++) begin
        bhr_sector leading = env.fixed_sector(4 * WIN_BEATS + 9 * round);
        bhr_sector paused = env.fixed_sector(6 * WIN_BEATS);
        paused.gap_before[1] = 3000;
        $display("[%0d] tail of sector %0d while sector %0d pauses after one beat", env.cycle,
                 leading.id, paused.id);
        send(leading);
        send(paused);
        wait_source_idle();
        wait_outputs();
        if (!env.scoreboard.sector_last_out.exists(leading.id)) begin
          env.scoreboard.error($sformatf("sector %0d has no recorded tail", leading.id));
        end else begin
          if (env.scoreboard.sector_last_out[leading.id] >=
              env.scoreboard.sector_first_in[paused.id] + paused.gap_before[1]) begin
            env.scoreboard.error(
                $sformatf("sector %0d drained only after the paused sector resumed", leading.id));
          end
          measure($sformatf("tail latency of sector %0d with the next sector paused", leading.id),
                  env.scoreboard.sector_max_latency[leading.id], LATENCY_LIMIT);
        end
      end
    endtask
  endclass

  // Compare the observed LLRs of copies of one sector
  class bhr_test_copies extends bhr_test;
    bhr_sector copies[$];

    function bhr_sector copy_of(bhr_sector probe);
      bhr_sector copy = probe.clone();
      copy.id = env.next_sector_id++;
      copies.push_back(copy);
      return copy;
    endfunction

    function void compare_copies(string what);
      foreach (copies[index]) begin
        if (!env.scoreboard.observed_log.exists(copies[index].id)) begin
          env.scoreboard.error($sformatf("copy %0d of the probe sector was not observed", index));
        end else if (env.scoreboard.observed_log[copies[index].id] !=
                     env.scoreboard.observed_log[copies[0].id]) begin
          env.scoreboard.error(
              $sformatf(
              "copy %0d of the probe sector gives other LLRs than copy 0 (%s)", index, what));
        end
      end
      $display("[%0d] %0d copies of the probe sector compared", env.cycle, copies.size());
    endfunction
  endclass

  // The first sector after reset, from random start state and after traffic
  class bhr_test_first_after_reset extends bhr_test_copies;
    virtual task body();
      bhr_sector probe = env.fixed_sector(2 * WIN_BEATS + 5, ERASE_NONE, APRI_RANDOM);
      for (int round = 0; round < 4; round++) begin
        if (round > 0) begin
          env.sink.ready_percent = 60;
          for (int count = 0; count < 3; count++) send(env.new_sector(400));
          env.wait_cycles(env.prng.range(100, 900));
          env.apply_reset(env.prng.range(1, 8));
          env.wait_released();
          env.sink.ready_percent = 100;
          env.source.queue = {};
        end
        send(copy_of(probe));
        wait_source_idle();
        wait_outputs();
      end
      compare_copies("first after reset");
    endtask
  endclass

  // One sector's LLRs do not depend on the sector before it
  class bhr_test_predecessor_independence extends bhr_test_copies;
    virtual task body();
      bhr_sector probe;
      bhr_sector predecessors[$];
      wait_init_done();
      probe = env.fixed_sector(2 * WIN_BEATS + 5, ERASE_NONE, APRI_RANDOM);
      send(copy_of(probe));
      wait_source_idle();
      wait_outputs();
      predecessors.push_back(env.fixed_sector(
                             9 * WIN_BEATS + 3, ERASE_NONE, APRI_NONE, GAP_NONE, NOISE_UNIFORM));
      predecessors.push_back(env.fixed_sector(1));
      predecessors.push_back(env.fixed_sector(3 * WIN_BEATS, ERASE_SECTOR_END));
      predecessors.push_back(env.fixed_sector(WIN_BEATS - 1, ERASE_NONE, APRI_EXTREME));
      predecessors.push_back(env.fixed_sector(
                             4 * WIN_BEATS, ERASE_NONE, APRI_NONE, GAP_BURSTY, NOISE_HIGH));
      foreach (predecessors[index]) begin
        send(predecessors[index]);
        send(copy_of(probe));
      end
      wait_source_idle();
      wait_outputs();
      compare_copies("after other predecessors");
    endtask
  endclass

  // A-priori LLRs at both extremes and the largest scale
  class bhr_test_apriori_extremes extends bhr_test;
    virtual task body();
      int scales[4] = '{4095, 4095, 16, 0};
      wait_init_done();
      foreach (scales[index]) begin
        set_controls(0, scales[index], index == 1 ? 255 : 64);
        send(env.fixed_sector(3 * WIN_BEATS + 5, ERASE_NONE, APRI_EXTREME, GAP_NONE, NOISE_LOW));
        send(env.fixed_sector(2 * WIN_BEATS, ERASE_NONE, APRI_EXTREME, GAP_NONE, NOISE_UNIFORM));
        send(env.fixed_sector(4 * WIN_BEATS - 3, ERASE_WINDOW_EDGE, APRI_EXTREME));
        send(env.fixed_sector(2 * WIN_BEATS, ERASE_NONE, APRI_AGREE, GAP_RANDOM, NOISE_HIGH));
        wait_source_idle();
      end
      program_bank(NPAT, 1);
      set_controls(0, 4095, 255);
      for (int count = 0; count < 4; count++) begin
        send(env.fixed_sector(
             3 * WIN_BEATS + count, ERASE_NONE, APRI_EXTREME, GAP_NONE, NOISE_UNIFORM));
      end
      wait_source_idle();
      require(env.coverage.apri_extremes[0] > 0 && env.coverage.apri_extremes[1] > 0,
              "a-priori LLRs of -32 and +31");
    endtask
  endclass

  // Erasure bursts at window and sector edges, and clipped samples
  class bhr_test_erasure_bursts extends bhr_test;
    virtual task body();
      erase_kind_e kinds[5] = '{
          ERASE_WINDOW_EDGE,
          ERASE_SECTOR_END,
          ERASE_SECTOR_START,
          ERASE_SINGLES,
          ERASE_RANDOM
      };
      wait_init_done();
      program_realistic_bank(1);
      for (int round = 0; round < 4; round++) begin
        foreach (kinds[index]) begin
          send(env.fixed_sector(env.prng.range(1, 12 * WIN_BEATS), kinds[index], APRI_RANDOM));
        end
      end
      wait_source_idle();

      // A wholly erased sector
      begin
        bhr_sector sector = env.fixed_sector(2 * WIN_BEATS + 3);
        foreach (sector.tuser[beat]) sector.tuser[beat][1:0] = 2'b11;
        send(sector);
      end

      // Erasures exactly 63 and 64 bits after a bit, inside a window and across window edges
      begin
        bhr_sector sector = env.fixed_sector(4 * WIN_BEATS);
        sector.tuser[63][1]  = 1'b1;
        sector.tuser[100][0] = 1'b1;
        send(sector);
      end

      // Clipped samples with clip erasure off and on
      for (int round = 0; round < 4; round++) begin
        bhr_sector sector;
        set_controls(round % 2, 1024, 16);
        sector = env.new_sector(600);
        sector.clip_choice = 20;
        sector.noise_choice = int'(NOISE_HIGH);
        void'(sector.randomize());
        send(sector);
        wait_source_idle();
      end
      require(
          env.coverage.erase_places[0] > 0 && env.coverage.erase_places[1] > 0 &&
              env.coverage.erase_places[2] > 0 && env.coverage.erase_places[3] > 0 &&
              env.coverage.erase_places[4] > 0,
          "erasures at every window and sector edge");
      require(env.coverage.clipped_bits[0] > 0 && env.coverage.clipped_bits[1] > 0,
              "clipped samples with clip erasure off and on");
    endtask
  endclass

  // Bank and control writes during sectors, and first beats meeting APB writes
  class bhr_test_apb_during_sector extends bhr_test;
    int sectors = 24;

    virtual function void configure();
      void'($value$plusargs("SECTORS=%d", sectors));
      max_cycles = 200000 + 3000 * sectors;
    endfunction

    virtual task body();
      wait_init_done();
      program_realistic_bank(1);
      env.sink.ready_percent = 80;
      start_background(1);
      for (int count = 0; count < sectors; count++) send(env.new_sector(600));
      wait_source_idle();
      stop_background();

      // First beats in the cycle of a register write, a command and a bank write
      $display("[%0d] first beats meeting APB writes", env.cycle);
      for (int kind = 1; kind <= 3; kind++) begin
        int tries = 0;
        while (env.coverage.meetings[kind] < 3 && tries < 40) begin
          int pattern = env.prng.range(0, NPAT - 1);
          int field = env.prng.range(0, NUM_FIELDS - 1);
          env.source.meet_apb = 1;
          send(env.fixed_sector(env.prng.range(1, 80)));
          while (!env.source.idle()) begin
            case (kind)
              1: random_controls();
              2: reg_write(REG_CMD, env.prng.chance(50) ? 32'h2 : 32'h4);
              default: reg_write(shadow_addr(pattern, field), random_field(field));
            endcase
          end
          env.source.meet_apb = 0;
          if (kind != 3) reg_write(shadow_addr(pattern, field), random_field(field));
          tries++;
        end
        require(env.coverage.meetings[kind] > 0, $sformatf(
                "first beat meeting APB write kind %0d", kind));
      end
    endtask
  endclass

  // Register masks and strobes, commit, discard and initialization from a new target
  class bhr_test_bank_commands extends bhr_test;
    virtual task body();
      wait_init_done();

      $display("[%0d] register masks and strobes", env.cycle);
      for (int count = 0; count < 40; count++) begin
        int addr = 4 * env.prng.range(1, 5);
        reg_write(addr, 32'(env.prng.next()), 4'(env.prng.range(0, 15)));
        read_only(addr);
      end

      $display("[%0d] field writes, commit and discard", env.cycle);
      for (int round = 0; round < 6; round++) begin
        for (int count = 0; count < 12; count++) begin
          int pattern = env.prng.range(0, NPAT - 1);
          int field = env.prng.range(0, NUM_FIELDS - 1);
          reg_write(shadow_addr(pattern, field), random_field(field), env.prng.chance(50
                    ) ? 4'hF : 4'(env.prng.range(0, 15)));
          read_only(shadow_addr(pattern, field));
          read_only(active_addr(pattern, field));
          read_only(ENTRY_STATE_BASE + 4 * pattern);
        end
        reg_write(REG_CMD, (round % 2 == 0) ? 32'h2 : 32'h4);
        read_bank();
        send(env.fixed_sector(env.prng.range(1, 3 * WIN_BEATS)));
      end
      wait_source_idle();

      $display("[%0d] initialization from a new target", env.cycle);
      program_bank(8, 0);
      reg_write(REG_PR_TARGET, 32'(env.prng.next()) & 32'h00FF_FFFF);
      reg_write(REG_INIT_VAR, 32'(env.prng.range(1, 1 << 24)));
      reg_write(REG_INIT_DELTA, 32'(env.prng.next()));
      reg_write(REG_CMD, 32'h1);
      read_only(shadow_addr(env.prng.range(0, NPAT - 1), FIELD_VAR));
      wait_init_done();
      read_bank();
      send(env.fixed_sector(3 * WIN_BEATS + 2));
      wait_source_idle();

      $display("[%0d] configuration written during a pass waits for the next pass", env.cycle);
      reg_write(REG_CMD, 32'h1);
      reg_write(REG_PR_TARGET, 32'(env.prng.next()) & 32'h00FF_FFFF);
      reg_write(REG_INIT_VAR, 32'(env.prng.range(1, 1 << 24)));
      reg_write(REG_INIT_DELTA, 32'(env.prng.next()));
      wait_init_done();
      read_bank();
      reg_write(REG_CMD, 32'h1);
      wait_init_done();
      read_bank();
      send(env.fixed_sector(2 * WIN_BEATS + 9));
      wait_source_idle();
    endtask
  endclass

  // One field written after a discard takes the rest of the entry from the active copy
  class bhr_test_bank_field_after_discard extends bhr_test;
    virtual task body();
      wait_init_done();
      program_realistic_bank(1);
      for (int count = 0; count < 12; count++) begin
        int pattern = env.prng.range(0, NPAT - 1);
        for (int field = 0; field < NUM_FIELDS; field++) begin
          reg_write(shadow_addr(pattern, field), random_field(field));
        end
        reg_write(REG_CMD, 32'h4);
        reg_write(shadow_addr(pattern, env.prng.range(0, NUM_FIELDS - 1)), random_field(0),
                  env.prng.chance(50) ? 4'hF : 4'(env.prng.range(1, 15)));
        for (int field = 0; field < NUM_FIELDS; field++) read_only(shadow_addr(pattern, field));
        read_only(ENTRY_STATE_BASE + 4 * pattern);
        reg_write(REG_CMD, 32'h2);
        for (int field = 0; field < NUM_FIELDS; field++) read_only(active_addr(pattern, field));
        send(env.fixed_sector(env.prng.range(1, 2 * WIN_BEATS)));
      end
      wait_source_idle();
      read_bank();
    endtask
  endclass

  // Both copies of every entry after reset, from random state and after traffic
  class bhr_test_bank_readback_after_reset extends bhr_test;
    virtual task body();
      for (int round = 0; round < 3; round++) begin
        if (round > 0) begin
          program_bank(NPAT, 1);
          program_bank(NPAT / 2, 0);
          send(env.new_sector(300));
          env.wait_cycles(env.prng.range(10, 300));
          env.apply_reset(env.prng.range(1, 6));
          env.wait_released();
          env.source.queue = {};
        end
        wait_init_done();
        $display("[%0d] read-back of the bank after reset %0d", env.cycle, round);
        read_bank();
        send(env.fixed_sector(2 * WIN_BEATS + 3));
        wait_source_idle();
      end
    endtask
  endclass

  // Error responses, and nothing changed by them
  class bhr_test_apb_errors extends bhr_test;
    virtual task body();
      int holes[] = '{'h030, 'h0FC, 'h800, 'hFFC, 'h2080, 'h20FC, 'h3000, 'h7FFC, 'hFFFC};
      wait_init_done();
      program_bank(6, 0);
      foreach (holes[index]) begin
        reg_write(holes[index], 32'(env.prng.next()));
        read_only(holes[index]);
        read_only(holes[index] + 1);
      end
      for (int field = NUM_FIELDS; field < 16; field++) begin
        int pattern = env.prng.range(0, NPAT - 1);
        reg_write(shadow_addr(pattern, field), 32'(env.prng.next()));
        read_only(shadow_addr(pattern, field));
        read_only(active_addr(pattern, field));
        reg_write(active_addr(pattern, field), 32'(env.prng.next()));
      end
      reg_write(REG_ID, 32'(env.prng.next()));
      reg_write(REG_STATUS, 32'(env.prng.next()));
      reg_write(REG_FRAMING_COUNT, 32'(env.prng.next()));
      reg_write(REG_DROPPED_COUNT, 32'(env.prng.next()));
      reg_write(REG_FW_TOOK_COUNT, 32'(env.prng.next()));
      for (int count = 0; count < 12; count++) begin
        int pattern = env.prng.range(0, NPAT - 1);
        reg_write(active_addr(pattern, env.prng.range(0, NUM_FIELDS - 1)), 32'(env.prng.next()));
        reg_write(ENTRY_STATE_BASE + 4 * pattern, 32'(env.prng.next()));
      end

      // Holes and active-window writes complete at once, also during a pass
      reg_write(REG_CMD, 32'h1);
      for (int count = 0; count < 6; count++) begin
        int pattern = env.prng.range(0, NPAT - 1);
        reg_write(shadow_addr(pattern, env.prng.range(NUM_FIELDS, 15)), 32'(env.prng.next()));
        read_only(active_addr(pattern, env.prng.range(NUM_FIELDS, 15)));
        reg_write(active_addr(pattern, env.prng.range(0, NUM_FIELDS - 1)), 32'(env.prng.next()));
      end
      wait_init_done();

      // Errors while a sector runs leave it alone
      send(env.fixed_sector(6 * WIN_BEATS));
      foreach (holes[index]) reg_write(holes[index], 32'(env.prng.next()));
      wait_source_idle();
      read_bank();
      require(
          env.coverage.addr_classes[int'(ADDR_UNMAPPED)] > 0 &&
              env.coverage.addr_classes[int'(ADDR_WINDOW_HOLE)] > 0,
          "unmapped and hole accesses");
    endtask
  endclass

  // Reset alone in mid-traffic, and every port used in the first cycle after it
  class bhr_test_reset_mid_traffic extends bhr_test;
    int resets = 6;

    virtual task body();
      wait_init_done();
      for (int round = 0; round < resets; round++) begin
        int hold;
        bhr_apb_item probe;
        program_bank(4, 1);
        random_controls();
        env.sink.ready_percent = (round % 2 == 0) ? 100 : 40;
        for (int count = 0; count < 4; count++) send(env.new_sector(500));
        for (int count = 0; count < 10; count++)
        env.status.push(env.prng.range(0, 15), env.prng.range(0, 1), 0);
        if (round == 3)
          reg_write(shadow_addr(env.prng.range(0, NPAT - 1), 0), 32'(env.prng.next()));
        env.wait_cycles(env.prng.range(20, 900));
        if (round == 3) void'(env.apb.post(1, 16'(shadow_addr(3, 2)), 32'(env.prng.next())));
        hold = env.prng.range(1, 12);
        $display("[%0d] reset %0d for %0d cycles (%0d beats in, %0d out)", env.cycle, round, hold,
                 env.scoreboard.beats_in, env.scoreboard.beats_out);
        @(negedge vif.clk_i);
        vif.rst_ni = 1'b0;
        env.reset_generation++;
        env.reset_released = 0;
        env.wait_cycles(hold);

        // Queue an ID read so that its access phase falls in the first cycle after reset
        vif.rst_ni = 1'b1;
        env.status.push(env.prng.range(0, 15), 1, 0);
        if (env.source.idle()) send(env.fixed_sector(env.prng.range(1, 100)));
        #1;
        probe = env.apb.post(0, 16'(REG_ID), '0);
        env.wait_released();
        while (!probe.done) @(negedge vif.clk_i);
        if (round != 3 && probe.complete_cycle != env.monitor.release_cycle) begin
          env.scoreboard.error($sformatf(
                               "ID read after reset completed in cycle %0d, first allowed %0d",
                               probe.complete_cycle,
                               env.monitor.release_cycle
                               ));
        end
        read_only(REG_LLR_SCALE);
        read_only(REG_CTRL);
        read_only(REG_ERROR);
        read_only(REG_FRAMING_COUNT);
        read_only(REG_DROPPED_COUNT);
        wait_init_done();
        for (int pattern = 0; pattern < NPAT; pattern += 5)
        read_only(ENTRY_STATE_BASE + 4 * pattern);
        wait_source_idle();
        wait_outputs();
        while (!env.status.idle()) @(negedge vif.clk_i);
      end
    endtask
  endclass

  // Status queue: back-to-back statuses, dropped counts and the full queue
  class bhr_test_status_queue extends bhr_test;
    virtual task body();
      wait_init_done();
      for (int count = 0; count < 120; count++) begin
        env.status.push(env.prng.range(0, 15), env.prng.range(0, 1), 0);
      end
      for (int count = 0; count < 40; count++) begin
        read_only(REG_STATUS);
        read_only(REG_DROPPED_COUNT);
      end
      while (!env.status.idle()) @(negedge vif.clk_i);

      // Statuses offered during a pass must wait for it
      for (int count = 0; count < 20; count++) env.status.push(env.prng.range(0, 15), 1, 0);
      reg_write(REG_CMD, 32'h1);
      wait_init_done();
      for (int count = 0; count < 60; count++) begin
        env.status.push(env.prng.range(0, 15), env.prng.range(0, 1), env.prng.range(0, 3));
      end
      send(env.fixed_sector(5 * WIN_BEATS));
      for (int count = 0; count < 30; count++) read_only(REG_STATUS);
      while (!env.status.idle()) @(negedge vif.clk_i);
      env.wait_cycles(STATUS_APPLY_CYCLES + 4);
      read_only(REG_DROPPED_COUNT);
      read_only(REG_STATUS);
      $display("[%0d] %0d statuses accepted", env.cycle, env.scoreboard.statuses);
    endtask
  endclass

  // Initialization command while a sector is in flight
  class bhr_test_init_during_sector extends bhr_test;
    virtual task body();
      wait_init_done();
      for (int round = 0; round < 4; round++) begin
        bhr_sector running;
        longint blocked;
        program_realistic_bank(1);
        program_bank(4, 0);
        running = env.fixed_sector(20 * WIN_BEATS + 5, ERASE_NONE, APRI_RANDOM);
        send(running);
        while (env.source.current != running) @(negedge vif.clk_i);
        env.wait_cycles(env.prng.range(50, 300));
        reg_write(REG_PR_TARGET, {
                  8'h00,
                  8'(env.prng.range(-40, 40)),
                  8'(env.prng.range(-60, 60)),
                  8'(env.prng.range(-40, 40))
                  });
        reg_write(REG_INIT_VAR, 32'(env.prng.range(256, 256 * 900)));
        $display("[%0d] CMD.INIT during sector %0d", env.cycle, running.id);
        blocked = env.monitor.blocked_cycles;
        reg_write(REG_CMD, (round == 3) ? 32'h7 : 32'h1);
        if (round == 2) reg_write(REG_CMD, 32'h1);
        wait_init_done();
        require(env.source.current != running || env.monitor.blocked_cycles > blocked,
                "input held during the pass");
        send(env.fixed_sector(4 * WIN_BEATS + 3));
        wait_source_idle();
        wait_outputs();
        read_bank();
      end
    endtask
  endclass

  // Tag and training changes inside a sector, over-length sectors, sticky errors
  class bhr_test_framing_errors extends bhr_test;
    virtual task body();
      bhr_sector sector;
      wait_init_done();

      $display("[%0d] tag change", env.cycle);
      sector = env.fixed_sector(3 * WIN_BEATS);
      sector.tuser[10][8:5] = sector.tuser[10][8:5] + 1;
      sector.tuser[40][8:5] = sector.tuser[40][8:5] + 3;
      send(sector);
      wait_source_idle();
      env.wait_cycles(QUIET_LAG + 8);
      read_only(REG_ERROR);
      read_only(REG_FRAMING_COUNT);
      reg_write(REG_ERROR, 32'h1);
      read_only(REG_ERROR);

      $display("[%0d] training change, and both in one beat", env.cycle);
      sector = env.fixed_sector(2 * WIN_BEATS + 1);
      sector.tuser[5][4] = !sector.tuser[5][4];
      sector.tuser[6][4] = !sector.tuser[6][4];
      sector.tuser[6][8:5] = sector.tuser[6][8:5] + 1;
      send(sector);
      wait_source_idle();
      env.wait_cycles(QUIET_LAG + 8);
      read_only(REG_ERROR);
      read_only(REG_FRAMING_COUNT);
      reg_write(REG_ERROR, 32'h2);
      read_only(REG_ERROR);
      reg_write(REG_ERROR, 32'h1);
      read_only(REG_ERROR);

      $display("[%0d] over-length sector", env.cycle);
      sector = env.fixed_sector(MAX_SECTOR_BEATS + 1, ERASE_NONE, APRI_RANDOM);
      send(sector);
      send(env.fixed_sector(40));
      wait_source_idle();
      env.wait_cycles(QUIET_LAG + 8);
      read_only(REG_ERROR);
      read_only(REG_FRAMING_COUNT);
      reg_write(REG_ERROR, 32'h4);
      read_only(REG_ERROR);
    endtask
  endclass

  // Back-to-back sectors of the largest length at full rate
  class bhr_test_throughput extends bhr_test;
    int sectors = 3;

    virtual function void configure();
      void'($value$plusargs("SECTORS=%d", sectors));
      max_cycles = 30000 * (sectors + 1);
    endfunction

    virtual task body();
      longint firsts[$];
      int base;
      wait_init_done();
      program_realistic_bank(1);
      env.scoreboard.measure_latency = 1;
      base = env.monitor.first_beat_cycles.size();
      for (int count = 0; count < sectors; count++) begin
        send(env.fixed_sector(MAX_SECTOR_BEATS, ERASE_NONE, APRI_RANDOM));
      end
      wait_source_idle();
      wait_outputs();
      firsts = env.monitor.first_beat_cycles[base:$];
      for (int index = 1; index < firsts.size(); index++) begin
        measure($sformatf("throughput, cycles from first beat %0d to %0d", index - 1, index),
                firsts[index] - firsts[index-1], THROUGHPUT_LIMIT);
      end
      if (firsts.size() < 2) env.scoreboard.error("fewer than two sectors measured");
      measure("latency, most cycles from a beat to its LLR beat", env.scoreboard.max_latency,
              LATENCY_LIMIT);
    endtask
  endclass

  // Everything at once
  class bhr_test_random extends bhr_test;
    int sectors = 40;

    virtual function void configure();
      void'($value$plusargs("SECTORS=%d", sectors));
      max_cycles = 100000 + 5000 * sectors;
    endfunction

    virtual task body();
      wait_init_done();
      program_bank(NPAT, 1);
      env.sink.ready_percent = 60 + env.prng.range(0, 40);
      env.sink.long_stall_per_mille = 1;
      env.sink.long_stall_min = 100;
      env.sink.long_stall_max = 2500;
      start_background(1);
      for (int count = 0; count < sectors; count++) begin
        send(env.new_sector(env.prng.chance(10) ? 4096 : 700));
        if (env.prng.chance(30)) begin
          env.status.push(env.prng.range(0, 15), env.prng.range(0, 1), env.prng.range(0, 50));
        end
      end
      wait_source_idle();
    endtask
  endclass

  // ERROR clears completing in the cycles around the beat that sets the bit
  class bhr_test_error_clear_meeting extends bhr_test;
    localparam int ChangeBeat = 40;
    localparam int Lead = 6;
    localparam int LatestSet = 3;

    virtual task body();
      int stays_set = 0;
      int same_cycle = 0;
      int cleared = 0;
      int undecided = 0;
      bit offsets[int];
      wait_init_done();
      for (int round = 0; round < 28; round++) begin
        int error_bit = round % 2;
        int delay = round / 2;
        int base = env.scoreboard.beats_in;
        bhr_sector sector = env.fixed_sector(2 * WIN_BEATS);
        bhr_sector_record record;
        bhr_apb_item clear;
        longint offset;

        // Change the tag or the training flag of one beat
        if (error_bit == ERROR_TAG_CHANGE) begin
          sector.tuser[ChangeBeat][8:5] = sector.tuser[ChangeBeat][8:5] + 1;
        end else begin
          sector.tuser[ChangeBeat][4] = !sector.tuser[ChangeBeat][4];
        end
        send(sector);

        // Post the clear a few cycles ahead of that beat, later in every round
        while (env.scoreboard.beats_in < base + ChangeBeat - Lead) @(negedge vif.clk_i);
        record = env.scoreboard.open_record;
        env.wait_cycles(delay);
        clear = env.apb.post(1, 16'(REG_ERROR), 32'(1) << error_bit);
        while (!clear.done || record.beats_in() <= ChangeBeat) @(negedge vif.clk_i);
        offset = clear.complete_cycle - record.accept_cycle[ChangeBeat];
        offsets[int'(offset)] = 1;
        wait_source_idle();
        wait_outputs();
        env.wait_cycles(QUIET_LAG + 8);

        // Judge the clear against the latest cycle the bit may be set in
        // The bit is set no earlier than the beat's cycle, and a set in the cycle of its clear
        // stays, so a clear up to that cycle leaves it set. The model takes the beat before the
        // clear within one cycle, so the bit is set again in the model there.
        if (offset <= 0) begin
          if (offset == 0) begin
            env.scoreboard.model.error_bits[error_bit] = 1'b1;
            same_cycle++;
          end
          stays_set++;
          $display("[%0d] clear %0d cycles ahead of the beat: bit %0d must stay set", env.cycle,
                   -offset, error_bit);
          read_only(REG_ERROR);
          reg_write(REG_ERROR, 32'h7, 4'hE);
          read_only(REG_ERROR);
        end else if (offset > LatestSet) begin
          cleared++;
          $display("[%0d] clear %0d cycles after the beat: bit %0d must be clear", env.cycle,
                   offset, error_bit);
          read_only(REG_ERROR);
        end else begin
          undecided++;
          $display("[%0d] clear %0d cycles after the beat: bit %0d may be either", env.cycle,
                   offset, error_bit);
        end
        reg_write(REG_ERROR, 32'h7);
        read_only(REG_ERROR);
        read_only(REG_FRAMING_COUNT);
      end
      $display("clears: %0d up to the beat (%0d in its cycle), %0d after the set, %0d open",
               stays_set, same_cycle, cleared, undecided);
      require(stays_set > same_cycle && cleared > 0, "clears before and after the set");
      for (int offset = 0; offset <= LatestSet + 1; offset++) begin
        require(offsets.exists(offset), $sformatf("a clear %0d cycles after the beat", offset));
      end
    endtask
  endclass

  // Over-length sectors well past the limit, and one just past it right behind
  class bhr_test_overlength_long extends bhr_test;
    virtual function void configure();
      max_cycles = 150000;
    endfunction

    virtual task body();
      bhr_sector sector;
      longint unsigned framing_before;
      wait_init_done();
      program_realistic_bank(1);
      framing_before = env.scoreboard.model.framing_count;

      $display("[%0d] %0d beats, a tag change before the limit and a training change after it",
               env.cycle, MAX_SECTOR_BEATS + 300);
      sector = env.fixed_sector(MAX_SECTOR_BEATS + 300, ERASE_WINDOW_EDGE, APRI_RANDOM);
      sector.tuser[100][8:5] = sector.tuser[100][8:5] + 1;
      sector.tuser[MAX_SECTOR_BEATS+150][4] = !sector.tuser[MAX_SECTOR_BEATS+150][4];
      send(sector);
      send(env.fixed_sector(MAX_SECTOR_BEATS + 2));
      send(env.fixed_sector(WIN_BEATS + 3));
      wait_source_idle();
      env.wait_cycles(QUIET_LAG + 8);
      $display("[%0d] all beats in, ERROR and FRAMING_COUNT read back", env.cycle);
      read_only(REG_ERROR);
      read_only(REG_FRAMING_COUNT);
      wait_outputs();
      require(env.scoreboard.model.framing_count - framing_before == 4,
              "two over-length sectors and two changes counted by the model");
      reg_write(REG_ERROR, 32'h4);
      read_only(REG_ERROR);
      reg_write(REG_ERROR, 32'h3);
      read_only(REG_ERROR);
    endtask
  endclass

  // Output stalls of every length class from the first, a middle and the last beat of a window
  class bhr_test_stall_phases extends bhr_test;
    virtual function void configure();
      max_cycles = 200000;
    endfunction

    virtual task body();
      int lengths[] = '{1, 6, 40, 300, 1500, 4500};
      int phases[] = '{0, 13, WIN_BEATS - 1};
      int reached = 0;
      wait_init_done();
      program_realistic_bank(1);
      foreach (lengths[length_index]) begin
        foreach (phases[phase_index]) begin
          int target = env.scoreboard.beats_out + 4 * WIN_BEATS + phases[phase_index];
          int phase = target % WIN_BEATS;
          env.sink.stall_after_beats = target;
          env.sink.stall_cycles = lengths[length_index];
          send(env.fixed_sector(12 * WIN_BEATS, ERASE_WINDOW_EDGE, APRI_RANDOM));
          wait_source_idle();
          wait_outputs();
          $display("[%0d] stall of %0d cycles planned at window beat %0d, seen %0d cycles at %0d",
                   env.cycle, lengths[length_index], phase, env.coverage.stall_length,
                   env.coverage.stall_phase);
          if (env.coverage.stall_length == lengths[length_index] &&
              env.coverage.stall_phase == phase) begin
            reached++;
          end
        end
      end
      require(reached == lengths.size() * phases.size(), "every planned stall length and phase");
    endtask
  endclass

  // Bank fields at the rails of the conversion, and sectors detected with them
  class bhr_test_bank_conversion_rails extends bhr_test;
    // Detector coefficients of a conversion that wraps where it should saturate
    function bhr_snapshot wrapped(bhr_snapshot snap);
      bhr_snapshot   other = snap.copy();
      bhr_bank_model model = env.scoreboard.model;
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        int copy = model.active_copy(pattern);
        int rounded[5];
        for (int field = FIELD_T1; field <= FIELD_M2; field++) begin
          longint value = sign_extend(model.fields[copy][pattern][field], 24);
          rounded[field] = int'((value + 2048) >>> 12);
        end
        other.coef[pattern].t1 = int'(sign_extend(rounded[FIELD_T1] & 'hFFF, 12));
        other.coef[pattern].t2 = int'(sign_extend(rounded[FIELD_T2] & 'hFFF, 12));
        other.coef[pattern].m0 = int'(sign_extend(rounded[FIELD_M0] & 'h7FF, 11));
        other.coef[pattern].m1 = int'(sign_extend(rounded[FIELD_M1] & 'h7FF, 11));
        other.coef[pattern].m2 = int'(sign_extend(rounded[FIELD_M2] & 'h7FF, 11));
      end
      return other;
    endfunction

    virtual task body();
      // Values on both sides of each saturation point, and the ends of each field
      int mean_rails[6] = '{'h7F_FFFF, 'h3F_F800, 'h3F_F7FF, 'hBF_F800, 'hBF_F7FF, 'h80_0000};
      int tap_rails[5] = '{'h7F_FFFF, 'h7F_F800, 'h7F_F7FF, 'h80_0000, 'h00_0000};
      int large_vars[4] = '{'hFF_FFFF, 'hC0_0000, 'h80_0000, 'h7F_FFFF};
      int small_vars[4] = '{'h00_0100, 'h00_00FF, 'h00_0001, 'h00_0000};
      int saturated[4] = '{0, 0, 0, 0};
      int sensitive = 0;
      wait_init_done();
      for (int round = 0; round < 3; round++) begin
        bhr_snapshot snap;
        bhr_snapshot wrapped_snap;

        // Write every field of every entry from the rail lists, then commit
        $display("[%0d] round %0d: bank at the conversion rails", env.cycle, round);
        for (int pattern = 0; pattern < NPAT; pattern++) begin
          for (int field = FIELD_T1; field <= FIELD_VAR; field++) begin
            int value;
            case (field)
              FIELD_T1, FIELD_T2: value = tap_rails[env.prng.range(0, 4)];
              FIELD_VAR: begin
                if (env.prng.chance(70)) value = large_vars[env.prng.range(0, 3)];
                else value = small_vars[env.prng.range(0, 3)];
              end
              default: value = mean_rails[env.prng.range(0, 5)];
            endcase
            reg_write(shadow_addr(pattern, field), 32'(value));
          end
        end
        reg_write(REG_CMD, 32'h2);
        set_controls(0, env.prng.range(16, 1024), env.prng.range(16, 255));
        read_bank();

        // Count the saturating coefficients of the active copy
        snap = env.scoreboard.model.snapshot();
        for (int pattern = 0; pattern < NPAT; pattern++) begin
          if (snap.coef[pattern].m0 == 1023 || snap.coef[pattern].m1 == 1023) saturated[0]++;
          if (snap.coef[pattern].m0 == -1024 || snap.coef[pattern].m2 == -1024) saturated[1]++;
          if (snap.coef[pattern].t1 == 2047 || snap.coef[pattern].t2 == 2047) saturated[2]++;
          if (snap.coef[pattern].rs == 27 || snap.coef[pattern].lterm == 0) saturated[3]++;
        end
        wrapped_snap = wrapped(snap);

        // Sectors whose LLRs would differ if the conversion wrapped
        for (int count = 0; count < 4; count++) begin
          int beats = WIN_BEATS * env.prng.range(2, 6) + env.prng.range(0, 5);
          noise_kind_e noise = (count % 2 == 0) ? NOISE_HIGH : NOISE_UNIFORM;
          bhr_sector sector = env.fixed_sector(beats, ERASE_NONE, APRI_RANDOM, GAP_NONE, noise);
          int y[$];
          int apri[$];
          bit erase[$];
          bhr_detect_result right;
          bhr_detect_result wrong;
          for (int k = 0; k < sector.bits(); k++) begin
            y.push_back(sector.sample_of(k));
            apri.push_back(sector.apri_of(k));
            erase.push_back(sector.erase_of(k));
          end
          right = bhr_detector::detect(snap, y, apri, erase);
          wrong = bhr_detector::detect(wrapped_snap, y, apri, erase);
          if (right.llr != wrong.llr) sensitive++;
          send(sector);
        end
        wait_source_idle();
        wait_outputs();
      end
      $display("saturating entries: mean high %0d, mean low %0d, tap high %0d, variance ends %0d",
               saturated[0], saturated[1], saturated[2], saturated[3]);
      $display("%0d of 12 sectors would give other LLRs with a wrapping conversion", sensitive);
      require(saturated[0] > 0 && saturated[1] > 0 && saturated[2] > 0 && saturated[3] > 0,
              "means and taps at both rails, variance at both ends");
      require(sensitive > 0, "a sector that tells saturation from wrap-around");
    endtask
  endclass

  // Adaptation and statistics tests
  `include "bhr_tb_adapt_tests.svh"
  `include "bhr_tb_cover_tests.svh"
  `include "bhr_tb_probe_tests.svh"
  `include "bhr_tb_regress_tests.svh"

  // Test names
  class bhr_test_factory;
    static function bhr_test create(string name);
      case (name)
        "smoke": begin
          bhr_test_smoke test = new();
          return test;
        end
        "sector_lengths": begin
          bhr_test_sector_lengths test = new();
          return test;
        end
        "stall_finding1": begin
          bhr_test_stall_finding1 test = new();
          return test;
        end
        "stall_random": begin
          bhr_test_stall_random test = new();
          return test;
        end
        "stall_out_of_order": begin
          bhr_test_stall_out_of_order test = new();
          return test;
        end
        "one_beat_between": begin
          bhr_test_one_beat_between test = new();
          return test;
        end
        "pause_after_one_beat": begin
          bhr_test_pause_after_one_beat test = new();
          return test;
        end
        "first_after_reset": begin
          bhr_test_first_after_reset test = new();
          return test;
        end
        "predecessor_independence": begin
          bhr_test_predecessor_independence test = new();
          return test;
        end
        "apriori_extremes": begin
          bhr_test_apriori_extremes test = new();
          return test;
        end
        "erasure_bursts": begin
          bhr_test_erasure_bursts test = new();
          return test;
        end
        "apb_during_sector": begin
          bhr_test_apb_during_sector test = new();
          return test;
        end
        "bank_commands": begin
          bhr_test_bank_commands test = new();
          return test;
        end
        "bank_field_after_discard": begin
          bhr_test_bank_field_after_discard test = new();
          return test;
        end
        "bank_readback_after_reset": begin
          bhr_test_bank_readback_after_reset test = new();
          return test;
        end
        "apb_errors": begin
          bhr_test_apb_errors test = new();
          return test;
        end
        "reset_mid_traffic": begin
          bhr_test_reset_mid_traffic test = new();
          return test;
        end
        "status_queue": begin
          bhr_test_status_queue test = new();
          return test;
        end
        "init_during_sector": begin
          bhr_test_init_during_sector test = new();
          return test;
        end
        "framing_errors": begin
          bhr_test_framing_errors test = new();
          return test;
        end
        "throughput": begin
          bhr_test_throughput test = new();
          return test;
        end
        "random": begin
          bhr_test_random test = new();
          return test;
        end
        "error_clear_meeting": begin
          bhr_test_error_clear_meeting test = new();
          return test;
        end
        "overlength_long": begin
          bhr_test_overlength_long test = new();
          return test;
        end
        "stall_phases": begin
          bhr_test_stall_phases test = new();
          return test;
        end
        "bank_conversion_rails": begin
          bhr_test_bank_conversion_rails test = new();
          return test;
        end
        default: begin
          bhr_test test = create_adapt_test(name);
          if (test == null) test = create_cover_test(name);
          if (test == null) test = create_probe_test(name);
          if (test == null) test = create_regress_test(name);
          return test;
        end
      endcase
    endfunction
  endclass

endpackage
