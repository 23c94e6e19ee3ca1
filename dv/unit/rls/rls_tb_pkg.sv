// Adaptation pipeline test

package rls_tb_pkg;

  import bhr_pkg::*;
  import unit_tb_pkg::unit_random;

  localparam int NoCycle = -1_000_000;
  localparam int Context = PAT_W - 1;
  localparam int MarginMax = (1 << MARGIN_W) - 1;
  localparam int ThresholdMax = (1 << APPMAG_W) - 1;
  localparam int Copies = 2;

  // Corners the stimulus must reach
  typedef enum int {
    CORNER_ISSUE,
    CORNER_SKIP_HOLD,
    CORNER_SKIP_BUSY,
    CORNER_SKIP_OWNER,
    CORNER_SHADOW_READ,
    CORNER_REJECT_CONTEXT,
    CORNER_REJECT_DISABLED,
    CORNER_REJECT_CONFIDENCE,
    CORNER_REJECT_BEHIND,
    CORNER_REJECT_AHEAD,
    CORNER_SECOND_CHOSEN,
    CORNER_SECOND_IGNORED,
    CORNER_MARGIN_ZERO_ISSUED,
    CORNER_MARGIN_MAX_OPEN_ISSUED,
    CORNER_EDGE_AHEAD,
    CORNER_EDGE_BEHIND,
    CORNER_MARGIN_MAX_EDGE,
    CORNER_THRESHOLD_EXACT_ISSUED,
    CORNER_K_LOW_ISSUED,
    CORNER_K_HIGH_ISSUED,
    CORNER_END_ADAPT_OFF,
    CORNER_HAZARD_RUN,
    CORNER_RESET_IN_FLIGHT,
    CORNER_FIRST_AFTER_RESET,
    CORNER_COUNT
  } rls_corner_e;

  // Why a bit is not a candidate, in the order the rules are tried
  typedef enum int {
    REASON_NONE,
    REASON_CONTEXT,
    REASON_DISABLED,
    REASON_CONFIDENCE,
    REASON_BEHIND,
    REASON_AHEAD
  } rls_reason_e;

  typedef enum int {
    OUTCOME_NONE,
    OUTCOME_ISSUE,
    OUTCOME_HOLD,
    OUTCOME_BUSY,
    OUTCOME_OWNER
  } rls_outcome_e;

  // Chosen candidate waiting for its issue check
  typedef struct {
    int cycle;
    logic [PAT_W-1:0] pattern;
    logic [TAG_W-1:0] tag;
    logic [2:0][SAMPLE_W-1:0] samples;
    bhr_rls_cfg_t cfg;
    bit training;
    int raw_k;
    bit margin_max_open;
    bit threshold_exact;
  } rls_check_t;

  typedef struct {
    int cycle;
    rls_outcome_e outcome;
    logic [PAT_W-1:0] pattern;
  } rls_event_t;

  typedef struct {
    int cycle;
    logic [PAT_W-1:0] pattern;
    logic [TAG_W-1:0] tag;
    logic [2:0][SAMPLE_W-1:0] samples;
    bhr_rls_cfg_t cfg;
    bhr_rls_state_t state;
  } rls_update_t;

  typedef struct {
    int cycle;
    logic [TAG_W-1:0] tag;
  } rls_end_t;

  // Stimulus settings of a profile
  typedef struct {
    int cycles;
    int burst_max;
    int gap_max;
    int hold_percent;
    int hold_max;
    int dirty_percent;
    int entry_change_percent;
    int run_percent;
    int training_percent;
    int length_min;
    int length_max;
    int reset_interval;
  } rls_profile_t;

  // One sector of output transfers, planned whole so that erasures ahead are known
  class rls_sector;
    int tag;
    bit training;
    int bits;
    bhr_rls_cfg_t cfg;
    bit value[];
    bit dec[];
    bit known[];
    int appmag[];
    bit erase[];
    int gap[];
    int sample[];
    int ext[];

    // Distance to the next erased bit, saturated
    function void find_gaps();
      int next = NoCycle;
      gap = new[bits];
      for (int k = bits - 1; k >= 0; k--) begin
        gap[k] = (next == NoCycle || next - k > DIST_SAT) ? DIST_SAT : next - k;
        if (erase[k]) next = k;
      end
    endfunction

    // The record of bit k
    function bhr_llr_t record(int k);
      bhr_llr_t value_out;
      value_out.ext = LLR_W'(ext[k]);
      value_out.dec = dec[k];
      value_out.appmag = APPMAG_W'(appmag[k]);
      value_out.y = SAMPLE_W'(sample[k]);
      value_out.erase = erase[k];
      value_out.known = known[k];
      value_out.gap = DIST_W'(gap[k]);
      return value_out;
    endfunction

    function bit data_bit(int k);
      return training ? known[k] : dec[k];
    endfunction
  endclass

  // Candidate and issue rules
  class rls_reference;

    static function bhr_rls_cfg_t clamp(bhr_rls_cfg_t value);
      bhr_rls_cfg_t result = value;
      if (value.forget_k < FORGET_K_MIN) result.forget_k = FORGET_K_W'(FORGET_K_MIN);
      if (value.forget_k > FORGET_K_MAX) result.forget_k = FORGET_K_W'(FORGET_K_MAX);
      return result;
    endfunction

    // Judge bit k of a sector against the candidate rules
    static function rls_reason_e judge(rls_sector sector, int k, bhr_rls_cfg_t cfg);
      int margin = int'(cfg.margin);
      if (k < Context) return REASON_CONTEXT;
      if (!(sector.training ? cfg.train_en : cfg.dd_en)) return REASON_DISABLED;
      if (!sector.training) begin
        for (int i = k - Context; i <= k; i++) begin
          if (sector.appmag[i] < int'(cfg.threshold)) return REASON_CONFIDENCE;
        end
      end
      for (int j = k - Context - margin; j <= k; j++) begin
        if (j >= 0 && sector.erase[j]) return REASON_BEHIND;
      end
      for (int j = k + 1; j <= k + margin && j < sector.bits; j++) begin
        if (sector.erase[j]) return REASON_AHEAD;
      end
      return REASON_NONE;
    endfunction

    static function logic [PAT_W-1:0] pattern_of(rls_sector sector, int k);
      logic [PAT_W-1:0] pattern;
      for (int i = 0; i < PAT_W; i++) pattern[i] = sector.data_bit(k - i);
      return pattern;
    endfunction

    // Erased bits in a span of the sector
    static function int erased_in(rls_sector sector, int low, int high);
      int count = 0;
      for (int j = low; j <= high; j++) begin
        if (j >= 0 && j < sector.bits && sector.erase[j]) count++;
      end
      return count;
    endfunction

    static function rls_outcome_e decide(bit hold, int since_issue, bit dirty, bhr_owner_t owner,
                                         logic [TAG_W-1:0] tag);
      if (hold) return OUTCOME_HOLD;
      if (since_issue >= 1 && since_issue <= ADAPT_WB_LAT) return OUTCOME_BUSY;
      if (dirty && (owner.fw || owner.tag != tag)) return OUTCOME_OWNER;
      return OUTCOME_ISSUE;
    endfunction
  endclass

  covergroup rls_issue_cg with function sample (
      rls_outcome_e outcome, bit training, int margin, int forget_k
  );
    outcome_cp: coverpoint outcome {
      bins issue = {OUTCOME_ISSUE};
      bins hold = {OUTCOME_HOLD};
      bins busy = {OUTCOME_BUSY};
      bins owner = {OUTCOME_OWNER};
    }
    training_cp: coverpoint training;
    margin_cp: coverpoint margin {
      bins zero = {0}; bins narrow = {[1 : 8]}; bins middle = {[9 : 62]}; bins max = {63};
    }
    forget_k_cp: coverpoint forget_k {bins low = {6}; bins middle = {[7 : 11]}; bins high = {12};}
    outcome_training_cross: cross outcome_cp, training_cp;
  endgroup

  // Driver, reference and checker of one test
  class rls_test;
    localparam int ReportLimit = 20;
    localparam int StopLimit = 1000;
    localparam int ProgressInterval = 5000;
    localparam int DrainCycles = ADAPT_FLIGHT + 8;

    virtual rls_if bus;
    string profile_name;
    int seed;
    rls_profile_t profile;
    unit_random rng;
    rls_issue_cg coverage;

    int cycle;
    int errors;
    int checks_done;
    int corner_hits[CORNER_COUNT];

    // Stimulus state
    rls_sector sector;
    int position;
    int burst_left;
    int gap_left;
    int hold_left;
    int reset_left;
    int next_reset;
    bit in_reset;
    bit released;
    bit first_cfg_moved;
    bhr_rls_cfg_t cfg_now;
    logic [NPAT-1:0] select_now;
    logic [NPAT-1:0] dirty_now;
    bhr_owner_t [NPAT-1:0] owner_now;
    bhr_rls_state_t memory[Copies*NPAT];

    // Values driven in the current cycle
    bit transfer_now;
    bit hold_now;
    bhr_cand_t cand_now;

    // Reference state
    bhr_rls_cfg_t sector_cfg;
    int last_issue[NPAT];
    int last_issue_any;
    rls_check_t checks[$];
    rls_event_t events[$];
    rls_update_t updates[$];
    rls_update_t writebacks[$];
    rls_end_t ends[$];

    // Expected outputs of the current cycle
    bit expect_read;
    logic [PAT_W:0] expect_addr;
    rls_check_t expect_issue;
    bit expect_inflight;

    // Observed in the last cycle
    bit seen_read;
    logic [PAT_W:0] seen_addr;
    bit seen_wb;
    int busy_run;

    function new(virtual rls_if bus_value, string name_value, int seed_value, int cycles);
      bus = bus_value;
      profile_name = name_value;
      seed = seed_value;
      rng = new(longint'(seed));
      coverage = new();
      profile = '{
          cycles: cycles,
          burst_max: 80,
          gap_max: 6,
          hold_percent: 3,
          hold_max: 12,
          dirty_percent: 30,
          entry_change_percent: 20,
          run_percent: 20,
          training_percent: 45,
          length_min: 12,
          length_max: 400,
          reset_interval: 0
      };
      case (profile_name)
        "random": ;
        "runs": begin
          profile.burst_max = 3000;
          profile.gap_max = 1;
          profile.hold_percent = 0;
          profile.dirty_percent = 5;
          profile.entry_change_percent = 5;
          profile.run_percent = 100;
          profile.length_min = 300;
          profile.length_max = 2000;
        end
        "reset":  profile.reset_interval = 1500;
        default: begin
          $display("unknown profile %s", profile_name);
          $display("TEST FAILED");
          $finish;
        end
      endcase
      cycle = 0;
      errors = 0;
      checks_done = 0;
      corner_hits = '{default: 0};
      position = 0;
      burst_left = 0;
      gap_left = 0;
      hold_left = 0;
      reset_left = 0;
      next_reset = (profile.reset_interval > 0) ? rng.range(200, profile.reset_interval) : NoCycle;
      in_reset = 0;
      released = 0;
      first_cfg_moved = 0;
      cfg_now = random_cfg();
      foreach (memory[address]) memory[address] = random_state();
      for (int pattern = 0; pattern < NPAT; pattern++) change_entry(pattern, 0);
      busy_run = 0;
      clear_reference();
    endfunction

    function void report(string text);
      errors++;
      if (errors <= ReportLimit) begin
        $display("MISMATCH %s seed %0d cycle %0d: %s", profile_name, seed, cycle, text);
      end
      if (errors == StopLimit) begin
        $display("stopped at cycle %0d after %0d mismatches", cycle, errors);
        $display("TEST FAILED");
        $finish;
      end
    endfunction

    // Random values
    function bhr_rls_state_t random_state();
      logic [4*64-1:0] bits;
      for (int word = 0; word < 4; word++) bits[word*64+:64] = rng.next();
      return bhr_rls_state_t'(bits[RLS_STATE_W-1:0]);
    endfunction

    function bhr_rls_cfg_t random_cfg();
      bhr_rls_cfg_t value;
      value.train_en = rng.chance(85);
      value.dd_en = rng.chance(85);
      value.forget_k =
          FORGET_K_W'(rng.chance(40) ? rng.pick('{0, 5, 6, 12, 13, 15}) : rng.range(0, 15));
      value.threshold =
          APPMAG_W'(rng.chance(30) ? rng.pick('{0, 1, 62, ThresholdMax}) : rng.range(0, 40));
      case (rng.range(
          0, 7
      ))
        0, 1: value.margin = '0;
        2, 3: value.margin = MARGIN_W'(MarginMax);
        4, 5: value.margin = MARGIN_W'(rng.range(1, 4));
        default: value.margin = MARGIN_W'(rng.range(0, MarginMax));
      endcase
      value.p_limit = RLS_P_W'(rng.next());
      value.var_floor = VAR_W'(rng.next());
      value.var_ceil = VAR_W'(rng.next());
      value.delta = RLS_P_W'(rng.next());
      return value;
    endfunction

    function bhr_llr_t random_llr();
      bhr_llr_t value;
      logic [63:0] bits = rng.next();
      value = bhr_llr_t'(bits[$bits(bhr_llr_t)-1:0]);
      return value;
    endfunction

    // Plan the next sector
    function rls_sector new_sector();
      rls_sector value = new();
      int low_percent;
      int mode;
      int period;
      logic [7:0] word;
      value.tag = rng.range(0, 15);
      value.training = rng.chance(profile.training_percent);
      if (profile_name != "runs" && rng.chance(10)) value.bits = 2 * rng.range(1, 5);
      else if (profile_name != "runs" && rng.chance(15)) value.bits = 2 * rng.range(200, 700);
      else value.bits = 2 * rng.range(profile.length_min / 2, profile.length_max / 2);
      value.cfg = random_cfg();
      value.value = new[value.bits];
      value.dec = new[value.bits];
      value.known = new[value.bits];
      value.appmag = new[value.bits];
      value.erase = new[value.bits];
      value.sample = new[value.bits];
      value.ext = new[value.bits];

      // Data bits: random, one pattern throughout, periodic, or constant runs
      mode = rng.chance(profile.run_percent) ? rng.range(1, 3) : 0;
      period = rng.range(1, 6);
      word = 8'(rng.next());
      for (int k = 0; k < value.bits; k++) begin
        case (mode)
          1: value.value[k] = word[0];
          2: value.value[k] = word[k%period];
          3: value.value[k] = (k % 40 == 0) ? rng.range(0, 1) : value.value[k-1];
          default: value.value[k] = rng.range(0, 1);
        endcase
      end
      if (profile_name == "runs") begin
        value.cfg.train_en = 1'b1;
        value.cfg.dd_en = 1'b1;
        value.cfg.threshold = APPMAG_W'(rng.range(0, 8));
      end

      // Decisions, known bits and APP magnitudes around the threshold
      low_percent = rng.pick('{0, 3, 10, 25});
      for (int k = 0; k < value.bits; k++) begin
        int threshold = int'(value.cfg.threshold);
        value.dec[k] = value.training ? (rng.chance(80) ? value.value[k] : rng.range(0, 1)) :
            value.value[k];
        value.known[k] = value.training ? value.value[k] : rng.range(0, 1);
        if (rng.chance(low_percent) && threshold > 0) begin
          value.appmag[k] = rng.chance(50) ? threshold - 1 : rng.range(0, threshold - 1);
        end else if (rng.chance(15)) begin
          value.appmag[k] = threshold;
        end else begin
          value.appmag[k] = rng.range(threshold, ThresholdMax);
        end
        value.sample[k] = rng.chance(10) ? rng.pick('{-128, 127}) : rng.range(-128, 127);
        value.ext[k] = rng.range(-31, 31);
        value.erase[k] = 1'b0;
      end

      // Erasures: none, sparse single bits, or a few bursts
      case (profile_name == "runs" ? rng.pick(
          '{0, 0, 0, 1}
      ) : rng.range(
          0, 4
      ))
        0, 1: ;
        2: begin
          int spacing = rng.pick('{8, 30, 80, 140});
          for (int k = 0; k < value.bits; k++) value.erase[k] = rng.range(0, spacing - 1) == 0;
        end
        default: begin
          repeat (rng.range(
              1, 3
          )) begin
            int start = rng.range(0, value.bits - 1);
            int length = rng.chance(30) ? 1 : rng.range(2, 24);
            for (int k = start; k < start + length && k < value.bits; k++) value.erase[k] = 1;
          end
        end
      endcase
      value.find_gaps();
      return value;
    endfunction

    // Entry state
    function void change_entry(int pattern, int tag);
      dirty_now[pattern] = rng.chance(profile.dirty_percent);
      select_now[pattern] = rng.range(0, 1);
      owner_now[pattern].fw = rng.chance(20);
      owner_now[pattern].tag = TAG_W'(rng.chance(60) ? tag : rng.range(0, 15));
    endfunction

    // Reference state after reset
    function void clear_reference();
      checks.delete();
      events.delete();
      updates.delete();
      writebacks.delete();
      ends.delete();
      foreach (last_issue[pattern]) last_issue[pattern] = NoCycle;
      last_issue_any = NoCycle;
      expect_read = 0;
      expect_inflight = 0;
      sector = null;
      position = 0;
    endfunction

    // Hold the inputs at legal values through reset
    function void idle_inputs();
      bus.cand_valid = 1'b0;
      bus.cand = '0;
      bus.cfg = cfg_now;
      bus.hold = 1'b0;
      bus.select = select_now;
      bus.dirty = dirty_now;
      bus.owner = owner_now;
      bus.src_state = random_state();
    endfunction

    // Drive the inputs of this cycle and predict its outputs
    task drive();
      bit reset_now = 0;
      bit first_now = 0;

      // Reset in the middle of traffic
      if (in_reset) begin
        reset_left--;
        if (reset_left == 0) begin
          in_reset = 0;
          released = 1;
          bus.rst_ni <= 1'b1;
          next_reset = cycle + rng.range(profile.reset_interval / 4, profile.reset_interval);
        end else begin
          reset_now = 1;
        end
      end else if (next_reset != NoCycle && cycle >= next_reset) begin
        if (last_issue_any != NoCycle && cycle - last_issue_any <= ADAPT_FLIGHT) begin
          corner_hits[CORNER_RESET_IN_FLIGHT]++;
        end
        in_reset   = 1;
        reset_now  = 1;
        reset_left = rng.range(1, 6);
        bus.rst_ni <= 1'b0;
        $display("cycle %0d: reset for %0d cycles", cycle, reset_left);
      end

      // Read data of the last cycle's read, then change the memory
      bus.src_state <= seen_read ? memory[seen_addr] : random_state();
      if (rng.chance(5)) memory[rng.range(0, Copies*NPAT-1)] = random_state();

      // Transfer
      transfer_now = 0;
      if (!reset_now) begin
        if (released) begin
          transfer_now = rng.chance(50);
          if (transfer_now) corner_hits[CORNER_FIRST_AFTER_RESET]++;
        end else if (burst_left > 0) begin
          transfer_now = 1;
          burst_left--;
        end else if (gap_left > 0) begin
          gap_left--;
        end else begin
          burst_left = rng.range(1, profile.burst_max);
          gap_left   = rng.range(0, profile.gap_max);
        end
      end
      released = 0;
      if (transfer_now) begin
        if (sector == null || position >= sector.bits) begin
          sector   = new_sector();
          position = 0;
        end
        first_now = position == 0;
        cand_now.tag = TAG_W'(sector.tag);
        cand_now.training = sector.training;
        cand_now.first = first_now;
        cand_now.last = position + 2 >= sector.bits;
        cand_now.bit0 = sector.record(position);
        cand_now.bit1 = sector.record(position + 1);
      end else begin
        cand_now.tag = TAG_W'(rng.range(0, 15));
        cand_now.training = rng.range(0, 1);
        cand_now.first = rng.range(0, 1);
        cand_now.last = rng.range(0, 1);
        cand_now.bit0 = random_llr();
        cand_now.bit1 = random_llr();
      end
      bus.cand_valid <= transfer_now;
      bus.cand <= cand_now;

      // Controls: the sector's own at its first transfer, others around it
      if (first_now) begin
        bus.cfg <= sector.cfg;
        first_cfg_moved = 1;
      end else begin
        if (first_cfg_moved || rng.chance(20)) cfg_now = random_cfg();
        first_cfg_moved = 0;
        bus.cfg <= cfg_now;
      end

      // Hold and entry state
      if (hold_left > 0) begin
        hold_left--;
        hold_now = 1;
      end else begin
        hold_now = rng.chance(profile.hold_percent);
        if (hold_now) hold_left = rng.range(0, profile.hold_max);
      end
      bus.hold <= hold_now;
      if (rng.chance(profile.entry_change_percent)) begin
        repeat (rng.range(1, 3)) begin
            change_entry(rng.range(0, NPAT - 1), sector == null ? 0 : sector.tag);
            end
      end
      bus.select <= select_now;
      bus.dirty  <= dirty_now;
      bus.owner  <= owner_now;

      if (reset_now) clear_reference();
      else predict(first_now);
    endtask

    // Reference of this cycle: issue check, then the transfer's candidates
    function void predict(bit first_now);
      expect_inflight = last_issue_any != NoCycle && cycle - last_issue_any >= 1 &&
          cycle - last_issue_any <= ADAPT_FLIGHT;
      expect_read = 0;
      if (checks.size() > 0 && checks[0].cycle == cycle) begin
        rls_check_t check = checks.pop_front();
        logic [PAT_W-1:0] pattern = check.pattern;
        int since = (last_issue[pattern] == NoCycle) ? NoCycle : cycle - last_issue[pattern];
        rls_outcome_e outcome = rls_reference::decide(
            hold_now, since, dirty_now[pattern], owner_now[pattern], check.tag
        );
        events.push_back('{cycle: cycle + 1, outcome: outcome, pattern: pattern});
        coverage.sample(outcome, check.training, int'(check.cfg.margin), int'(check.cfg.forget_k));
        checks_done++;
        case (outcome)
          OUTCOME_HOLD: corner_hits[CORNER_SKIP_HOLD]++;
          OUTCOME_BUSY: corner_hits[CORNER_SKIP_BUSY]++;
          OUTCOME_OWNER: corner_hits[CORNER_SKIP_OWNER]++;
          default: ;
        endcase
        if (outcome == OUTCOME_ISSUE) begin
          expect_read = 1;
          expect_addr = {select_now[pattern] ^ dirty_now[pattern], pattern};
          expect_issue = check;
          last_issue[pattern] = cycle;
          last_issue_any = cycle;
          updates.push_back('{cycle: cycle + 1, pattern: pattern, tag: check.tag,
                            samples: check.samples, cfg: check.cfg, state: memory[expect_addr]});
          writebacks.push_back('{cycle: cycle + ADAPT_WB_LAT, pattern: pattern, tag: check.tag,
                               samples: check.samples, cfg: check.cfg, state: memory[expect_addr]
                               });
          corner_hits[CORNER_ISSUE]++;
          if (dirty_now[pattern]) corner_hits[CORNER_SHADOW_READ]++;
          if (check.cfg.margin == '0) corner_hits[CORNER_MARGIN_ZERO_ISSUED]++;
          if (check.margin_max_open) corner_hits[CORNER_MARGIN_MAX_OPEN_ISSUED]++;
          if (check.threshold_exact) corner_hits[CORNER_THRESHOLD_EXACT_ISSUED]++;
          if (check.raw_k < FORGET_K_MIN) corner_hits[CORNER_K_LOW_ISSUED]++;
          if (check.raw_k > FORGET_K_MAX) corner_hits[CORNER_K_HIGH_ISSUED]++;
        end
      end

      if (!transfer_now) return;
      if (first_now) sector_cfg = rls_reference::clamp(sector.cfg);
      begin
        rls_reason_e reason[2];
        for (int index = 0; index < 2; index++) begin
          reason[index] = rls_reference::judge(sector, position + index, sector_cfg);
          count_reason(position + index, reason[index]);
        end
        if (reason[0] == REASON_NONE && reason[1] == REASON_NONE) begin
          corner_hits[CORNER_SECOND_IGNORED]++;
        end
        if (reason[0] != REASON_NONE && reason[1] == REASON_NONE) begin
          corner_hits[CORNER_SECOND_CHOSEN]++;
        end
        for (int index = 0; index < 2; index++) begin
          if (reason[index] == REASON_NONE) begin
            checks.push_back(candidate(position + index));
            break;
          end
        end
      end
      if (cand_now.last) begin
        ends.push_back('{cycle: cycle + SECTOR_END_LAT, tag: cand_now.tag});
        if (!(sector.training ? sector_cfg.train_en : sector_cfg.dd_en)) begin
          corner_hits[CORNER_END_ADAPT_OFF]++;
        end
      end
      position += 2;
    endfunction

    function rls_check_t candidate(int k);
      rls_check_t check;
      check.cycle = cycle + ADAPT_ISSUE_LAT;
      check.pattern = rls_reference::pattern_of(sector, k);
      check.tag = TAG_W'(sector.tag);
      for (int j = 0; j < 3; j++) check.samples[j] = SAMPLE_W'(sector.sample[k-j]);
      check.cfg = sector_cfg;
      check.training = sector.training;
      check.raw_k = int'(sector.cfg.forget_k);
      check.margin_max_open = int'(sector_cfg.margin) == MarginMax && sector.gap[k] == DIST_SAT;
      check.threshold_exact = 0;
      if (!sector.training) begin
        for (int i = k - Context; i <= k; i++) begin
          if (sector.appmag[i] == int'(sector_cfg.threshold)) check.threshold_exact = 1;
        end
      end
      return check;
    endfunction

    // Count the rule that decided a bit, and the margin edges
    function void count_reason(int k, rls_reason_e reason);
      int margin = int'(sector_cfg.margin);
      case (reason)
        REASON_CONTEXT: corner_hits[CORNER_REJECT_CONTEXT]++;
        REASON_DISABLED: corner_hits[CORNER_REJECT_DISABLED]++;
        REASON_CONFIDENCE: corner_hits[CORNER_REJECT_CONFIDENCE]++;
        REASON_BEHIND: begin
          corner_hits[CORNER_REJECT_BEHIND]++;
          if (margin > 0 && k - Context - margin >= 0 && sector.erase[k-Context-margin] &&
              rls_reference::erased_in(
                  sector, k - Context - margin, k
              ) == 1) begin
            corner_hits[CORNER_EDGE_BEHIND]++;
          end
        end
        REASON_AHEAD: begin
          corner_hits[CORNER_REJECT_AHEAD]++;
          if (margin > 0 && k + margin < sector.bits && sector.erase[k+margin] &&
              rls_reference::erased_in(
                  sector, k + 1, k + margin
              ) == 1) begin
            corner_hits[CORNER_EDGE_AHEAD]++;
            if (margin == MarginMax) corner_hits[CORNER_MARGIN_MAX_EDGE]++;
          end
        end
        default: ;
      endcase
    endfunction

    // Compare the outputs of the cycle that just ended
    function void check_outputs();
      rls_event_t   event_expected = '{cycle: cycle, outcome: OUTCOME_NONE, pattern: '0};
      rls_outcome_e outcome_seen;

      // Read port and issue
      if (bus.src_read !== expect_read) begin
        report($sformatf("src_read_o %0d, expected %0d", bus.src_read, expect_read));
      end else if (expect_read && bus.src_addr !== expect_addr) begin
        report($sformatf("src_addr_o 0x%0h, expected 0x%0h", bus.src_addr, expect_addr));
      end
      if (bus.issue_valid !== expect_read) begin
        report($sformatf("issue_valid %0d, expected %0d", bus.issue_valid, expect_read));
      end else if (expect_read) begin
        if (bus.issue_pattern !== expect_issue.pattern || bus.issue_tag !== expect_issue.tag ||
            bus.issue_samples !== expect_issue.samples ||
            bus.issue_forget_k !== expect_issue.cfg.forget_k) begin
          report($sformatf(
                 "issue pattern %0d tag %0d samples %h K %0d, expected %0d, %0d, %h, %0d",
                 bus.issue_pattern,
                 bus.issue_tag,
                 bus.issue_samples,
                 bus.issue_forget_k,
                 expect_issue.pattern,
                 expect_issue.tag,
                 expect_issue.samples,
                 expect_issue.cfg.forget_k
                 ));
        end
      end

      // Issue check events
      if (events.size() > 0 && events[0].cycle == cycle) event_expected = events.pop_front();
      case ({
        bus.ev.update, bus.ev.skip_hold, bus.ev.skip_busy, bus.ev.skip_owner
      })
        4'b1000: outcome_seen = OUTCOME_ISSUE;
        4'b0100: outcome_seen = OUTCOME_HOLD;
        4'b0010: outcome_seen = OUTCOME_BUSY;
        4'b0001: outcome_seen = OUTCOME_OWNER;
        4'b0000: outcome_seen = OUTCOME_NONE;
        default: outcome_seen = OUTCOME_NONE;
      endcase
      if ($isunknown(
              bus.ev
          ) || $countones(
              {bus.ev.update, bus.ev.skip_hold, bus.ev.skip_busy, bus.ev.skip_owner}
          ) > 1) begin
        report($sformatf("ev_o %b is not one outcome", bus.ev));
      end else if (outcome_seen != event_expected.outcome) begin
        report($sformatf(
               "event %s, expected %s for pattern %0d",
               outcome_seen.name(),
               event_expected.outcome.name(),
               event_expected.pattern
               ));
      end else if (outcome_seen != OUTCOME_NONE && bus.ev.pattern !== event_expected.pattern) begin
        report($sformatf("event pattern %0d, expected %0d", bus.ev.pattern, event_expected.pattern
               ));
      end
      if (bus.ev.diverge === 1'b1 && !seen_wb) report("divergence event without a write-back");
      busy_run = (outcome_seen == OUTCOME_BUSY) ? busy_run + 1 : 0;
      if (busy_run == ADAPT_WB_LAT) corner_hits[CORNER_HAZARD_RUN]++;

      check_update();
      check_writeback();

      // Flight and sector ends
      if (bus.inflight !== expect_inflight) begin
        report($sformatf("inflight_o %0d, expected %0d", bus.inflight, expect_inflight));
      end
      if (ends.size() > 0 && ends[0].cycle == cycle) begin
        rls_end_t end_expected = ends.pop_front();
        if (bus.end_valid !== 1'b1 || bus.end_tag !== end_expected.tag) begin
          report($sformatf(
                 "end %0d tag %0d, expected tag %0d", bus.end_valid, bus.end_tag, end_expected.tag
                 ));
        end
      end else if (bus.end_valid !== 1'b0) begin
        report($sformatf("end_valid_o %0d with no sector end", bus.end_valid));
      end

      seen_read = bus.src_read === 1'b1;
      seen_addr = bus.src_addr;
      seen_wb   = bus.wb_valid === 1'b1;
    endfunction

    // Inputs of the arithmetic, one cycle after the issue
    function void check_update();
      if (updates.size() > 0 && updates[0].cycle == cycle) begin
        rls_update_t update = updates.pop_front();
        if (bus.math_valid !== 1'b1) begin
          report("no update entered the arithmetic");
        end else if (bus.math_state !== update.state || bus.math_samples !== update.samples ||
                     bus.math_forget_k !== update.cfg.forget_k ||
                     bus.math_side !== {update.pattern, update.tag} ||
                     bus.math_cfg.p_limit !== update.cfg.p_limit ||
                     bus.math_cfg.var_floor !== update.cfg.var_floor ||
                     bus.math_cfg.var_ceil !== update.cfg.var_ceil ||
                     bus.math_cfg.delta !== update.cfg.delta) begin
          report($sformatf(
                 "update of pattern %0d tag %0d entered the arithmetic with %s",
                 update.pattern,
                 update.tag,
                 update_text(
                     update
                 )
                 ));
        end
      end else if (bus.math_valid !== 1'b0) begin
        report($sformatf("math valid_i %0d with no issue", bus.math_valid));
      end
    endfunction

    function string update_text(rls_update_t update);
      string text = "";
      if (bus.math_state !== update.state) text = {text, " a different source entry"};
      if (bus.math_samples !== update.samples) begin
        text = {text, $sformatf(" samples %h (expected %h)", bus.math_samples, update.samples)};
      end
      if (bus.math_forget_k !== update.cfg.forget_k) begin
        text = {text, $sformatf(" K %0d (expected %0d)", bus.math_forget_k, update.cfg.forget_k)};
      end
      if (bus.math_side !== {update.pattern, update.tag}) text = {text, " another side"};
      if (bus.math_cfg.p_limit !== update.cfg.p_limit ||
          bus.math_cfg.var_floor !== update.cfg.var_floor ||
          bus.math_cfg.var_ceil !== update.cfg.var_ceil ||
          bus.math_cfg.delta !== update.cfg.delta) begin
        text = {text, " other sector controls"};
      end
      return text;
    endfunction

    function void check_writeback();
      if (writebacks.size() > 0 && writebacks[0].cycle == cycle) begin
        rls_update_t update = writebacks.pop_front();
        if (bus.wb_valid !== 1'b1 || bus.wb_pattern !== update.pattern ||
            bus.wb_tag !== update.tag) begin
          report($sformatf(
                 "write-back %0d pattern %0d tag %0d, expected pattern %0d tag %0d",
                 bus.wb_valid,
                 bus.wb_pattern,
                 bus.wb_tag,
                 update.pattern,
                 update.tag
                 ));
        end
      end else if (bus.wb_valid !== 1'b0) begin
        report($sformatf("wb_valid_o %0d with no update due", bus.wb_valid));
      end
    endfunction

    // Run the profile
    task run();
      $display("profile %s, seed %0d, %0d cycles", profile_name, seed, profile.cycles);
      @(posedge bus.clk_i);
      drive();
      while (cycle < profile.cycles + DrainCycles) begin
        @(posedge bus.clk_i);
        check_outputs();
        cycle++;
        if (cycle == profile.cycles) begin
          burst_left = 0;
          gap_left   = DrainCycles + 10;
          next_reset = NoCycle;
        end
        drive();
        if (cycle % ProgressInterval == 0) begin
          $display("cycle %0d: %0d issue checks, %0d updates, %0d mismatches", cycle, checks_done,
                   corner_hits[CORNER_ISSUE], errors);
        end
      end
      finish();
    endtask

    // Closing checks
    function void finish();
      rls_corner_e required[$];
      if (in_reset) report("the run ended in reset");
      if (checks.size() + events.size() + updates.size() + writebacks.size() +
          ends.size() > 0) begin
        report("expected outputs never came");
      end
      case (profile_name)
        "runs":
        required = '{CORNER_ISSUE, CORNER_SKIP_BUSY, CORNER_HAZARD_RUN, CORNER_SECOND_IGNORED};
        "reset":
        required = '{
            CORNER_ISSUE,
            CORNER_SKIP_BUSY,
            CORNER_SKIP_HOLD,
            CORNER_RESET_IN_FLIGHT,
            CORNER_FIRST_AFTER_RESET
        };
        default: begin
          for (int corner = 0; corner < CORNER_COUNT; corner++) begin
            if (corner != CORNER_HAZARD_RUN && corner != CORNER_RESET_IN_FLIGHT &&
                corner != CORNER_FIRST_AFTER_RESET) begin
              required.push_back(rls_corner_e'(corner));
            end
          end
        end
      endcase
      $display("corners reached:");
      for (int corner = 0; corner < CORNER_COUNT; corner++) begin
        rls_corner_e name = rls_corner_e'(corner);
        $display("  %s %0d", name.name(), corner_hits[corner]);
      end
      foreach (required[index]) begin
        if (corner_hits[required[index]] == 0) begin
          report($sformatf("corner %s was never reached", required[index].name()));
        end
      end
      if (checks_done == 0) report("no issue check was made");
      $display("%0d issue checks, %0d updates, %0d mismatches", checks_done,
               corner_hits[CORNER_ISSUE], errors);
    endfunction
  endclass

endpackage
