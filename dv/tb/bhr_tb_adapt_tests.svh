// Adaptation and statistics tests

// Output transfers, kept for checks that need their cycles
class bhr_transfer_log extends bhr_beat_check;
  bhr_env env;
  int transfers;
  bhr_sector_record by_plan[int];
  bhr_sector_record last_record;

  function new(bhr_env env);
    this.env = env;
  endfunction

  virtual function void output_beat(bhr_sector_record record, int beat);
    transfers++;
    if (record.plan != null) by_plan[record.plan.id] = record;
    last_record = record;
  endfunction

  virtual function void report();
    $display("adaptation tests: %0d output transfers logged", transfers);
  endfunction

  function int beats_out(bhr_sector plan);
    if (!by_plan.exists(plan.id)) return 0;
    return by_plan[plan.id].beats_out;
  endfunction
endclass

// Statistics read at one point
class bhr_adapt_counts;
  longint unsigned update[NPAT];
  longint unsigned skip[NPAT];
  longint unsigned owner_skip;
  longint unsigned hold_skip;
  longint unsigned diverge;
  longint unsigned discard;
  longint unsigned dropped;
  longint unsigned fw_took;
  longint unsigned erased;
  longint unsigned clipped;
  longint unsigned sectors;

  function longint update_sum();
    longint sum = 0;
    foreach (update[pattern]) sum += update[pattern];
    return sum;
  endfunction

  function longint skip_sum();
    longint sum = 0;
    foreach (skip[pattern]) sum += skip[pattern];
    return sum;
  endfunction

  // Every chosen candidate lands in exactly one of these counters
  function longint fates();
    return update_sum() + skip_sum() + owner_skip + hold_skip;
  endfunction

  function bhr_adapt_counts minus(bhr_adapt_counts earlier);
    bhr_adapt_counts delta = new();
    foreach (update[pattern]) begin
      delta.update[pattern] = update[pattern] - earlier.update[pattern];
      delta.skip[pattern]   = skip[pattern] - earlier.skip[pattern];
    end
    delta.owner_skip = owner_skip - earlier.owner_skip;
    delta.hold_skip = hold_skip - earlier.hold_skip;
    delta.diverge = diverge - earlier.diverge;
    delta.discard = discard - earlier.discard;
    delta.dropped = dropped - earlier.dropped;
    delta.fw_took = fw_took - earlier.fw_took;
    delta.erased = erased - earlier.erased;
    delta.clipped = clipped - earlier.clipped;
    delta.sectors = sectors - earlier.sectors;
    return delta;
  endfunction

  function string describe();
    return $sformatf(
        "updates %0d, skips %0d, owner skips %0d, hold skips %0d, divergences %0d, discards %0d, dropped %0d",
        update_sum(),
        skip_sum(),
        owner_skip,
        hold_skip,
        diverge,
        discard,
        dropped
    );
  endfunction
endclass

// Both windows and the entry states of the whole bank
class bhr_bank_image;
  logic [31:0] fields[NPAT] [NUM_FIELDS];
  logic [31:0] states[NPAT];

  function bit same_entry(int pattern, bhr_bank_image other);
    for (int field = 0; field < NUM_FIELDS; field++) begin
      if (fields[pattern][field] !== other.fields[pattern][field]) return 0;
    end
    return 1;
  endfunction

  function bit dirty(int pattern);
    return states[pattern][0];
  endfunction

  function bit select_bit(int pattern);
    return states[pattern][1];
  endfunction

  function bit owned_by(int pattern, int tag);
    return states[pattern][0] && !states[pattern][2] && int'(states[pattern][6:3]) == tag;
  endfunction

  function int owned_count(int tag);
    int count = 0;
    for (int pattern = 0; pattern < NPAT; pattern++) count += owned_by(pattern, tag);
    return count;
  endfunction

  function int dirty_count();
    int count = 0;
    for (int pattern = 0; pattern < NPAT; pattern++) count += dirty(pattern);
    return count;
  endfunction
endclass

// Shared steps of the adaptation tests
class bhr_adapt_test extends bhr_test;
  // Cycles from the last output transfer until every status, count and quality figure settles
  localparam int SettleCycles = 120;

  // Data kinds of the sector builder
  localparam int DataRandom = 0;
  localparam int DataZeros = 1;
  localparam int DataOnes = 2;
  localparam int DataNoDoubleOne = 3;
  localparam int DataNoDoubleZero = 4;

  bhr_transfer_log transfers;

  function void check(bit condition, string what);
    if (condition) return;

    // Print every failed check, also past the scoreboard's report limit
    env.scoreboard.errors++;
    $display("MISMATCH [%s seed %0d cycle %0d] check failed: %s", name, seed, env.cycle, what);
  endfunction

  function void attach_log();
    transfers = new(env);
    env.scoreboard.beat_checks.push_back(transfers);
  endfunction

  static function logic [31:0] adapt_ctrl(bit train, bit dd, int forget = 8, int threshold = 8,
                                          int margin = 4);
    logic [31:0] value = '0;
    value[0] = train;
    value[1] = dd;
    value[7:4] = 4'(forget);
    value[13:8] = 6'(threshold);
    value[21:16] = 6'(margin);
    return value;
  endfunction

  task read_counts(output bhr_adapt_counts counts);
    logic [31:0] value;
    counts = new();
    for (int pattern = 0; pattern < NPAT; pattern++) begin
      reg_read(UPDATE_COUNT_BASE + 4 * pattern, value);
      counts.update[pattern] = value;
      reg_read(SKIP_COUNT_BASE + 4 * pattern, value);
      counts.skip[pattern] = value;
    end
    reg_read(REG_OWNER_SKIP_COUNT, value);
    counts.owner_skip = value;
    reg_read(REG_HOLD_SKIP_COUNT, value);
    counts.hold_skip = value;
    reg_read(REG_DIVERGE_COUNT, value);
    counts.diverge = value;
    reg_read(REG_DISCARD_COUNT, value);
    counts.discard = value;
    reg_read(REG_DROPPED_COUNT, value);
    counts.dropped = value;
    reg_read(REG_FW_TOOK_COUNT, value);
    counts.fw_took = value;
    reg_read(REG_ERASED_COUNT, value);
    counts.erased = value;
    reg_read(REG_CLIP_COUNT, value);
    counts.clipped = value;
    reg_read(REG_SECTOR_COUNT, value);
    counts.sectors = value;
  endtask

  task read_update_sum(output longint sum);
    logic [31:0] value;
    sum = 0;
    for (int pattern = 0; pattern < NPAT; pattern++) begin
      reg_read(UPDATE_COUNT_BASE + 4 * pattern, value);
      sum += value;
    end
  endtask

  task read_states(bhr_bank_image image);
    for (int pattern = 0; pattern < NPAT; pattern++) begin
      reg_read(ENTRY_STATE_BASE + 4 * pattern, image.states[pattern]);
    end
  endtask

  // Read one window of the whole bank, with the entry states first
  task read_image(bit active, output bhr_bank_image image);
    image = new();
    read_states(image);
    for (int pattern = 0; pattern < NPAT; pattern++) begin
      for (int field = 0; field < NUM_FIELDS; field++) begin
        reg_read(active ? active_addr(pattern, field) : shadow_addr(pattern, field),
                 image.fields[pattern][field]);
      end
    end
  endtask

  // Wait until the block is idle and every lagged figure has settled
  task wait_quiet();
    super.wait_quiet();
    env.wait_cycles(SettleCycles);
  endtask

  task wait_transfers(bhr_sector plan, int count);
    while (transfers.beats_out(plan) < count) @(negedge vif.clk_i);
  endtask

  // Step to the monitor's sample point of a given cycle
  task wait_until_cycle(longint cycle);
    while (env.cycle < cycle) begin
      @(negedge vif.clk_i);
      #(SAMPLE_DELAY + 1);
    end
  endtask

  task wait_first_beat(bhr_sector plan);
    forever begin
      bhr_sector_record open = env.scoreboard.open_record;
      if (open != null && open.plan == plan) break;
      if (transfers.beats_out(plan) > 0 || env.scoreboard.observed_log.exists(plan.id)) break;
      @(negedge vif.clk_i);
    end
  endtask

  // Sector builder: samples from the programmed target plus noise, known bits equal to the data
  function void draw_bits(int count, int kind, output bit data[$]);
    data = {};
    for (int k = 0; k < count; k++) begin
      bit value;
      case (kind)
        DataZeros: value = 0;
        DataOnes: value = 1;
        DataNoDoubleOne: value = (k > 0 && data[k-1]) ? 1'b0 : 1'(env.prng.range(0, 1));
        DataNoDoubleZero: value = (k > 0 && !data[k-1]) ? 1'b1 : 1'(env.prng.range(0, 1));
        default: value = 1'(env.prng.range(0, 1));
      endcase
      data.push_back(value);
    end
  endfunction

  function bhr_sector data_sector(bit data[$], int tag, bit training, int sigma = 8);
    bhr_sector sector = new();
    bhr_int3_t target = env.current_target();
    sector.id = env.next_sector_id++;
    sector.length_kind = LEN_FIXED;
    sector.beats = data.size() / 2;
    sector.tag = 4'(tag);
    sector.training = training;
    for (int beat = 0; beat < sector.beats; beat++) begin
      logic [S_TDATA_W-1:0] word = 32'(env.prng.next()) & 32'hC0C0_FFFF;
      logic [S_TUSER_W-1:0] user = '0;
      for (int lane = 0; lane < 2; lane++) begin
        int k = 2 * beat + lane;
        int level = 0;
        for (int tap = 0; tap < 3; tap++) begin
          if (k - tap >= 0) level += target[tap] * (data[k-tap] ? 1 : -1);
        end
        level += env.prng.noise(sigma);
        word[8*lane+:8] = 8'(clamp(level, -127, 126));
        user[2+lane] = data[k];
      end
      user[4]   = training;
      user[8:5] = 4'(tag);
      sector.tdata.push_back(word);
      sector.tuser.push_back(user);
      sector.gap_before.push_back(0);
    end
    return sector;
  endfunction

  function bhr_sector kind_sector(int beats, int kind, int tag, bit training, int sigma = 8);
    bit data[$];
    draw_bits(2 * beats, kind, data);
    return data_sector(data, tag, training, sigma);
  endfunction

  static function void set_sample(bhr_sector sector, int k, int value);
    sector.tdata[k/2][8*(k%2)+:8] = 8'(value);
  endfunction

  // Same beats under a new id
  function bhr_sector copy_sector(bhr_sector sector);
    bhr_sector other = sector.clone();
    other.id = env.next_sector_id++;
    return other;
  endfunction

  // Pattern of candidate bit k from the known bits of a plan
  static function int known_pattern(bhr_sector plan, int k);
    int pattern = 0;
    for (int age = 0; age < 5; age++) pattern[age] = plan.tuser[(k-age)/2][2+(k-age)%2];
    return pattern;
  endfunction

  static function bit has_run(int pattern, bit value);
    for (int position = 0; position < 4; position++) begin
      if (pattern[position] == value && pattern[position+1] == value) return 1;
    end
    return 0;
  endfunction

  // Image that a write leaves in a field: strobes on the 32-bit image, then the field's width
  static function logic [31:0] written_image(int field, logic [31:0] old_image, logic [31:0] wdata,
                                             logic [3:0] strb);
    logic [31:0] image = bhr_bank_model::apply_strobe(old_image, wdata, strb);
    return bhr_bank_model::field_image(longint'(image), field);
  endfunction

  // Initial value of a field from the specification's initialization formulas
  static function logic [31:0] initial_field(int pattern, int field, logic [31:0] target,
                                             logic [31:0] init_var, logic [31:0] init_delta);
    longint level = 0;
    case (field)
      FIELD_T1, FIELD_T2, FIELD_P12: return '0;
      FIELD_VAR: return {8'h00, init_var[23:0]};
      FIELD_P11, FIELD_P22: return init_delta;
      default: begin
        int first = field - FIELD_M0;
        for (int tap = 0; tap < 3; tap++) begin
          level += longint'($signed(target[8*tap+:8])) * (pattern[first+tap] ? 1 : -1);
        end
        return 32'(level * 16384);
      end
    endcase
  endfunction

  // Committed bank after a status: entries the tag owned take their shadow value on a pass
  function void check_after_status(string what, bhr_bank_image prior, bhr_bank_image shadow,
                                   bhr_bank_image after, int tag, bit pass);
    int changed = 0;
    for (int pattern = 0; pattern < NPAT; pattern++) begin
      bit owned = shadow.owned_by(pattern, tag);
      bhr_bank_image expected = (owned && pass) ? shadow : prior;
      if (!after.same_entry(pattern, expected)) begin
        check(0, $sformatf(
              "%s: active entry %0d differs from the %s",
              what,
              pattern,
              (owned && pass) ? "shadow read before the status" : "active copy before the status"
              ));
      end
      if (owned && pass && !prior.same_entry(pattern, shadow)) changed++;
    end
    $display("[%0d] %s: %0d entries of tag %0d %s, %0d of them changed", env.cycle, what,
             shadow.owned_count(tag), tag, pass ? "committed" : "discarded", changed);
  endfunction

  // Chosen candidates of one sector, from the specification's eligibility rules
  static function int chosen_candidates(bhr_sector_record record, logic [31:0] ctrl);
    int count = 0;
    int margin = int'(ctrl[21:16]);
    int threshold = int'(ctrl[13:8]);
    int bits = record.y.size();
    int erased_before[$];
    bit erased[$];
    if (record.training ? !ctrl[0] : !ctrl[1]) return 0;
    bhr_detector::erased_bits(record.snap, record.y, record.erase, erased);
    erased_before.push_back(0);
    foreach (erased[k]) erased_before.push_back(erased_before[k] + erased[k]);
    for (int beat = 0; beat < bits / 2; beat++) begin
      for (int lane = 0; lane < 2; lane++) begin
        int k = 2 * beat + lane;
        int low = k - 4 - margin;
        int high = k + margin;
        bit eligible = (k >= 4);
        if (low < 0) low = 0;
        if (high > bits - 1) high = bits - 1;
        if (eligible && erased_before[high+1] - erased_before[low] != 0) eligible = 0;
        if (eligible && !record.training) begin
          for (int age = 0; age < 5; age++) begin
            if (record.expected.app_magnitude[k-age] < threshold) eligible = 0;
          end
        end
        if (eligible) begin
          count++;
          break;
        end
      end
    end
    return count;
  endfunction
endclass

// Training sectors with adaptation on, then a pass and a fail
class bhr_test_adapt_training_basic extends bhr_adapt_test;
  virtual function void configure();
    max_cycles = 200000;
  endfunction

  virtual task body();
    bhr_bank_image   start;
    bhr_bank_image   shadow;
    bhr_bank_image   after;
    bhr_bank_image   view;
    bhr_adapt_counts prior;
    bhr_adapt_counts now;
    attach_log();
    wait_init_done();
    read_image(1, start);
    enable_adaptation(1, 0);
    read_counts(prior);

    // Adapt on a training sector and commit it
    $display("[%0d] training sector of tag 1, then a pass", env.cycle);
    send(kind_sector(1500, DataRandom, 1, 1));
    wait_quiet();
    read_counts(now);
    $display("[%0d] %s", env.cycle, now.minus(prior).describe());
    check(now.minus(prior).update_sum() > 0, "updates issued in a training sector");
    read_image(0, shadow);
    check(shadow.owned_count(1) > 0, "entries owned by tag 1 after its sector");
    env.status.push(1, 1, 0);
    wait_quiet();
    read_image(1, after);
    check_after_status("pass of tag 1", start, shadow, after, 1, 1);
    check(after.dirty_count() == 0, "no dirty entry after the pass");
    for (int pattern = 0; pattern < NPAT; pattern++) begin
      if (shadow.owned_by(pattern, 1)) begin
        check(after.select_bit(pattern) != start.select_bit(pattern), $sformatf(
              "select of entry %0d flipped by the pass", pattern));
        check(int'(after.states[pattern][6:3]) == 1 && !after.states[pattern][2], $sformatf(
              "owner of entry %0d kept after the pass", pattern));
      end
    end

    // Adapt again and fail: the committed bank must not move
    $display("[%0d] training sector of tag 2, then a fail", env.cycle);
    start = after;
    send(kind_sector(1200, DataRandom, 2, 1));
    wait_quiet();
    read_image(0, shadow);
    check(shadow.owned_count(2) > 0, "entries owned by tag 2 after its sector");
    env.status.push(2, 0, 0);
    wait_quiet();
    read_image(1, after);
    check_after_status("fail of tag 2", start, shadow, after, 2, 0);
    read_image(0, view);
    for (int pattern = 0; pattern < NPAT; pattern++) begin
      check(after.select_bit(pattern) == start.select_bit(pattern), $sformatf(
            "select of entry %0d kept by the fail", pattern));
      check(view.same_entry(pattern, after), $sformatf(
            "shadow window of clean entry %0d shows the active copy", pattern));
    end

    // Each enable covers only its own kind of sector
    $display("[%0d] sectors whose kind is not enabled", env.cycle);
    read_counts(prior);
    send(kind_sector(600, DataRandom, 3, 0, 2));
    wait_quiet();
    enable_adaptation(0, 1);
    send(kind_sector(600, DataRandom, 3, 1));
    wait_quiet();
    read_counts(now);
    check(now.minus(prior).fates() == 0, "no candidate chosen while its kind is not enabled");
    read_bank();
  endtask
endclass

// One pattern on every transfer, so that the hazard filter trips on every cycle
class bhr_test_hazard_single_pattern extends bhr_adapt_test;
  virtual function void configure();
    max_cycles = 200000;
  endfunction

  virtual task body();
    int kinds[2] = '{DataZeros, DataOnes};
    int patterns[2] = '{0, NPAT - 1};
    int ready[2] = '{100, 45};
    attach_log();
    wait_init_done();
    enable_adaptation(1, 0);
    foreach (kinds[index]) begin
      foreach (ready[round]) begin
        int pattern = patterns[index];
        int tag = 4 + 2 * index + round;
        bhr_sector sector = kind_sector(900 + 37 * round, kinds[index], tag, 1);
        bhr_sector_record record;
        bhr_adapt_counts prior;
        bhr_adapt_counts after;
        bhr_adapt_counts delta;
        bhr_bank_image shadow;
        longint last_issue = -1000;
        int issued = 0;
        int skipped = 0;

        $display("[%0d] pattern %0d on every candidate, output ready %0d%%", env.cycle, pattern,
                 ready[round]);
        read_counts(prior);
        env.sink.ready_percent = ready[round];
        send(sector);
        wait_quiet();
        env.sink.ready_percent = 100;
        read_counts(after);
        delta  = after.minus(prior);

        // Replay the issue rule over the observed transfers (bits 4 and up are candidates)
        record = transfers.by_plan[sector.id];
        for (int beat = 2; beat < record.out_cycle.size(); beat++) begin
          longint check_cycle = record.out_cycle[beat] + 2;
          if (check_cycle - last_issue <= 32) begin
            skipped++;
          end else begin
            issued++;
            last_issue = check_cycle;
          end
        end
        $display("[%0d] expected %0d updates and %0d skips, seen %0d and %0d", env.cycle, issued,
                 skipped, delta.update[pattern], delta.skip[pattern]);
        check(delta.update[pattern] == issued, $sformatf(
              "UPDATE_COUNT[%0d] rose by %0d, expected %0d", pattern, delta.update[pattern], issued
              ));
        check(delta.skip[pattern] == skipped, $sformatf(
              "SKIP_COUNT[%0d] rose by %0d, expected %0d", pattern, delta.skip[pattern], skipped));
        check(delta.fates() == issued + skipped, "no other pattern and no other skip counted");
        check(skipped > issued && (round > 0 || skipped >= 25 * issued),
              "the hazard filter tripped on most transfers");

        // Only that entry has changed, and it belongs to the sector
        read_image(0, shadow);
        for (int other = 0; other < NPAT; other++) begin
          check(shadow.owned_by(other, tag) == (other == pattern), $sformatf(
                "entry %0d %s owned by tag %0d", other, other == pattern ? "is" : "is not", tag));
        end
        env.status.push(tag, round == 0, 0);
        wait_quiet();
      end
    end
    read_bank();
  endtask
endclass

// A fail for one sector after the next sector, of another tag, has begun adapting
class bhr_test_fail_after_next_started extends bhr_adapt_test;
  virtual function void configure();
    max_cycles = 200000;
  endfunction

  virtual task body();
    attach_log();
    wait_init_done();
    enable_adaptation(1, 0);
    for (int round = 0; round < 2; round++) begin
      bhr_bank_image start;
      bhr_bank_image shadow;
      bhr_bank_image after;
      bhr_adapt_counts prior;
      logic [31:0] owner_skips;
      int late_patterns = 0;

      // The first sector never holds two ones in a row, so it owns 13 patterns
      bhr_sector first = kind_sector(1200, DataNoDoubleOne, 1, 1);
      bhr_sector second = kind_sector(1600, DataRandom, 2, 1);
      read_image(1, start);
      read_counts(prior);
      env.sink.ready_percent = (round == 0) ? 100 : 60;
      send(first);
      send(second);
      wait_transfers(second, 300 + 300 * round);
      reg_read(REG_OWNER_SKIP_COUNT, owner_skips);
      check(owner_skips > prior.owner_skip,
            "candidates of the second sector skipped on entries of the first");
      $display("[%0d] fail of tag 1 after %0d transfers of the second sector", env.cycle,
               transfers.beats_out(second));
      env.status.push(1, 0, 0);
      wait_quiet();
      env.sink.ready_percent = 100;

      // The second sector took over entries of the first sector's patterns after the fail
      read_image(0, shadow);
      check(shadow.owned_count(1) == 0, "no entry of tag 1 left dirty by the fail");
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        if (!has_run(pattern, 1) && shadow.owned_by(pattern, 2)) late_patterns++;
      end
      $display("[%0d] tag 2 owns %0d entries, %0d of them from the first sector's set", env.cycle,
               shadow.owned_count(2), late_patterns);
      check(late_patterns > 0, "an entry of the first sector's set adapted by the second");
      env.status.push(2, 1, 0);
      wait_quiet();
      read_image(1, after);
      check_after_status("pass of tag 2", start, shadow, after, 2, 1);
    end
    read_bank();
  endtask
endclass

// Pass and fail for two pending tags, reported in both orders, late and while the sectors run
class bhr_test_two_tags_both_orders extends bhr_adapt_test;
  virtual function void configure();
    max_cycles = 300000;
  endfunction

  virtual task body();
    int first_tags[4] = '{3, 4, 3, 4};
    bit first_pass[4] = '{1, 1, 0, 0};
    attach_log();
    wait_init_done();
    enable_adaptation(1, 0);
    for (int round = 0; round < 4; round++) begin
      bit early = round >= 2;
      int tags[2];
      bit passes[2];
      bhr_bank_image start;
      bhr_bank_image shadow;
      bhr_bank_image after;

      // Sector of tag 3 without two ones in a row, of tag 4 without two zeros in a row
      bhr_sector first = kind_sector(1000, DataNoDoubleOne, 3, 1);
      bhr_sector second = kind_sector(1000, DataNoDoubleZero, 4, 1);
      tags[0]   = first_tags[round];
      tags[1]   = 7 - tags[0];
      passes[0] = first_pass[round];
      passes[1] = !passes[0];
      $display("[%0d] round %0d: %s for tag %0d then %s for tag %0d, %s", env.cycle, round,
               passes[0] ? "pass" : "fail", tags[0], passes[1] ? "pass" : "fail", tags[1],
               early ? "while both sectors run" : "after both sectors");
      read_image(1, start);
      send(first);
      send(second);
      if (early) begin
        wait_first_beat(second);
      end else begin
        wait_quiet();
        read_image(0, shadow);
        check(shadow.owned_count(3) > 0 && shadow.owned_count(4) > 0, "both tags own entries");
      end
      for (int index = 0; index < 2; index++) env.status.push(tags[index], passes[index], 0);
      wait_quiet();
      read_image(1, after);
      check(after.dirty_count() == 0, "no dirty entry after both statuses");

      if (!early) begin
        for (int pattern = 0; pattern < NPAT; pattern++) begin
          bit committed = 0;
          for (int index = 0; index < 2; index++) begin
            if (passes[index] && shadow.owned_by(pattern, tags[index])) committed = 1;
          end
          check(after.same_entry(pattern, committed ? shadow : start), $sformatf(
                "entry %0d after both statuses equals the %s",
                pattern,
                committed ? "shadow read before them" : "active copy before them"
                ));
        end
      end else begin
        // Patterns only one of the two sectors can reach
        int changed[2] = '{0, 0};
        for (int pattern = 0; pattern < NPAT; pattern++) begin
          int index = -1;
          if (!has_run(pattern, 1) && has_run(pattern, 0)) index = 0;
          if (!has_run(pattern, 0) && has_run(pattern, 1)) index = 1;
          if (index < 0) continue;
          if (tags[0] != 3) index = 1 - index;
          if (!passes[index]) begin
            check(after.same_entry(pattern, start) && after.select_bit(pattern) == start.select_bit(
                  pattern), $sformatf(
                  "entry %0d of failed tag %0d is unchanged", pattern, tags[index]));
          end else if (!after.same_entry(pattern, start)) begin
            changed[index]++;
          end
        end
        check(changed[0] + changed[1] > 0, "the passing tag committed a change");
      end
    end
    read_bank();
  endtask
endclass

// A failed sector detected again under the same tag, its fail before and after the retry starts
class bhr_test_second_pass_same_tag extends bhr_adapt_test;
  virtual function void configure();
    max_cycles = 300000;
  endfunction

  virtual task body();
    attach_log();
    wait_init_done();
    enable_adaptation(1, 0);
    for (int round = 0; round < 3; round++) begin
      bhr_sector first = kind_sector(1100, DataRandom, 5, 1);
      bhr_sector retry = copy_sector(first);
      bhr_bank_image start;
      bhr_bank_image shadow;
      bhr_bank_image after;
      bhr_adapt_counts prior;
      bhr_adapt_counts now;
      read_image(1, start);
      read_counts(prior);
      case (round)
        0: begin
          $display("[%0d] fail applied before the retry starts", env.cycle);
          send(first);
          wait_quiet();
          env.status.push(5, 0, 0);
          wait_quiet();
          read_image(0, shadow);
          check(shadow.owned_count(5) == 0, "fail of the first pass applied");
          send(retry);
        end
        1: begin
          $display("[%0d] fail accepted during the first pass, retry right behind", env.cycle);
          send(first);
          wait_first_beat(first);
          env.source.hold = 1;
          send(retry);
          wait_transfers(first, 200);
          env.status.push(5, 0, 0);
          wait_statuses();
          env.source.hold = 0;
        end
        default: begin
          $display("[%0d] fail accepted after the retry has started, then a pass", env.cycle);
          send(first);
          send(retry);
          wait_first_beat(retry);
          env.status.push(5, 0, 0);
          env.status.push(5, 1, 0);
        end
      endcase
      wait_quiet();
      if (round < 2) begin
        read_image(0, shadow);
        check(shadow.owned_count(5) > 0, "the retry owns entries");
        env.status.push(5, 1, 0);
        wait_quiet();
        read_image(1, after);
        check_after_status("pass of the retry", start, shadow, after, 5, 1);
        read_counts(now);
        check(now.minus(prior).dropped == 0, "no status dropped");
      end else begin
        // The fail waited for both passes and took both, so the pass finds nothing
        read_image(1, after);
        for (int pattern = 0; pattern < NPAT; pattern++) begin
          check(after.same_entry(pattern, start) && after.select_bit(pattern) == start.select_bit(
                pattern), $sformatf("entry %0d unchanged when the fail covers the retry", pattern));
        end
        check(after.dirty_count() == 0, "no dirty entry left");
        read_counts(now);
        check(now.minus(prior).dropped == 1, "the pass after the shared fail is dropped");
      end
    end
    read_bank();
  endtask
endclass

// Bank window accesses aimed at the pattern of a candidate, and control writes during sectors
class bhr_test_apb_bank_during_adaptation extends bhr_adapt_test;
  typedef struct {
    longint post_cycle;
    int pattern;
    int field;
    int offset;
  } aim_t;

  bhr_sector aimed_plan;
  int aim_offsets[12] = '{0, 1, 2, 0, 1, 3, 8, 20, 0, 1, 33, 40};
  int aim_spacing = 260;
  int aimed[int];
  aim_t pending[$];
  bit aim_stop;

  // Last value written to each field, for the read-back after the sector
  logic [31:0] written[int];

  virtual function void configure();
    max_cycles = 300000;
  endfunction

  // Post a write to the pattern of a transfer's candidate, some cycles after the transfer
  task aim_loop();
    int last_beats = 0;
    int next_aim = 60;
    int which = 0;
    while (!aim_stop) begin
      @(negedge vif.clk_i);
      #(SAMPLE_DELAY + 1);
      if (aimed_plan != null) begin
        int beats = transfers.beats_out(aimed_plan);
        if (beats > last_beats && beats >= next_aim &&
            transfers.by_plan[aimed_plan.id].out_cycle[beats-1] == env.cycle) begin
          aim_t aim;
          aim.offset = aim_offsets[which%$size(aim_offsets)];
          aim.post_cycle = env.cycle + aim.offset;
          aim.pattern = known_pattern(aimed_plan, 2 * (beats - 1));
          aim.field = env.prng.range(0, NUM_FIELDS - 1);
          pending.push_back(aim);
          which++;
          next_aim = beats + aim_spacing;
        end
        last_beats = beats;
      end
      while (pending.size() > 0 && pending[0].post_cycle <= env.cycle) begin
        aim_t aim = pending.pop_front();
        logic [31:0] value = random_field(aim.field);
        if (env.apb.idle()) aimed[aim.offset]++;
        void'(env.apb.post(1, 16'(shadow_addr(aim.pattern, aim.field)), value));
        void'(env.apb.post(0, 16'(shadow_addr(aim.pattern, aim.field)), '0));
        void'(env.apb.post(
            0, 16'(active_addr(aim.pattern, env.prng.range(0, NUM_FIELDS - 1))), '0
        ));
        written[NUM_FIELDS*aim.pattern+aim.field] =
            bhr_bank_model::field_image(longint'(value), aim.field);
      end
    end
  endtask

  // Updates of one sector before and after a control write in its middle
  task sector_with_write(bhr_sector sector, int addr, logic [31:0] value, output longint updates,
                         output longint later_updates, output longint divergences);
    longint at_write;
    logic [31:0] diverge_before;
    logic [31:0] diverge_after;
    longint at_start;
    reg_read(REG_DIVERGE_COUNT, diverge_before);
    read_update_sum(at_start);
    send(sector);
    wait_transfers(sector, sector.beats / 3);
    reg_write(addr, value);
    read_update_sum(at_write);
    wait_quiet();
    read_update_sum(updates);
    reg_read(REG_DIVERGE_COUNT, diverge_after);
    later_updates = updates - at_write;
    updates = updates - at_start;
    divergences = diverge_after - diverge_before;
    $display("[%0d] sector %0d: %0d updates, %0d after the write to %03h, %0d divergences",
             env.cycle, sector.id, updates, later_updates, addr, divergences);
  endtask

  virtual task body();
    bhr_adapt_counts prior;
    bhr_adapt_counts after;
    bhr_adapt_counts delta;
    bhr_bank_image shadow;
    longint updates;
    longint later;
    longint divergences;
    attach_log();
    wait_init_done();
    enable_adaptation(1, 0);

    // Accesses aimed at the candidate's pattern, from the cycle of its check onwards
    $display("[%0d] bank writes aimed at candidates of a training sector", env.cycle);
    read_counts(prior);
    aimed_plan = kind_sector(3400, DataRandom, 6, 1);
    fork
      aim_loop();
    join_none
    send(aimed_plan);
    wait_quiet();
    aim_stop = 1;
    wait_quiet();
    read_counts(after);
    delta = after.minus(prior);
    $display("[%0d] %s, firmware took %0d", env.cycle, delta.describe(), delta.fw_took);
    foreach (aimed[offset])
      $display("  %0d accesses set up %0d cycles after the transfer", aimed[offset], offset + 1);
    check(aimed.exists(0) && aimed.exists(1), "accesses pending in the check cycle and the next");
    check(delta.hold_skip > 0, "candidates skipped while a bank access was pending");
    check(delta.fw_took > 0, "a bank write took an entry from the sector");
    check(delta.owner_skip > 0, "candidates skipped on entries firmware owns");
    read_image(0, shadow);
    foreach (written[key]) begin
      int pattern = key / NUM_FIELDS;
      int field = key % NUM_FIELDS;
      check(shadow.dirty(pattern) && shadow.states[pattern][2], $sformatf(
            "entry %0d dirty and owned by firmware after its write", pattern));
      check(shadow.fields[pattern][field] == written[key], $sformatf(
            "shadow field %0d of entry %0d reads %08h, written %08h",
            field,
            pattern,
            shadow.fields[pattern][field],
            written[key]
            ));
    end
    reg_write(REG_CMD, 32'h2);
    env.status.push(6, 1, 0);
    wait_quiet();

    // A pass for the owner meeting a firmware write to the same entry
    for (int offset = -3; offset <= 3; offset++) begin
      bhr_sector sector = kind_sector(400, DataRandom, 12, 1);
      bhr_bank_image start;
      bhr_bank_image owned;
      bhr_bank_image active;
      bhr_bank_image after;
      int pattern = -1;
      int field = env.prng.range(0, NUM_FIELDS - 1);
      logic [31:0] value = random_field(field);
      logic [31:0] expected;
      read_image(1, start);
      send(sector);
      wait_quiet();
      read_image(0, owned);
      for (int candidate = 0; candidate < NPAT && pattern < 0; candidate++) begin
        if (owned.owned_by(candidate, 12) && !owned.same_entry(candidate, start))
          pattern = candidate;
      end
      check(pattern >= 0, "the sector left a changed entry");
      if (pattern < 0) continue;
      $display("[%0d] pass for tag 12 sent %0d cycles %s a write to its entry %0d", env.cycle,
               offset < 0 ? -offset : offset, offset < 0 ? "before" : "after or with", pattern);
      wait_until_cycle(env.cycle + 1);
      if (offset < 0) env.status.push(12, 1, 0);
      else void'(env.apb.post(1, 16'(shadow_addr(pattern, field)), value));
      wait_until_cycle(env.cycle + (offset < 0 ? -offset : offset));
      if (offset < 0) void'(env.apb.post(1, 16'(shadow_addr(pattern, field)), value));
      else env.status.push(12, 1, 0);
      wait_quiet();

      // Firmware data stays out of the active copy until its commit
      read_image(1, active);
      check(active.same_entry(pattern, start) || active.same_entry(pattern, owned), $sformatf(
            "active entry %0d holds either copy before the commit", pattern));
      check(active.dirty(pattern) && active.states[pattern][2], $sformatf(
            "entry %0d dirty and owned by firmware after its write", pattern));
      reg_write(REG_CMD, 32'h2);
      read_image(1, after);
      for (int other = 0; other < NUM_FIELDS; other++) begin
        expected = active.fields[pattern][other];
        if (other == field) expected = written_image(field, expected, value, 4'hF);
        check(after.fields[pattern][other] == expected, $sformatf(
              "field %0d of entry %0d after the commit reads %08h, expected %08h",
              other,
              pattern,
              after.fields[pattern][other],
              expected
              ));
      end
    end

    // Controls written during a sector act from the next sector
    $display("[%0d] VAR_CEIL of 0 written during a sector", env.cycle);
    sector_with_write(kind_sector(1400, DataRandom, 7, 1), REG_VAR_CEIL, 32'h0, updates, later,
                      divergences);
    check(updates > 0 && divergences < updates, "the sector keeps the ceiling it started with");
    env.status.push(7, 1, 0);

    $display("[%0d] TRAIN_EN cleared and VAR_CEIL restored during a sector", env.cycle);
    sector_with_write(kind_sector(1400, DataRandom, 8, 1), REG_ADAPT_CTRL, adapt_ctrl(0, 0),
                      updates, later, divergences);
    check(updates > 0 && divergences == updates, "every update diverges under a ceiling of 0");
    check(later > 0, "updates continue after TRAIN_EN is cleared in the sector");
    reg_write(REG_VAR_CEIL, VAR_CEIL_RESET);
    env.status.push(8, 0, 0);

    $display("[%0d] TRAIN_EN set during a sector that started without it", env.cycle);
    sector_with_write(kind_sector(1000, DataRandom, 9, 1), REG_ADAPT_CTRL, adapt_ctrl(1, 0),
                      updates, later, divergences);
    check(updates == 0, "no update in a sector that started with TRAIN_EN clear");

    $display("[%0d] P_LIMIT of 0 written during a sector", env.cycle);
    sector_with_write(kind_sector(1200, DataRandom, 10, 1), REG_P_LIMIT, 32'h0, updates, later,
                      divergences);
    check(updates > 0 && divergences < updates, "the sector keeps the P limit it started with");
    env.status.push(10, 1, 0);
    sector_with_write(kind_sector(1000, DataRandom, 11, 1), REG_P_LIMIT, P_LIMIT_RESET, updates,
                      later, divergences);
    check(updates > 0 && divergences == updates, "every update diverges under a P limit of 0");
    env.status.push(11, 0, 0);
    wait_quiet();
    read_bank();
  endtask
endclass

// Initialization commanded while a training sector has updates in flight
class bhr_test_init_with_updates_in_flight extends bhr_adapt_test;
  virtual function void configure();
    max_cycles = 300000;
  endfunction

  function void check_initial(string what, bhr_bank_image image, logic [31:0] target,
                              logic [31:0] init_var, logic [31:0] init_delta);
    int wrong = 0;
    for (int pattern = 0; pattern < NPAT; pattern++) begin
      for (int field = 0; field < NUM_FIELDS; field++) begin
        logic [31:0] expected = bhr_bank_model::field_image(
            longint'(initial_field(pattern, field, target, init_var, init_delta)), field
        );
        if (image.fields[pattern][field] !== expected) begin
          wrong++;
          if (wrong <= 4) begin
            check(0, $sformatf(
                  "%s: field %0d of entry %0d reads %08h, initial value %08h",
                  what,
                  field,
                  pattern,
                  image.fields[pattern][field],
                  expected
                  ));
          end
        end
      end
    end
    check(wrong == 0, $sformatf("%s: %0d fields differ from the initial values", what, wrong));
  endfunction

  virtual task body();
    logic [31:0] target = 32'h0014_2412;
    logic [31:0] init_var = 32'h0000_6A00;
    logic [31:0] init_delta = 32'h0180_0000;
    attach_log();
    wait_init_done();
    enable_adaptation(1, 0);

    // Commit a first sector, so that the committed bank differs from the initial one
    send(kind_sector(800, DataRandom, 6, 1));
    wait_quiet();
    env.status.push(6, 1, 0);
    wait_quiet();

    for (int round = 0; round < 2; round++) begin
      bhr_sector running = kind_sector(3000, DataRandom, 7, 1);
      bhr_bank_image states = new();
      bhr_bank_image active;
      bhr_bank_image shadow;
      bhr_bank_image after;
      bhr_adapt_counts prior;
      bhr_adapt_counts now;
      int dirty_before;
      read_counts(prior);
      send(running);
      wait_transfers(running, 400 + 300 * round);
      read_states(states);
      dirty_before = states.owned_count(7);
      reg_write(REG_PR_TARGET, target);
      reg_write(REG_INIT_VAR, init_var);
      reg_write(REG_INIT_DELTA, init_delta);
      $display("[%0d] CMD.INIT with %0d entries of tag 7 dirty and updates in flight", env.cycle,
               dirty_before);
      reg_write(REG_CMD, (round == 0) ? 32'h1 : 32'h9);
      wait_init_done();
      read_counts(now);

      // The second round clears the statistics with the command, ahead of the pass
      if (round == 1) prior = new();
      $display("[%0d] pass done: %s", env.cycle, now.minus(prior).describe());
      check(now.minus(prior).discard >= dirty_before && now.minus(prior).discard <= NPAT,
            "DISCARD_COUNT counts the entries the sector had dirty");
      check(now.minus(prior).hold_skip > 0, "candidates skipped during the initialization pass");

      // The sector adapts on after the pass, but nothing reaches the committed bank
      read_image(1, active);
      check_initial("active copy after the pass", active, target, init_var, init_delta);
      wait_quiet();
      read_image(0, shadow);
      check(shadow.owned_count(7) > 0, "the sector adapts again after the pass");
      env.status.push(7, 0, 0);
      wait_quiet();
      read_image(1, after);
      check_initial("active copy after the fail", after, target, init_var, init_delta);

      // Only a later pass changes it
      send(kind_sector(900, DataRandom, 8, 1));
      wait_quiet();
      read_image(0, shadow);
      env.status.push(8, 1, 0);
      wait_quiet();
      read_image(1, after);
      check_after_status("pass after the initialization", active, shadow, after, 8, 1);
      check(shadow.owned_count(8) > 0, "the later sector owns entries");
      target   = 32'h00F0_1C0E;
      init_var = 32'h0001_2000;
    end
    read_bank();
  endtask
endclass

// Divergence on clean and on dirty entries, forced through the limits
class bhr_test_divergence_clean_and_dirty extends bhr_adapt_test;
  int diverged_clean;
  int diverged_dirty;

  virtual function void configure();
    max_cycles = 300000;
  endfunction

  // Every updated entry keeps its source values and takes a reset P
  function void check_diverged(string what, bhr_adapt_counts delta, bhr_bank_image source,
                               bhr_bank_image result, logic [31:0] delta_value);
    int clean = 0;
    int dirty = 0;
    for (int pattern = 0; pattern < NPAT; pattern++) begin
      bit updated = delta.update[pattern] > 0;
      for (int field = 0; field < NUM_FIELDS; field++) begin
        logic [31:0] expected = source.fields[pattern][field];
        if (updated && (field == FIELD_P11 || field == FIELD_P22)) expected = delta_value;
        if (updated && field == FIELD_P12) expected = '0;
        check(result.fields[pattern][field] == expected, $sformatf(
              "%s: field %0d of entry %0d reads %08h, expected %08h",
              what,
              field,
              pattern,
              result.fields[pattern][field],
              expected
              ));
      end
      if (updated && source.dirty(pattern)) dirty++;
      if (updated && !source.dirty(pattern)) clean++;
    end
    $display("[%0d] %s: %0d clean and %0d dirty entries diverged", env.cycle, what, clean, dirty);
    diverged_clean = clean;
    diverged_dirty = dirty;
  endfunction

  task diverging_sector(string what, int tag, int kind, logic [31:0] delta_value, bit write_delta);
    bhr_adapt_counts prior;
    bhr_adapt_counts after;
    bhr_adapt_counts delta;
    bhr_bank_image source;
    bhr_bank_image result;
    logic [31:0] error_value;
    bhr_sector sector = kind_sector(1300, kind, tag, 1);
    read_image(0, source);
    reg_write(REG_ERROR, 32'(1) << ERROR_DIVERGENCE);
    read_counts(prior);
    send(sector);

    // A new INIT_DELTA during the sector must not reach its resets
    if (write_delta) begin
      wait_transfers(sector, 300);
      reg_write(REG_INIT_DELTA, ~delta_value);
    end
    wait_quiet();
    read_counts(after);
    delta = after.minus(prior);
    $display("[%0d] %s: %s", env.cycle, what, delta.describe());
    check(delta.update_sum() > 0 && delta.diverge == delta.update_sum(), $sformatf(
          "%s: every update diverges", what));
    reg_read(REG_ERROR, error_value);
    check(error_value[ERROR_DIVERGENCE], "ERROR.DIVERGENCE set");
    read_image(0, result);
    check_diverged(what, delta, source, result, delta_value);
  endtask

  virtual task body();
    logic [31:0] error_value;
    attach_log();
    wait_init_done();
    enable_adaptation(1, 0);

    // Tag 9 first adapts normally on 13 patterns, then diverges on all of them
    $display("[%0d] tag 9 adapts, then diverges under a ceiling of 0", env.cycle);
    send(kind_sector(1200, DataNoDoubleOne, 9, 1));
    wait_quiet();
    reg_write(REG_INIT_DELTA, 32'h0123_4567);
    reg_write(REG_VAR_CEIL, 32'h0);
    diverging_sector("ceiling of 0", 9, DataRandom, 32'h0123_4567, 1);
    check(diverged_clean > 0 && diverged_dirty > 0, "divergence on clean and on dirty entries");
    reg_write(REG_VAR_CEIL, VAR_CEIL_RESET);
    env.status.push(9, 0, 0);
    wait_quiet();
    reg_write(REG_ERROR, 32'(1) << ERROR_DIVERGENCE);
    reg_read(REG_ERROR, error_value);
    check(!error_value[ERROR_DIVERGENCE], "ERROR.DIVERGENCE cleared by a write of 1");

    $display("[%0d] P_LIMIT of 0", env.cycle);
    reg_write(REG_P_LIMIT, 32'h0);
    diverging_sector("P limit of 0", 10, DataRandom, ~32'h0123_4567, 0);
    reg_write(REG_P_LIMIT, P_LIMIT_RESET);
    env.status.push(10, 1, 0);
    wait_quiet();

    $display("[%0d] VAR_FLOOR at its largest", env.cycle);
    reg_write(REG_VAR_FLOOR, 32'h00FF_FFFF);
    diverging_sector("floor at its largest", 11, DataNoDoubleZero, ~32'h0123_4567, 0);
    reg_write(REG_VAR_FLOOR, VAR_FLOOR_RESET);
    env.status.push(11, 1, 0);
    wait_quiet();
    read_bank();
  endtask
endclass

// A fail, then one field written into an entry the failed sector had adapted, then a commit
class bhr_test_fail_then_field_write extends bhr_adapt_test;
  virtual function void configure();
    max_cycles = 200000;
  endfunction

  virtual task body();
    attach_log();
    wait_init_done();
    enable_adaptation(1, 0);
    for (int round = 0; round < 3; round++) begin
      int tag = 11 + round;
      int chosen[$];
      bhr_bank_image start;
      bhr_bank_image stale;
      bhr_bank_image states = new();
      read_image(1, start);
      send(kind_sector(1000, DataRandom, tag, 1));
      wait_quiet();
      read_image(0, stale);

      // Entries whose uncommitted values differ from the committed ones
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        if (stale.owned_by(pattern, tag) && !stale.same_entry(pattern, start)) begin
          chosen.push_back(pattern);
        end
      end
      check(chosen.size() > 0, "the sector left changed entries");
      env.status.push(tag, 0, 0);
      wait_quiet();
      read_states(states);
      foreach (chosen[index]) begin
        int pattern = chosen[index];
        check(!states.dirty(pattern
              ) && !states.states[pattern][2] && int'(states.states[pattern][6:3]) == tag,
              $sformatf("entry %0d clean after the fail, owner tag %0d kept", pattern, tag));
      end

      // One field per entry, some with partial strobes
      $display("[%0d] round %0d: single-field writes to %0d entries left by failed tag %0d",
               env.cycle, round, chosen.size() < 6 ? chosen.size() : 6, tag);
      for (int index = 0; index < chosen.size() && index < 6; index++) begin
        int pattern = chosen[index];
        int field = env.prng.range(0, NUM_FIELDS - 1);
        logic [31:0] value = random_field(field);
        logic [3:0] strb = (index % 2 == 0) ? 4'hF : 4'(env.prng.range(1, 14));
        logic [31:0] seen;
        logic [31:0] expected;
        reg_write(shadow_addr(pattern, field), value, strb);
        for (int other = 0; other < NUM_FIELDS; other++) begin
          expected = start.fields[pattern][other];
          if (other == field) expected = written_image(field, expected, value, strb);
          reg_read(shadow_addr(pattern, other), seen);
          check(seen == expected, $sformatf(
                "shadow field %0d of entry %0d reads %08h, expected %08h (committed %08h, left %08h)",
                other,
                pattern,
                seen,
                expected,
                start.fields[pattern][other],
                stale.fields[pattern][other]
                ));
        end
        start.fields[pattern][field] =
            written_image(field, start.fields[pattern][field], value, strb);
      end
      reg_write(REG_CMD, 32'h2);

      // The active copy holds the committed values plus the written field
      begin
        bhr_bank_image after;
        read_image(1, after);
        for (int pattern = 0; pattern < NPAT; pattern++) begin
          check(after.same_entry(pattern, start), $sformatf(
                "active entry %0d after the commit holds the committed values and the written field",
                pattern
                ));
        end
      end
    end
    read_bank();
  endtask
endclass

// Erasure margin of 63 bits: one marker pattern on either side of a single erased bit
class bhr_test_margin_63 extends bhr_adapt_test;
  localparam int Marker = 200;
  localparam int Margin = 63;

  virtual function void configure();
    max_cycles = 200000;
  endfunction

  // Updates of patterns 1, 2, 4, 8 and 16 from the eligibility rule with one erased bit
  static function void expected_markers(int bits, int erased, output int expected[NPAT]);
    expected = '{default: 0};
    for (int beat = 0; beat < bits / 2; beat++) begin
      for (int lane = 0; lane < 2; lane++) begin
        int k = 2 * beat + lane;
        int pattern = 0;
        if (k < 4) continue;
        if (erased >= 0 && erased >= k - 4 - Margin && erased <= k + Margin) continue;
        for (int age = 0; age < 5; age++) if (k - age == Marker) pattern = 1 << age;
        expected[pattern]++;
        break;
      end
    end
  endfunction

  virtual task body();
    int erased_bits[7] = '{
        -1,
        Marker + Margin,
        Marker + Margin + 1,
        Marker + Margin - 2,
        Marker - Margin - 4,
        Marker - Margin - 5,
        Marker - Margin - 3
    };
    attach_log();
    wait_init_done();
    enable_adaptation(1, 0, 8, 8, Margin);
    foreach (erased_bits[index]) begin
      bit data[$];
      bhr_sector sector;
      bhr_adapt_counts prior;
      bhr_adapt_counts after;
      int expected[NPAT];
      int erased = erased_bits[index];
      draw_bits(400, DataZeros, data);
      data[Marker] = 1;
      sector = data_sector(data, 12, 1);
      if (erased >= 0) bhr_env::erase_bits(sector, erased, 1);
      expected_markers(sector.bits(), erased, expected);
      if (erased < 0) begin
        $display("[%0d] marker at bit %0d, no erasure", env.cycle, Marker);
      end else begin
        $display("[%0d] marker at bit %0d, erased bit %0d (%0d bits %s)", env.cycle, Marker,
                 erased, erased > Marker ? erased - Marker : Marker - erased,
                 erased > Marker ? "ahead" : "behind");
      end
      read_counts(prior);
      send(sector);
      wait_quiet();
      read_counts(after);
      for (int age = 0; age < 5; age++) begin
        int pattern = 1 << age;
        longint seen = after.update[pattern] - prior.update[pattern];
        check(seen == expected[pattern], $sformatf(
              "erased bit %0d: UPDATE_COUNT[%0d] rose by %0d, expected %0d",
              erased,
              pattern,
              seen,
              expected[pattern]
              ));
      end
    end
    env.status.push(12, 1, 0);
    wait_quiet();
    read_bank();
  endtask
endclass

// Decision-directed sectors back to back with statuses about one sector late
class bhr_test_decoder_latency_statuses extends bhr_adapt_test;
  int sectors = 12;
  bhr_sector plans[$];
  bit returned;

  virtual function void configure();
    void'($value$plusargs("SECTORS=%d", sectors));
    max_cycles = 100000 + 3000 * sectors;
  endfunction

  // Status of each sector, sent while the next one is half way out
  task return_statuses();
    for (int index = 0; index < plans.size(); index++) begin
      bit pass = env.prng.chance(75);
      if (index + 1 < plans.size()) wait_transfers(plans[index+1], env.prng.range(150, 500));
      else wait_transfers(plans[index], plans[index].beats);
      env.status.push(plans[index].tag, pass, env.prng.range(0, 40));
    end
    returned = 1;
  endtask

  virtual task body();
    bhr_adapt_counts prior;
    bhr_adapt_counts after;
    bhr_adapt_counts delta;
    bhr_bank_image   states = new();
    attach_log();
    wait_init_done();
    enable_adaptation(0, 1, 8, 12, 4);
    read_counts(prior);
    for (int index = 0; index < sectors; index++) begin
      plans.push_back(kind_sector(700 + env.prng.range(0, 60), DataRandom, index % 16, 0, 3));
    end
    fork
      return_statuses();
    join_none
    foreach (plans[index]) send(plans[index]);
    while (!returned) @(negedge vif.clk_i);
    wait_quiet();
    read_counts(after);
    delta = after.minus(prior);
    $display("[%0d] %s", env.cycle, delta.describe());
    check(delta.update_sum() > 0, "decision-directed updates issued");
    check(delta.owner_skip > 0, "candidates skipped on entries of the previous sector");
    check(delta.hold_skip > 0, "candidates skipped while a status was ready");
    read_states(states);
    check(states.dirty_count() == 0, "every sector's status applied");
    read_bank();
  endtask
endclass

// Reset in mid-adaptation, with a status and a register read in the first cycle after it
class bhr_test_reset_mid_adaptation extends bhr_adapt_test;
  virtual function void configure();
    max_cycles = 300000;
  endfunction

  // Reset for a few cycles, then offer a status and a register read as it ends
  task reset_with_probe(int addr, bit first_cycle, output logic [31:0] value);
    bhr_apb_item probe;
    int hold = env.prng.range(1, 8);
    env.source.queue = {};
    @(negedge vif.clk_i);
    vif.rst_ni = 1'b0;
    env.reset_generation++;
    env.reset_released = 0;
    env.wait_cycles(hold);
    vif.rst_ni = 1'b1;
    env.status.push(env.prng.range(0, 15), 1, 0);
    #1;
    probe = env.apb.post(0, 16'(addr), '0);
    env.wait_released();
    while (!probe.done) @(negedge vif.clk_i);
    check(!first_cycle || probe.complete_cycle == env.monitor.release_cycle, $sformatf(
          "read of %03h after reset completed in cycle %0d, first allowed %0d",
          addr,
          probe.complete_cycle,
          env.monitor.release_cycle
          ));
    value = probe.rdata;
  endtask

  virtual task body();
    int probes[3] = '{REG_ADAPT_CTRL, UPDATE_COUNT_BASE + 4 * 5, REG_QUALITY};
    attach_log();
    wait_init_done();
    for (int round = 0; round < 3; round++) begin
      bhr_sector running = kind_sector(2500, DataRandom, 2, 1);
      bhr_adapt_counts counts;
      bhr_bank_image active;
      bhr_apb_item waiting;
      logic [31:0] value;
      longint updates;
      enable_adaptation(1, 1);
      send(kind_sector(600, DataRandom, 1, 1));
      send(running);
      wait_transfers(running, 300 + 400 * round);

      // Leave a status waiting, or a bank access waiting, when the reset comes
      waiting = null;
      if (round == 1) begin
        env.status.push(1, 1, 0);
        wait_statuses();
      end
      if (round == 2) begin
        waiting = env.apb.post(0, 16'(shadow_addr(3, FIELD_M1)), '0);
        env.wait_cycles(2);
      end else begin
        env.wait_cycles(env.prng.range(0, 40));
      end
      $display("[%0d] reset %0d with updates in flight (%0d transfers of sector %0d)", env.cycle,
               round, transfers.beats_out(running), running.id);

      // The waiting bank read holds the bus, so the probe follows it in that round
      reset_with_probe(probes[round], waiting == null, value);
      case (round)
        0: check(value == ADAPT_CTRL_RESET, "ADAPT_CTRL reads its reset value after reset");
        1: check(value == 0, "UPDATE_COUNT reads 0 after reset");
        default: begin
          check(value == 0, "QUALITY reads 0 after reset");
          check(waiting.done && waiting.complete_cycle >= env.monitor.release_cycle,
                "the bank read waiting at reset completes after it");
        end
      endcase

      // Nothing of the sectors in flight survives
      wait_init_done();
      wait_quiet();
      read_counts(counts);
      check(
          counts.fates() == 0 && counts.diverge == 0 && counts.discard == 0 &&
                counts.fw_took == 0 && counts.sectors == 0,
          "statistics cleared by reset");
      check(counts.dropped == 1, "the status offered after reset is applied and dropped");
      read_image(1, active);
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        check(active.states[pattern] == 32'h4, $sformatf(
              "entry %0d clean, select 0 and owned by firmware after reset", pattern));
        for (int field = 0; field < NUM_FIELDS; field++) begin
          logic [31:0] expected = bhr_bank_model::field_image(
              longint'(initial_field(
                  pattern, field, PR_TARGET_RESET, INIT_VAR_RESET, INIT_DELTA_RESET
              )),
              field
          );
          check(active.fields[pattern][field] == expected, $sformatf(
                "field %0d of entry %0d holds its initial value after reset", field, pattern));
        end
      end

      // Adaptation stays off until it is enabled again
      send(kind_sector(500, DataRandom, 2, 1));
      wait_quiet();
      read_update_sum(updates);
      check(updates == 0, "no update after reset before ADAPT_CTRL is written");
      enable_adaptation(1, 0);
      send(kind_sector(500, DataRandom, 2, 1));
      wait_quiet();
      read_update_sum(updates);
      check(updates > 0, "updates once adaptation is enabled again");
      env.status.push(2, round != 1, 0);
      wait_quiet();
    end
    read_bank();
  endtask
endclass

// Samples inside an erasure burst never reach the bank
class bhr_test_erasure_burst_bank extends bhr_adapt_test;
  localparam int BurstBits = 512;

  virtual function void configure();
    max_cycles = 300000;
  endfunction

  // One sector from reset, committed or failed, and the active bank afterwards
  task run_from_reset(bhr_sector sector, bit train, bit pass, output bhr_bank_image image);
    env.apply_reset(3);
    env.wait_released();
    env.source.queue = {};
    wait_init_done();
    enable_adaptation(train, !train);
    send(sector);
    wait_quiet();
    env.status.push(sector.tag, pass, 0);
    wait_quiet();
    read_image(1, image);
  endtask

  function bhr_sector with_other_burst_samples(bhr_sector sector, int first);
    bhr_sector other = copy_sector(sector);
    for (int k = first; k < first + BurstBits && k < other.bits(); k++) begin
      set_sample(other, k, env.prng.chance(10) ? 127 : env.prng.range(-128, 127));
    end
    return other;
  endfunction

  function void compare_banks(string what, bhr_bank_image first, bhr_bank_image second,
                              bhr_bank_image initial_bank);
    int moved = 0;
    for (int pattern = 0; pattern < NPAT; pattern++) begin
      check(first.same_entry(pattern, second) && first.states[pattern] == second.states[pattern],
            $sformatf("%s: entry %0d committed alike by both runs", what, pattern));
      if (!first.same_entry(pattern, initial_bank)) moved++;
    end
    $display("[%0d] %s: %0d entries committed, the same in both runs", env.cycle, what, moved);
    check(moved > 0, $sformatf("%s: the runs committed changes", what));
  endfunction

  virtual task body();
    bhr_bank_image initial_bank;
    bhr_bank_image first;
    bhr_bank_image second;
    bhr_bank_image after;
    attach_log();
    wait_init_done();
    read_image(1, initial_bank);

    // Training sector, burst across window boundaries
    begin
      int start = 10 * WIN_BITS + 20;
      bhr_sector sector = kind_sector(30 * WIN_BEATS, DataRandom, 3, 1);
      bhr_env::erase_bits(sector, start, BurstBits);
      $display("[%0d] training sector, burst of bits %0d to %0d", env.cycle, start,
               start + BurstBits - 1);
      run_from_reset(sector, 1, 1, first);
      run_from_reset(with_other_burst_samples(sector, start), 1, 1, second);
      compare_banks("training, burst across windows", first, second, initial_bank);
    end

    // Decision-directed sector, burst at the sector end
    begin
      bhr_sector sector = kind_sector(20 * WIN_BEATS + 9, DataRandom, 4, 0, 3);
      int start = sector.bits() - BurstBits;
      bhr_env::erase_bits(sector, start, BurstBits);
      $display("[%0d] decision-directed sector, burst of its last %0d bits", env.cycle, BurstBits);
      run_from_reset(sector, 0, 1, first);
      run_from_reset(with_other_burst_samples(sector, start), 0, 1, second);
      compare_banks("decision-directed, burst at the end", first, second, initial_bank);
    end

    // A failing sector with a burst leaves the committed bank bit-identical
    begin
      bhr_sector sector = kind_sector(16 * WIN_BEATS, DataRandom, 5, 1);
      bhr_env::erase_bits(sector, 6 * WIN_BITS - 100, BurstBits);
      $display("[%0d] failing sector with a burst", env.cycle);
      enable_adaptation(1, 1);
      send(sector);
      wait_quiet();
      env.status.push(5, 0, 0);
      wait_quiet();
      read_image(1, after);
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        check(after.same_entry(pattern, second
              ) && after.states[pattern][1:0] == second.states[pattern][1:0], $sformatf(
              "entry %0d unchanged by the failing sector", pattern));
      end
    end
    read_bank();
  endtask
endclass

// Random traffic with every statistic and quality register read during and after sectors
class bhr_test_stats_random extends bhr_adapt_test;
  int batches = 3;
  int batch_sectors = 6;
  bit reader_stop;
  int clear_hits;
  longint totals[string];

  virtual function void configure();
    void'($value$plusargs("SECTORS=%d", batch_sectors));
    max_cycles = 150000 + 12000 * batches * batch_sectors;
  endfunction

  // Chosen candidate of every transfer, from the specification's eligibility rules
  static function void chosen_beats(bhr_sector_record record, logic [31:0] ctrl,
                                    output bit chosen[$]);
    int margin = int'(ctrl[21:16]);
    int threshold = int'(ctrl[13:8]);
    int bits = record.y.size();
    int erased_before[$];
    bit erased[$];
    chosen = {};
    bhr_detector::erased_bits(record.snap, record.y, record.erase, erased);
    erased_before.push_back(0);
    foreach (erased[k]) erased_before.push_back(erased_before[k] + erased[k]);
    for (int beat = 0; beat < bits / 2; beat++) begin
      bit found = 0;
      for (int lane = 0; lane < 2 && !found; lane++) begin
        int k = 2 * beat + lane;
        int low = (k - 4 - margin < 0) ? 0 : k - 4 - margin;
        int high = (k + margin > bits - 1) ? bits - 1 : k + margin;
        bit eligible = (k >= 4) && (record.training ? ctrl[0] : ctrl[1]);
        if (eligible && erased_before[high+1] - erased_before[low] != 0) eligible = 0;
        if (eligible && !record.training) begin
          for (int age = 0; age < 5; age++) begin
            if (record.expected.app_magnitude[k-age] < threshold) eligible = 0;
          end
        end
        found = eligible;
      end
      chosen.push_back(found);
    end
  endfunction

  // Expected counts of the events of one sector in cycles from a given cycle on
  function void sector_events(bhr_sector_record record, logic [31:0] ctrl, longint from,
                              ref bhr_adapt_counts expected, ref longint candidates);
    bit erased[$];
    bit chosen[$];
    bhr_detector::erased_bits(record.snap, record.y, record.erase, erased);
    chosen_beats(record, ctrl, chosen);
    for (int beat = 0; beat < record.beats_in(); beat++) begin
      if (record.accept_cycle[beat] >= from) begin
        for (int lane = 0; lane < 2; lane++) begin
          int y = record.y[2*beat+lane];
          expected.erased += erased[2*beat+lane];
          expected.clipped += (y == 127 || y == -128);
        end
      end
      if (record.out_cycle[beat] + 2 >= from) candidates += chosen[beat];
    end
    if (record.out_cycle[record.beats_in()-1] >= from) expected.sectors++;
  endfunction

  function void compare_events(string what, bhr_adapt_counts seen, bhr_adapt_counts expected,
                               longint candidates);
    $display("[%0d] %s: %0d sectors, %0d erased bits, %0d clipped samples, %0d candidates",
             env.cycle, what, seen.sectors, seen.erased, seen.clipped, seen.fates());
    check(seen.sectors == expected.sectors, $sformatf(
          "%s: SECTOR_COUNT %0d, expected %0d", what, seen.sectors, expected.sectors));
    check(seen.erased == expected.erased, $sformatf(
          "%s: ERASED_COUNT %0d, expected %0d", what, seen.erased, expected.erased));
    check(seen.clipped == expected.clipped, $sformatf(
          "%s: CLIP_COUNT %0d, expected %0d", what, seen.clipped, expected.clipped));
    check(seen.fates() == candidates, $sformatf(
          "%s: updates and skips add up to %0d, expected %0d chosen candidates",
          what,
          seen.fates(),
          candidates
          ));
    // Allow for updates issued before a clear whose divergence counts after it
    check(seen.diverge <= seen.update_sum() + bhr_model_pkg::ADAPT_WB_LAT, $sformatf(
          "%s: no more divergences than updates and one write-back window", what));
    totals["divergences"] += seen.diverge;
    totals["skips"] += seen.skip_sum();
    totals["owner skips"] += seen.owner_skip;
    totals["hold skips"] += seen.hold_skip;
    totals["erased bits"] += seen.erased;
    totals["clipped samples"] += seen.clipped;
  endfunction

  // Quality figures of the last sector, from its expected APP magnitudes
  task check_quality(bhr_sector_record record, int low_thresh);
    logic [31:0] quality;
    logic [31:0] low;
    logic [31:0] count;
    longint sum = 0;
    int below = 0;
    int bits = record.expected.app_magnitude.size();
    foreach (record.expected.app_magnitude[k]) begin
      sum += record.expected.app_magnitude[k];
      below += (record.expected.app_magnitude[k] < low_thresh);
    end
    reg_read(REG_QUALITY, quality);
    reg_read(REG_QUALITY_LOW, low);
    reg_read(REG_QUALITY_BITS, count);
    check(
        quality[4] && int'(quality[3:0]) == record.tag && quality[25:16] == 10'((16 * sum) / bits),
        $sformatf(
        "QUALITY reads %08h, expected tag %0d and mean %0d", quality, record.tag, (16 * sum) / bits
        ));
    check(low == below && count == bits, $sformatf(
          "QUALITY_LOW and QUALITY_BITS read %0d and %0d, expected %0d and %0d",
          low,
          count,
          below,
          bits
          ));
  endtask

  task stats_reader();
    int addrs[9] = '{
        REG_DIVERGE_COUNT,
        REG_OWNER_SKIP_COUNT,
        REG_HOLD_SKIP_COUNT,
        REG_DISCARD_COUNT,
        REG_ERASED_COUNT,
        REG_CLIP_COUNT,
        REG_SECTOR_COUNT,
        REG_QUALITY,
        REG_QUALITY_LOW
    };
    while (!reader_stop) begin
      int choice = env.prng.range(0, 99);
      if (choice < 50) read_only(addrs[env.prng.range(0, 8)]);
      else if (choice < 65) read_only(UPDATE_COUNT_BASE + 4 * env.prng.range(0, NPAT - 1));
      else if (choice < 80) read_only(SKIP_COUNT_BASE + 4 * env.prng.range(0, NPAT - 1));
      else if (choice < 90) read_only(REG_QUALITY_BITS);
      else read_only(REG_DROPPED_COUNT);
      env.wait_cycles(env.prng.range(0, 30));
    end
  endtask

  // Random controls, and limits that make some updates diverge in three batches of four
  task random_adaptation(int number, output logic [31:0] ctrl, output int low_thresh);
    ctrl = adapt_ctrl(
        env.prng.chance(
            80
        ),
        env.prng.chance(
            80
        ),
        env.prng.range(
            4, 14
        ),
        env.prng.range(
            0, 24
        ),
        env.prng.range(
            0, 16)
    );
    low_thresh = env.prng.range(1, 50);
    random_controls();
    reg_write(REG_ADAPT_CTRL, ctrl);
    reg_write(REG_QUALITY_CTRL, 32'(low_thresh));
    case (number % 4)
      0: set_divergence_limits(P_LIMIT_RESET, VAR_FLOOR_RESET, VAR_CEIL_RESET);
      1: set_divergence_limits(P_LIMIT_RESET, 32'(env.prng.range('h6000, 'h8400)), VAR_CEIL_RESET);
      2:
      set_divergence_limits(INIT_DELTA_RESET + 32'(env.prng.range(0, 'h40000)), VAR_FLOOR_RESET,
                            VAR_CEIL_RESET);
      default:
      set_divergence_limits(P_LIMIT_RESET, VAR_FLOOR_RESET, 32'(env.prng.range('h2000, 'h9000)));
    endcase
  endtask

  // A batch of random sectors from a quiet clear, checked against the counts it must give
  task batch(int number);
    logic [31:0] ctrl;
    int low_thresh;
    bhr_sector plans[$];
    bhr_adapt_counts seen;
    bhr_adapt_counts expected = new();
    longint candidates = 0;
    wait_quiet();
    random_adaptation(number, ctrl, low_thresh);
    clear_stats();
    read_counts(seen);
    check(
        seen.fates() == 0 && seen.diverge == 0 && seen.discard == 0 && seen.dropped == 0 &&
              seen.fw_took == 0 && seen.erased == 0 && seen.clipped == 0 && seen.sectors == 0,
        "every counter reads 0 after a clear with nothing in flight");
    $display("[%0d] batch %0d: ADAPT_CTRL %08h, LOW_THRESH %0d", env.cycle, number, ctrl,
             low_thresh);
    reader_stop = 0;
    fork
      stats_reader();
    join_none
    env.sink.ready_percent = env.prng.range(50, 100);
    for (int count = 0; count < batch_sectors; count++) begin
      bhr_sector sector = env.new_sector(900);
      plans.push_back(sector);
      send(sector);
      if (env.prng.chance(70)) begin
        env.status.push(env.prng.range(0, 15), env.prng.chance(60), env.prng.range(0, 400));
      end
    end
    wait_source_idle();
    wait_outputs();
    reader_stop = 1;
    wait_quiet();
    env.sink.ready_percent = 100;
    read_counts(seen);
    foreach (plans[index]) begin
      sector_events(transfers.by_plan[plans[index].id], ctrl, 0, expected, candidates);
    end
    compare_events($sformatf("batch %0d", number), seen, expected, candidates);
    check_quality(transfers.by_plan[plans[plans.size()-1].id], low_thresh);
  endtask

  // CMD.CLEAR_STATS completing while erased beats are accepted and candidates are checked
  task clear_during_events(int attempt);
    logic [31:0] ctrl = adapt_ctrl(1, 1, 8, 4, 2);
    bhr_sector sector = kind_sector(900, DataRandom, attempt, attempt % 2, 6);
    bhr_sector_record record;
    bhr_apb_item clear;
    bhr_adapt_counts seen;
    bhr_adapt_counts expected = new();
    longint candidates = 0;
    wait_quiet();
    reg_write(REG_ADAPT_CTRL, ctrl);
    bhr_env::erase_bits(sector, 300, 700);
    for (int k = 1100; k < 1300; k += 7) set_sample(sector, k, (k % 2 == 0) ? 127 : -128);
    send(sector);
    wait_first_beat(sector);
    env.wait_cycles(env.prng.range(150, 400));
    clear = env.apb.post(1, 16'(REG_CMD), 32'(1) << CMD_CLEAR_STATS);
    while (!clear.done) @(negedge vif.clk_i);
    wait_quiet();
    read_counts(seen);
    record = transfers.by_plan[sector.id];
    for (int beat = 0; beat < record.beats_in(); beat++) begin
      if (record.accept_cycle[beat] == clear.complete_cycle && (record.erase[2*beat] || record.erase[2*beat+1])) begin
        clear_hits++;
      end
    end
    sector_events(record, ctrl, clear.complete_cycle - 3, expected, candidates);
    compare_events($sformatf("clear in cycle %0d", clear.complete_cycle), seen, expected,
                   candidates);
    env.status.push(attempt, env.prng.chance(50), 0);
  endtask

  // Reset in mid-traffic, with statistics read from the first cycle after it
  task reset_with_reads();
    bhr_apb_item reads[$];
    int addrs[5] = '{
        REG_SECTOR_COUNT,
        REG_QUALITY,
        REG_ERASED_COUNT,
        REG_HOLD_SKIP_COUNT,
        REG_QUALITY_BITS
    };
    send(env.new_sector(900));
    send(env.new_sector(900));
    env.wait_cycles(env.prng.range(300, 900));
    $display("[%0d] reset in mid-traffic", env.cycle);
    @(negedge vif.clk_i);
    vif.rst_ni = 1'b0;
    env.reset_generation++;
    env.reset_released = 0;
    env.source.queue   = {};
    env.wait_cycles(env.prng.range(1, 6));
    vif.rst_ni = 1'b1;
    #1;
    foreach (addrs[index]) reads.push_back(env.apb.post(0, 16'(addrs[index]), '0));
    env.wait_released();
    while (!reads[reads.size()-1].done) @(negedge vif.clk_i);
    check(reads[0].complete_cycle == env.monitor.release_cycle, $sformatf(
          "SECTOR_COUNT read completed in cycle %0d, first allowed %0d",
          reads[0].complete_cycle,
          env.monitor.release_cycle
          ));
    foreach (reads[index]) begin
      check(reads[index].rdata == 0, $sformatf(
            "register %03h reads %08h after reset", addrs[index], reads[index].rdata));
    end
    wait_init_done();
  endtask

  virtual task body();
    attach_log();
    wait_init_done();
    for (int number = 0; number < batches; number++) batch(number);
    for (int attempt = 0; attempt < 8 && clear_hits < 2; attempt++) clear_during_events(attempt);
    $display("[%0d] %0d clears met an erased beat in their cycle", env.cycle, clear_hits);
    check(clear_hits > 0, "a clear in the cycle of an erasure event");
    reset_with_reads();
    batch(batches);
    foreach (totals[name]) $display("totals: %s %0d", name, totals[name]);
    check(
        totals["divergences"] > 0 && totals["skips"] > 0 && totals["owner skips"] > 0 &&
              totals["erased bits"] > 0 && totals["clipped samples"] > 0,
        "divergences, skips, owner skips, erasures and clips all counted");
  endtask
endclass

// Statuses for sectors still in the block fill the queue, then apply in order
class bhr_test_status_queue_full extends bhr_adapt_test;
  int full_cycles;
  bit watch_stop;

  virtual function void configure();
    max_cycles = 200000;
  endfunction

  task watch_ready();
    while (!watch_stop) begin
      @(negedge vif.clk_i);
      #(SAMPLE_DELAY + 1);
      if (vif.rst_ni && vif.status_valid && !vif.status_ready) full_cycles++;
    end
  endtask

  virtual task body();
    // Tags and outcomes in the order sent: the first status of tags 1 and 2 decides
    int tags  [2][6] = '{'{1, 1, 2, 2, 3, 4}, '{2, 1, 2, 1, 3, 4}};
    bit passes[2][6] = '{'{1, 0, 0, 1, 1, 0}, '{1, 0, 0, 1, 1, 0}};
    attach_log();
    wait_init_done();
    enable_adaptation(1, 0);
    for (int round = 0; round < 2; round++) begin
      bhr_sector first = kind_sector(2200, DataNoDoubleOne, 1, 1);
      bhr_sector second = kind_sector(2200, DataNoDoubleZero, 2, 1);
      bhr_bank_image start;
      bhr_bank_image after;
      bhr_adapt_counts prior;
      bhr_adapt_counts now;
      logic [31:0] status_value;
      int most_queued = 0;
      bit decided[int];
      bit outcome[int];
      int changed[int];
      read_image(1, start);
      read_counts(prior);
      full_cycles = 0;
      watch_stop  = 0;
      fork
        watch_ready();
      join_none
      send(first);
      send(second);
      wait_first_beat(second);
      check(transfers.beats_out(first) < first.beats, "statuses sent while both sectors run");
      $display("[%0d] round %0d: six statuses while sectors of tags 1 and 2 are in the block",
               env.cycle, round);
      for (int index = 0; index < 6; index++) begin
        env.status.push(tags[round][index], passes[round][index], 0);
        if (!decided.exists(tags[round][index])) begin
          decided[tags[round][index]] = 1;
          outcome[tags[round][index]] = passes[round][index];
        end
      end
      while (!env.status.idle()) begin
        reg_read(REG_STATUS, status_value);
        if (int'(status_value[3:1]) > most_queued) most_queued = int'(status_value[3:1]);
      end
      wait_quiet();
      watch_stop = 1;
      read_counts(now);
      read_image(1, after);
      $display("[%0d] status_ready low for %0d cycles with a status offered, %0d queued at most",
               env.cycle, full_cycles, most_queued);
      check(full_cycles > 0, "status_ready low on a full queue");
      check(most_queued == STATUS_DEPTH, "STATUS_LEVEL reads a full queue");
      check(now.minus(prior).dropped == 4, "the four statuses after the deciding ones dropped");
      check(after.dirty_count() == 0, "every entry clean afterwards");

      // Entries only one sector can reach follow that tag's first status
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        int tag = 0;
        if (!has_run(pattern, 1) && has_run(pattern, 0)) tag = 1;
        if (!has_run(pattern, 0) && has_run(pattern, 1)) tag = 2;
        if (tag == 0) continue;
        if (!outcome[tag]) begin
          check(after.same_entry(pattern, start) && after.select_bit(pattern) == start.select_bit(
                pattern), $sformatf("entry %0d of failed tag %0d unchanged", pattern, tag));
        end else if (!after.same_entry(pattern, start)) begin
          changed[tag]++;
        end
      end
      for (int tag = 1; tag <= 2; tag++) begin
        if (outcome[tag]) check(changed.exists(tag), $sformatf("tag %0d committed changes", tag));
      end
    end

    // A status accepted in the cycles around its sector's end, three cycles after its last beat
    for (int delay = 1; delay <= 6; delay++) begin
      bhr_sector sector = kind_sector(300, DataRandom, 6, 1);
      bhr_adapt_counts prior;
      bhr_adapt_counts now;
      bhr_bank_image states = new();
      longint last;
      read_counts(prior);
      send(sector);
      while (transfers.beats_out(sector) < sector.beats) wait_until_cycle(env.cycle + 1);
      last = transfers.by_plan[sector.id].out_cycle[sector.beats-1];
      wait_until_cycle(last + delay - 1);
      env.status.push(6, delay % 2, 0);
      wait_quiet();
      read_counts(now);
      read_states(states);
      $display("[%0d] status offered %0d cycles after the last beat: %0d entries of tag 6 left",
               env.cycle, delay, states.owned_count(6));
      check(states.owned_count(6) == 0 && now.minus(prior).dropped == 0, $sformatf(
            "status offered %0d cycles after the last beat applied to its sector", delay));
    end
    read_bank();
  endtask
endclass

// Pick an adaptation or statistics test by name
function automatic bhr_test create_adapt_test(string name);
  case (name)
    "adapt_training_basic": begin
      bhr_test_adapt_training_basic test = new();
      return test;
    end
    "hazard_single_pattern": begin
      bhr_test_hazard_single_pattern test = new();
      return test;
    end
    "fail_after_next_started": begin
      bhr_test_fail_after_next_started test = new();
      return test;
    end
    "two_tags_both_orders": begin
      bhr_test_two_tags_both_orders test = new();
      return test;
    end
    "second_pass_same_tag": begin
      bhr_test_second_pass_same_tag test = new();
      return test;
    end
    "apb_bank_during_adaptation": begin
      bhr_test_apb_bank_during_adaptation test = new();
      return test;
    end
    "init_with_updates_in_flight": begin
      bhr_test_init_with_updates_in_flight test = new();
      return test;
    end
    "divergence_clean_and_dirty": begin
      bhr_test_divergence_clean_and_dirty test = new();
      return test;
    end
    "fail_then_field_write": begin
      bhr_test_fail_then_field_write test = new();
      return test;
    end
    "margin_63": begin
      bhr_test_margin_63 test = new();
      return test;
    end
    "decoder_latency_statuses": begin
      bhr_test_decoder_latency_statuses test = new();
      return test;
    end
    "reset_mid_adaptation": begin
      bhr_test_reset_mid_adaptation test = new();
      return test;
    end
    "erasure_burst_bank": begin
      bhr_test_erasure_burst_bank test = new();
      return test;
    end
    "stats_random": begin
      bhr_test_stats_random test = new();
      return test;
    end
    "status_queue_full": begin
      bhr_test_status_queue_full test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
