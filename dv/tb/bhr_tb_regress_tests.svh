// All-features random regression

// Every feature at once, in phases of random sectors between quiet points
class bhr_test_regress extends bhr_test_stats_random;
  int sectors = 100;
  int full_sectors = 3;
  int resets = -1;

  // Phase state
  bit traffic_stop;
  int traffic_running;
  bit decoder_done;
  bit no_commit;
  int inits_left;
  int clears_left;
  int traffic_percent;
  int traffic_gap;
  longint last_clear;
  bhr_int3_t tag_pool;
  int pool_size;

  // Counts of what the run reached, printed at the end
  int reached[string];

  virtual function void configure();
    void'($value$plusargs("SECTORS=%d", sectors));
    void'($value$plusargs("FULL=%d", full_sectors));
    if (!$value$plusargs("RESETS=%d", resets)) resets = -1;
    max_cycles = 400000 + 4000 * sectors + 30000 * full_sectors;
  endfunction

  function void note(string what, int count = 1);
    if (!reached.exists(what)) reached[what] = 0;
    reached[what] += count;
  endfunction

  // Sector drawing
  function int pool_tag();
    return tag_pool[env.prng.range(0, pool_size-1)];
  endfunction

  function bhr_sector draw_sector(int beats_limit, int apri_choice);
    bhr_sector sector = new();
    sector.id = env.next_sector_id++;
    sector.max_beats = beats_limit;
    sector.target = env.current_target();
    sector.apri_choice = apri_choice;
    sector.srandom(env.prng.next());
    if (!sector.randomize()) env.scoreboard.error("sector randomization failed");
    return sector;
  endfunction

  // Mostly short and medium sectors, some long ones, and full-length ones where asked
  function bhr_sector regress_sector(bit full, bit one_beat);
    bhr_sector sector;
    int size = env.prng.range(0, 99);
    int apri = env.prng.chance(12) ? int'(APRI_EXTREME) : -1;
    bit training = env.prng.chance(50);
    if (one_beat) begin
      sector = env.fixed_sector(1);
    end else if (full) begin
      erase_kind_e erase = erase_kind_e'(env.prng.range(0, 5));
      apri_kind_e  apri_kind = apri_kind_e'((apri < 0) ? env.prng.range(0, 3) : apri);
      noise_kind_e noise = training ? NOISE_MID : NOISE_LOW;
      sector = env.fixed_sector(MAX_SECTOR_BEATS, erase, apri_kind, GAP_NONE, noise);
    end else if (size < 12) begin
      sector = draw_sector(WIN_BEATS - 1, apri);
    end else if (size < 75) begin
      sector = draw_sector(1000, apri);
    end else begin
      sector = draw_sector(4000, apri);
    end
    bhr_env::set_tag(sector, pool_tag(), training);

    // Bursts across a window boundary and over the sector end
    if (sector.bits() > WIN_BITS && env.prng.chance(full ? 100 : 20)) begin
      int boundary = WIN_BITS * env.prng.range(1, (sector.bits() - 1) / WIN_BITS);
      int length = full ? 512 : env.prng.range(2, 600);
      bhr_env::erase_bits(sector, boundary - env.prng.range(1, length - 1), length);
      note("bursts across a window boundary");
    end
    if (env.prng.chance(10)) begin
      int length = env.prng.range(1, 200);
      bhr_env::erase_bits(sector, sector.bits() - length + env.prng.range(0, 1), length);
      note("bursts over the sector end");
    end

    // Wrong known bits, and tag or training changes inside the sector
    if (training && env.prng.chance(10)) begin
      for (int count = 0; count < 20; count++) begin
        int beat = env.prng.range(0, sector.beats - 1);
        int lane = env.prng.range(0, 1);
        sector.tuser[beat][2+lane] = !sector.tuser[beat][2+lane];
      end
    end
    if (sector.beats > 8 && env.prng.chance(4)) begin
      int beat = env.prng.range(1, sector.beats - 1);
      if (env.prng.chance(50)) sector.tuser[beat][8:5] = sector.tuser[beat][8:5] + 1;
      else sector.tuser[beat][4] = !sector.tuser[beat][4];
      note("framing changes");
    end
    return sector;
  endfunction

  // Field values near a working bank, sometimes any bit pattern
  function logic [31:0] regress_field(int pattern, int field);
    if (env.prng.chance(30)) return random_field(field);
    case (field)
      FIELD_T1, FIELD_T2: return 32'(env.prng.range(-(1 << 20), 1 << 20));
      FIELD_VAR: return 32'(env.prng.range(256 * 4, 256 * 600));
      FIELD_P11, FIELD_P22: return 32'(env.prng.range(1 << 22, 1 << 27));
      FIELD_P12: return 32'(env.prng.range(-(1 << 20), 1 << 20));
      default: begin
        int level = 0;
        for (int tap = 0; tap < 3; tap++) begin
          int symbol = bhr_bank_model::symbol(pattern, field - FIELD_M0 + tap);
          level += env.current_target_tap(tap) * symbol;
        end
        return 32'(level * 16384 + env.prng.range(-30000, 30000));
      end
    endcase
  endfunction

  function logic [31:0] regress_adapt_ctrl();
    int forget = env.prng.chance(10) ? env.prng.range(0, 15) : env.prng.range(6, 12);
    int margin = env.prng.chance(15) ? env.prng.range(17, 63) : env.prng.range(0, 16);
    int threshold = env.prng.range(0, 40);
    return adapt_ctrl(env.prng.chance(85), env.prng.chance(75), forget, threshold, margin);
  endfunction

  function logic [3:0] random_strobe();
    return env.prng.chance(75) ? 4'hF : 4'(env.prng.range(0, 15));
  endfunction

  // Command write, noting the clears, commits and passes it issues
  task command(logic [31:0] bits, logic [3:0] strobe = 4'hF);
    bhr_apb_item item = env.apb.post(1, 16'(REG_CMD), bits, strobe);
    while (!item.done) @(negedge vif.clk_i);
    if (!strobe[0]) return;
    if (bits[CMD_CLEAR_STATS]) begin
      last_clear = item.complete_cycle;
      note("clears during sectors");
    end
    if (bits[CMD_INIT]) note("initialization passes during sectors");
    if (bits[CMD_FW_COMMIT] || bits[CMD_FW_DISCARD]) note("firmware commits and discards");
  endtask

  // APB traffic while sectors run
  task regress_traffic();
    traffic_running++;
    while (!traffic_stop) begin
      int choice = env.prng.range(0, 99);
      int pattern = env.prng.range(0, NPAT - 1);
      int field = env.prng.range(0, NUM_FIELDS - 1);
      if (!env.prng.chance(traffic_percent)) begin
        env.wait_cycles(env.prng.range(1, traffic_gap));
      end else if (choice < 22) begin
        reg_write(shadow_addr(pattern, field), regress_field(pattern, field), random_strobe());
        note("shadow writes during sectors");
      end else if (choice < 32) begin
        read_only(shadow_addr(pattern, field));
      end else if (choice < 39) begin
        read_only(active_addr(pattern, field));
      end else if (choice < 43) begin
        read_only(ENTRY_STATE_BASE + 4 * pattern);
      end else if (choice < 48) begin
        read_only(4 * env.prng.range(0, 26));
      end else if (choice < 51) begin
        read_only((env.prng.chance(50) ? UPDATE_COUNT_BASE : SKIP_COUNT_BASE) + 4 * pattern);
      end else if (choice < 53) begin
        reg_write(REG_ADAPT_CTRL, regress_adapt_ctrl(), random_strobe());
        note("adaptation control writes during sectors");
      end else if (choice < 58) begin
        int limit = env.prng.range(0, 3);
        bit reset_value = env.prng.chance(50);
        if (limit == 0) begin
          logic [31:0] tight = INIT_DELTA_RESET + 32'(env.prng.range(0, 'h80000));
          reg_write(REG_P_LIMIT, reset_value ? P_LIMIT_RESET : tight);
        end else if (limit == 1) begin
          logic [31:0] floor_value = 32'(env.prng.range('h100, 'h8000));
          reg_write(REG_VAR_FLOOR, reset_value ? VAR_FLOOR_RESET : floor_value);
        end else if (limit == 2) begin
          logic [31:0] ceil_value = 32'(env.prng.range('h2000, 'h40000));
          reg_write(REG_VAR_CEIL, reset_value ? VAR_CEIL_RESET : ceil_value);
        end else begin
          reg_write(REG_INIT_DELTA, 32'(env.prng.range(1 << 22, 1 << 27)));
        end
        note("divergence limit writes during sectors");
      end else if (choice < 61) begin
        random_controls();
      end else if (choice < 63) begin
        reg_write(REG_QUALITY_CTRL, 32'(env.prng.range(0, 63)), random_strobe());
      end else if (choice < 67) begin
        if (!no_commit || env.prng.chance(50)) begin
          command(no_commit ? 32'h4 : 32'(env.prng.range(1, 3)) << 1, random_strobe());
        end
      end else if (choice < 69 && clears_left > 0) begin
        clears_left--;
        command(32'(1) << CMD_CLEAR_STATS);
      end else if (choice < 70 && inits_left > 0 && !no_commit) begin
        inits_left--;
        if (env.prng.chance(50)) begin
          reg_write(REG_PR_TARGET, {
                    8'h00,
                    8'(env.prng.range(8, 24)),
                    8'(env.prng.range(20, 40)),
                    8'(env.prng.range(8, 24))
                    });
          reg_write(REG_INIT_VAR, 32'(env.prng.range(256 * 20, 256 * 400)));
        end
        command(env.prng.chance(70) ? 32'h1 : 32'(env.prng.range(1, 7)) << 1 | 32'h1);

        // Restart the pass while it runs
        if (env.prng.chance(20)) begin
          env.wait_cycles(env.prng.range(0, 120));
          command(32'h1);
          note("initialization passes written again within 120 cycles");
        end
      end else if (choice < 72) begin
        reg_write(REG_ERROR, 32'(env.prng.range(0, 15)), random_strobe());
      end else if (choice < 73) begin
        int holes[4] = '{'h06C, 'h0FC, 'h2080, 'h1024};
        if (env.prng.chance(50)) reg_write(holes[env.prng.range(0, 3)], 32'(env.prng.next()));
        else reg_write(active_addr(pattern, field), 32'(env.prng.next()));
      end else begin
        env.wait_cycles(env.prng.range(1, 80));
      end
    end
    traffic_running--;
  endtask

  // Output stalls from one cycle to several thousand, mostly started mid-window
  function int stall_length(bit long_one);
    int draw = env.prng.range(0, 99);
    if (long_one || draw < 6) return env.prng.range(1024, 6000);
    if (draw < 30) return 1;
    if (draw < 55) return env.prng.range(2, 15);
    if (draw < 80) return env.prng.range(16, 255);
    return env.prng.range(256, 1023);
  endfunction

  // Make every stall a long one until the monitor has seen one
  task stall_scheduler();
    traffic_running++;
    while (!traffic_stop) begin
      bit long_one = env.coverage.stalls_by_length[4] + env.coverage.stalls_by_length[5] == 0;
      int target = env.scoreboard.beats_out + env.prng.range(WIN_BEATS, 4 * WIN_BEATS);
      if (env.prng.chance(80)) begin
        target = target - target % WIN_BEATS + env.prng.range(1, WIN_BEATS - 2);
      end
      env.sink.stall_cycles = stall_length(long_one);
      env.sink.stall_after_beats = target;
      while (env.sink.stall_after_beats >= 0 && !traffic_stop) @(negedge vif.clk_i);
      while (env.sink.stall_left > 0) @(negedge vif.clk_i);
      repeat (env.prng.range(50, 2000)) if (!traffic_stop) @(negedge vif.clk_i);
    end
    env.sink.stall_after_beats = -1;
    traffic_running--;
  endtask

  // Wait for transfers of a sector, or for a reset that cut it
  task await_transfers(bhr_sector plan, int count, int generation);
    forever begin
      if (transfers.beats_out(plan) >= count || env.reset_generation != generation) break;
      @(negedge vif.clk_i);
    end
  endtask

  // Decoder: statuses in sector order at random latencies
  task decoder(bhr_sector plans[$], bit all_fail);
    int generation = env.reset_generation;
    for (int index = 0; index < plans.size(); index++) begin
      bhr_sector plan = plans[index];
      bhr_sector next = (index + 1 < plans.size()) ? plans[index+1] : null;
      int choice = env.prng.range(0, 99);
      bit pass = !all_fail && env.prng.chance(65);
      if (choice < 8) begin
        note("sectors left without a status");
        continue;
      end
      if (choice < 25 || (index == 0 && plan.beats > 200)) begin
        // Early, while the sector is still in the block, sometimes filling the queue behind it
        await_transfers(plan, env.prng.range(1, plan.beats / 4 + 1), generation);
        env.status.push(plan.tag, pass, 0);
        note("statuses sent before their sector ended");
        if (plan.beats > 200 && env.prng.chance(index == 0 ? 100 : 30)) begin
          for (int count = 0; count < 5; count++) begin
            env.status.push(pool_tag(), !all_fail && env.prng.chance(50), 0);
          end
          note("status bursts behind a waiting status");
        end
      end else if (choice < 50 && next != null) begin
        // Mostly a fail, once the next sector has begun adapting
        await_transfers(plan, plan.beats, generation);
        await_transfers(next, env.prng.range(1, (next.beats < 400) ? next.beats : 400), generation);
        pass = !all_fail && env.prng.chance(25);
        env.status.push(plan.tag, pass, 0);
        if (!pass) note("fails after the next sector began");
      end else begin
        int delay = env.prng.chance(70) ? env.prng.range(0, 300) : env.prng.range(300, 4000);
        await_transfers(plan, plan.beats, generation);
        env.status.push(plan.tag, pass, delay);
      end
      if (env.prng.chance(10)) begin
        env.status.push(plan.tag, !all_fail && env.prng.chance(50), env.prng.range(0, 50));
        note("repeated statuses");
      end
    end
    wait_statuses();
    decoder_done = 1;
  endtask

  // Reset once a given number of beats has left in this phase
  task reset_during(int beats_out);
    while (env.scoreboard.beats_out < beats_out && !env.source.idle()) @(negedge vif.clk_i);

    // Sometimes reset during an initialization pass
    if (env.prng.chance(30)) begin
      bhr_apb_item init = env.apb.post(1, 16'(REG_CMD), 32'h1);
      while (!init.done) @(negedge vif.clk_i);
      env.wait_cycles(env.prng.range(0, 110));
      note("resets during an initialization pass");
    end
    $display("[%0d] reset in mid-traffic (%0d beats in, %0d out, %0d statuses queued)", env.cycle,
             env.scoreboard.beats_in, env.scoreboard.beats_out, env.status.queue.size());
    env.apply_reset(env.prng.range(1, 12));
    env.wait_released();
    note("resets in mid-traffic");

    // Adaptation is off after reset until it is enabled again
    reg_write(REG_ADAPT_CTRL, regress_adapt_ctrl());
  endtask

  // Both windows, entry states and every statistic, each compared with the model
  task quiet_point(output bhr_bank_image active, output bhr_adapt_counts counts);
    bhr_bank_image shadow;
    wait_quiet();
    read_only(REG_STATUS);
    read_only(REG_ERROR);
    read_image(0, shadow);
    read_image(1, active);
    read_counts(counts);
  endtask

  task phase(int number, int count, bit full_flags[$], bit reset_here);
    bhr_sector plans[$];
    bhr_bank_image opening;
    bhr_bank_image closing;
    bhr_adapt_counts seen;
    bhr_adapt_counts expected = new();
    longint candidates = 0;
    logic [31:0] ctrl;
    int low_thresh;
    int total_beats = 0;
    longint first_out = env.scoreboard.beats_out;
    bit all_fail = env.prng.chance(20) && !reset_here;

    // Controls, limits and the sink for this phase
    for (int index = 0; index < 3; index++) tag_pool[index] = env.prng.range(0, 15);
    pool_size = env.prng.range(1, 3);
    random_adaptation(number, ctrl, low_thresh);
    if (env.prng.chance(25)) set_controls(env.prng.chance(50), env.prng.chance(50) ? 4095 : 0, 255);
    env.sink.ready_percent = env.prng.range(40, 100);
    env.sink.long_stall_per_mille = env.prng.range(0, 1);
    env.sink.long_stall_min = 1;
    env.sink.long_stall_max = 3000;
    no_commit = all_fail;
    inits_left = env.prng.chance(40) ? 1 : 0;
    clears_left = env.prng.range(0, 2);
    traffic_percent = env.prng.range(20, 90);
    traffic_gap = env.prng.chance(50) ? 40 : 600;
    read_image(1, opening);
    command(32'(1) << CMD_CLEAR_STATS);
    $display("[%0d] phase %0d: %0d sectors, ADAPT_CTRL %08h, %0d tags, ready %0d%%, APB %0d%%%s%s",
             env.cycle, number, count, ctrl, pool_size, env.sink.ready_percent, traffic_percent,
             all_fail ? ", every status a fail" : "", reset_here ? ", with a reset" : "");

    // Sectors, then the decoder, traffic and stalls alongside
    for (int index = 0; index < count; index++) begin
      bhr_sector sector = regress_sector(full_flags[index], number == 0 && index == 1);
      plans.push_back(sector);
      total_beats += sector.beats;
      if (full_flags[index]) begin
        note(reset_here ? "full-length sectors in a phase with a reset" : "full-length sectors");
      end
    end
    traffic_stop = 0;
    decoder_done = 0;
    fork
      regress_traffic();
      stall_scheduler();
      decoder(plans, all_fail);
    join_none
    foreach (plans[index]) send(plans[index]);
    if (reset_here) reset_during(first_out + env.prng.range(total_beats / 5, total_beats * 4 / 5));
    wait_source_idle();
    while (!decoder_done) @(negedge vif.clk_i);
    traffic_stop = 1;
    while (traffic_running > 0) @(negedge vif.clk_i);
    wait_outputs();

    // Quiet point
    quiet_point(closing, seen);
    if (reset_here) return;
    foreach (plans[index]) begin
      bhr_sector_record record = transfers.by_plan[plans[index].id];
      sector_events(record, ctrl_of(record), last_clear - 3, expected, candidates);
    end
    compare_events($sformatf("phase %0d", number), seen, expected, candidates);
    begin
      bhr_sector_record last = transfers.by_plan[plans[plans.size()-1].id];
      check_quality(last, last.ctl.low_thresh);
    end
    if (all_fail) begin
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        bit same = closing.same_entry(
            pattern, opening
        ) && closing.select_bit(
            pattern
        ) == opening.select_bit(
            pattern
        );
        check(same, $sformatf(
              "phase %0d: committed entry %0d unchanged when every status failed", number, pattern
              ));
      end
      note("phases with every status a fail");
    end
  endtask

  // ADAPT_CTRL as a sector captured it
  static function logic [31:0] ctrl_of(bhr_sector_record record);
    adapt_ctl_t ctl = record.ctl;
    return adapt_ctrl(ctl.train_en, ctl.dd_en, ctl.forget_k, ctl.threshold, ctl.margin);
  endfunction

  virtual task body();
    bit full_at[int];
    bit reset_at[int];
    int sent = 0;
    int number = 0;
    attach_log();
    wait_init_done();
    if (resets < 0) resets = env.prng.chance(40) ? env.prng.range(1, 3) : 0;
    $display("[%0d] regression: %0d sectors, %0d of full length, %0d resets", env.cycle, sectors,
             full_sectors, resets);
    while (full_at.size() < full_sectors && full_at.size() < sectors) begin
      full_at[env.prng.range(0, sectors-1)] = 1;
    end
    while (reset_at.size() < resets && reset_at.size() < sectors) begin
      reset_at[env.prng.range(sectors/5, sectors-1)] = 1;
    end
    program_realistic_bank(1);

    while (sent < sectors) begin
      int count = env.prng.range(6, 14);
      bit flags[$];
      bit reset_here = 0;
      if (count > sectors - sent) count = sectors - sent;
      for (int index = 0; index < count; index++) begin
        flags.push_back(full_at.exists(sent + index));
        if (reset_at.exists(sent + index)) reset_here = 1;
      end
      phase(number, count, flags, reset_here);
      sent += count;
      number++;
    end

    // Corners that the run builds on purpose
    foreach (reached[what]) $display("regression: %s %0d", what, reached[what]);
    require(env.coverage.sectors_by_class[0] > 0, "a one-beat sector");
    require(!reached.exists("full-length sectors") || env.coverage.sectors_by_class[4] > 0,
            "a full-length sector");
    require(env.coverage.erase_places[4] > 0 && env.coverage.erase_places[3] > 0,
            "erasures across a window boundary and at the sector end");
    require(env.coverage.apri_extremes[0] > 0 && env.coverage.apri_extremes[1] > 0,
            "a-priori LLRs at both extremes");
    require(env.coverage.stalls_by_length[4] + env.coverage.stalls_by_length[5] > 0,
            "an output stall of over 1,024 cycles");
    require(env.coverage.status_full_seen > 0, "a full status queue");
    require(reached.exists("fails after the next sector began"),
            "a fail after the next sector began");
    require(resets == 0 || reached.exists("resets in mid-traffic"), "a reset in mid-traffic");
  endtask
endclass

// Pick a regression test by name
function automatic bhr_test create_regress_test(string name);
  case (name)
    "regress": begin
      bhr_test_regress test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
