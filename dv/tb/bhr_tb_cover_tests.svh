// Cover point tests

// Every number of windows ahead of a held output when it blocks the input
// Behind a first sector of one window, a held output lets one more sector in and blocks the
// first beat of the sector after it, so the second sector's length sets the windows ahead.
class bhr_test_buffers_ahead extends bhr_test;
  localparam int TrainSectors = 4;

  int lengths[$] = '{1, 40, 100, 135, 170, 200, 300};

  virtual function void configure();
    max_cycles = 100000 + 20000 * lengths.size();
  endfunction

  virtual task body();
    int reached[int];
    wait_init_done();
    program_realistic_bank(1);
    foreach (lengths[index]) begin
      int blocked_before = env.coverage.blocked_long_stalls;
      int ahead = -1;

      // Hold the output until it has stalled past the monitor's long-stall mark
      env.sink.hold = 1;
      send(env.fixed_sector(WIN_BEATS));
      while (env.monitor.stall_run <= 64) @(negedge vif.clk_i);

      // Offer sectors until the input has been blocked for 64 cycles
      for (int count = 0; count < TrainSectors; count++) begin
        send(env.fixed_sector(lengths[index], ERASE_NONE, APRI_RANDOM));
      end
      while (env.coverage.blocked_long_stalls == blocked_before && !env.source.idle()) begin
        @(negedge vif.clk_i);
      end
      if (env.coverage.blocked_long_stalls > blocked_before) begin
        ahead = env.coverage.windows_ahead;
        reached[ahead>8?8 : ahead]++;
      end
      $display("[%0d] sectors of %0d beats: %0d beats in, %0d out, %0d windows ahead when blocked",
               env.cycle, lengths[index], env.scoreboard.beats_in, env.scoreboard.beats_out, ahead);

      // Release the output and let every sector leave
      env.sink.hold = 0;
      wait_source_idle();
      wait_outputs();
    end

    require(reached.exists(0) || reached.exists(1) || reached.exists(2) || reached.exists(3),
            "at most three windows ahead while blocked");
    for (int ahead = 4; ahead <= 8; ahead++) begin
      require(reached.exists(ahead), $sformatf("%0d windows ahead while blocked", ahead));
    end
  endtask
endclass

// APB writes to the read-only quality registers, before and after a sector is captured
class bhr_test_quality_writes extends bhr_test;
  int addrs[3] = '{REG_QUALITY, REG_QUALITY_LOW, REG_QUALITY_BITS};

  // Write every quality register once with random data and strobes, and count the writes
  task write_quality(string when);
    int earlier = env.coverage.addr_classes[int'(ADDR_QUALITY)];
    int seen;
    foreach (addrs[index]) begin
      logic [3:0] strb = (index == 0) ? 4'hF : 4'(env.prng.range(0, 15));
      reg_write(addrs[index], 32'(env.prng.next()), strb);
    end
    env.wait_cycles(2);
    seen = env.coverage.addr_classes[int'(ADDR_QUALITY)] - earlier;
    $display("[%0d] %s: %0d writes to the quality registers", env.cycle, when, seen);
    require(seen == $size(addrs), $sformatf(
            "%0d writes to the quality registers %s", $size(addrs), when));
  endtask

  task read_quality();
    foreach (addrs[index]) read_only(addrs[index]);
  endtask

  virtual task body();
    wait_init_done();

    // Write the registers before any sector is captured
    read_quality();
    write_quality("before the first sector");
    read_quality();

    // Capture a few sectors and write the registers between them
    for (int round = 0; round < 3; round++) begin
      send(env.fixed_sector(WIN_BEATS * (round + 1) + round, ERASE_RANDOM, APRI_RANDOM));
      wait_quiet();
      read_quality();
      write_quality($sformatf("after sector %0d", round));
      read_quality();
    end

    // Write them while a sector passes
    send(env.fixed_sector(4 * WIN_BEATS));
    while (env.source.idle()) @(negedge vif.clk_i);
    write_quality("while a sector passes");
    wait_quiet();
    read_quality();
  endtask
endclass

// CMD.CLEAR_STATS completing a few cycles after one erased beat
// An event four cycles before the clear completes is cleared, and one up to three cycles
// before it is kept. The clear is posted later in every round to land on both sides.
class bhr_test_clear_meeting_sides extends bhr_test;
  localparam int ErasedBeat = 1;
  localparam int Delays = 8;

  virtual task body();
    int kinds[4];
    wait_init_done();
    for (int round = 0; round < 2 * Delays; round++) begin
      int delay = round % Delays;
      int cleared_before = env.coverage.clear_meetings[0];
      int kept_before = env.coverage.clear_meetings[1];
      int kind;
      longint offset;
      bhr_sector sector = env.fixed_sector(3);
      bhr_sector_record record;
      bhr_apb_item clear;

      // Erase both bits of one beat and wait for it to be accepted
      bhr_env::erase_bits(sector, 2 * ErasedBeat, 2);
      send(sector);
      while (env.scoreboard.open_record == null || env.scoreboard.open_record.plan != sector ||
             env.scoreboard.open_record.beats_in() <= ErasedBeat) begin
        @(negedge vif.clk_i);
      end
      record = env.scoreboard.open_record;

      // Post the clear after a delay that grows with the round
      env.wait_cycles(delay);
      clear = env.apb.post(1, 16'(REG_CMD), 32'(1) << CMD_CLEAR_STATS);
      while (!clear.done) @(negedge vif.clk_i);
      offset = clear.complete_cycle - record.accept_cycle[ErasedBeat];

      // Let the model replay the clear, then compare every counter with it
      wait_quiet();
      kind = (env.coverage.clear_meetings[0] - cleared_before) +
          2 * (env.coverage.clear_meetings[1] - kept_before);
      kinds[kind]++;
      $display("[%0d] clear %0d cycles after the erased beat: kind %0d", env.cycle, offset, kind);
      read_statistics();
    end

    $display("clears meeting no event %0d, cleared only %0d, kept only %0d, both %0d", kinds[0],
             kinds[1], kinds[2], kinds[3]);
    require(kinds[1] > 0, "a clear meeting an event only on the cleared side");
    require(kinds[2] > 0, "a clear meeting an event only on the kept side");
  endtask
endclass

// Pick a cover point test by name
function automatic bhr_test create_cover_test(string name);
  case (name)
    "buffers_ahead": begin
      bhr_test_buffers_ahead test = new();
      return test;
    end
    "quality_writes": begin
      bhr_test_quality_writes test = new();
      return test;
    end
    "clear_meeting_sides": begin
      bhr_test_clear_meeting_sides test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
