// Tests added by the mutation probe

// Entry states and STATUS read back to back through the pass that follows each reset
class bhr_test_reset_pass_reads extends bhr_adapt_test;
  // APB reads posted at each reset, about three cycles apiece, which spans the 66-cycle pass
  localparam int Reads = 26;

  virtual function void configure();
    max_cycles = 200000;
  endfunction

  // Reset for a few cycles, then queue the reads so that the first completes in the first cycle
  task reset_and_read(int round);
    bhr_apb_item reads[$];
    int hold = env.prng.range(1, 8);
    int states = 0;
    int busy = 0;
    env.source.queue = {};
    @(negedge vif.clk_i);
    vif.rst_ni = 1'b0;
    env.reset_generation++;
    env.reset_released = 0;
    env.wait_cycles(hold);
    vif.rst_ni = 1'b1;
    #1;
    for (int index = 0; index < Reads; index++) begin
      int pattern = (5 * index + 11 * round) % NPAT;
      int addr = index % 3 == 2 ? REG_STATUS : ENTRY_STATE_BASE + 4 * pattern;
      reads.push_back(env.apb.post(0, 16'(addr), '0));
    end
    env.wait_released();

    // Check each read against the reset rules as it completes
    foreach (reads[index]) begin
      while (!reads[index].done) @(negedge vif.clk_i);
      if (reads[index].addr == 16'(REG_STATUS)) begin
        if (reads[index].rdata[0]) begin
          busy++;
          check(!reads[index].rdata[4], $sformatf(
                "STATUS in cycle %0d shows INIT_DONE during the pass after reset",
                reads[index].complete_cycle
                ));
        end
      end else begin
        states++;
        check(reads[index].rdata == 32'h4, $sformatf(
              "ENTRY_STATE at %04h reads %08h in cycle %0d of the pass after reset",
              reads[index].addr,
              reads[index].rdata,
              reads[index].complete_cycle
              ));
      end
    end
    check(reads[0].complete_cycle == env.monitor.release_cycle, $sformatf(
          "first read after reset completed in cycle %0d, first allowed %0d",
          reads[0].complete_cycle,
          env.monitor.release_cycle
          ));
    require(busy > 0, "STATUS read with INIT_BUSY set");
    $display("[%0d] reset %0d: %0d entry states and %0d busy STATUS reads in the pass", env.cycle,
             round, states, busy);
  endtask

  virtual task body();
    attach_log();
    wait_init_done();

    // Reset from idle, with every entry clean
    reset_and_read(0);
    wait_init_done();

    // Leave entries selected, dirty and owned by sectors, then reset in mid-sector
    for (int round = 1; round < 3; round++) begin
      bhr_sector running = kind_sector(1500, DataRandom, round, 1);
      bhr_bank_image states = new();
      enable_adaptation(1, 1);
      send(kind_sector(400, DataRandom, 3, 1));
      wait_quiet();
      env.status.push(3, 1, 0);
      wait_quiet();
      send(running);
      wait_transfers(running, 600);
      read_states(states);
      require(states.dirty_count() > 0, "dirty entries before the reset");
      reset_and_read(round);
      wait_init_done();
      wait_quiet();
    end
  endtask
endclass

// CMD.INIT over a bank of which only some entries are dirty and owned by a sector
class bhr_test_init_partial_discard extends bhr_adapt_test;
  virtual function void configure();
    max_cycles = 200000;
  endfunction

  virtual task body();
    attach_log();
    wait_init_done();
    enable_adaptation(1, 0);
    for (int round = 0; round < 3; round++) begin
      bhr_bank_image states = new();
      bhr_adapt_counts prior;
      bhr_adapt_counts now;
      int dirty;

      // Confine the sector to some of the patterns, or keep it short
      case (round)
        0: send(kind_sector(600, DataNoDoubleOne, 5, 1));
        1: send(kind_sector(20, DataRandom, 6, 1));
        default: send(kind_sector(600, DataNoDoubleZero, 7, 1));
      endcase
      wait_quiet();
      read_counts(prior);
      read_states(states);
      dirty = states.dirty_count();
      require(dirty > 0 && dirty < NPAT, "some but not all entries dirty before the pass");

      // Discard them with a pass, with nothing in flight
      $display("[%0d] CMD.INIT with %0d entries dirty", env.cycle, dirty);
      reg_write(REG_CMD, 32'h1);
      wait_init_done();
      wait_quiet();
      read_counts(now);
      check(now.minus(prior).discard == dirty, $sformatf(
            "DISCARD_COUNT moved by %0d for %0d dirty entries", now.minus(prior).discard, dirty));
    end
  endtask
endclass

// A sector of one and a bit windows from idle, a short sector, then one of the same parity
// Both lanes then start the last two slots of the first sector together, so the third sector's
// first beat waits for the snapshot to retire rather than for the ring. The controls and the bank
// change while the first sector runs, so a snapshot taken early shows in its last LLRs.
class bhr_test_snapshot_reuse extends bhr_test;
  localparam int Rounds = 16;

  virtual function void configure();
    max_cycles = 300000;
  endfunction

  virtual task body();
    int scales[2][2] = '{'{512, 24}, '{1536, 96}};
    int changed = 0;
    wait_init_done();
    program_realistic_bank(1);
    set_controls(0, scales[0][0], scales[0][1]);

    for (int round = 0; round < Rounds; round++) begin
      int length = WIN_BEATS + 1 + 3 * (round % 4);
      bhr_sector leading = env.fixed_sector(length);
      bhr_sector between = env.fixed_sector(1 + (round / 4) % 2);
      bhr_sector following = env.fixed_sector(2 * WIN_BEATS);
      int beats_before;
      longint written;

      // Stage a new bank in the shadow copy and let both lanes run idle
      program_realistic_bank(0);
      env.wait_cycles(4 * bhr_pkg::SLOT_CYCLES);
      $display("[%0d] round %0d: %0d beats, %0d beats, then sector %0d", env.cycle, round, length,
               between.fixed_beats, following.id);

      // Change the controls and commit once the leading sector has its snapshot
      beats_before = env.scoreboard.beats_in;
      send(leading);
      send(between);
      send(following);
      while (env.scoreboard.beats_in == beats_before) @(negedge vif.clk_i);
      set_controls(round % 2, scales[(round+1)%2][0], scales[(round+1)%2][1]);
      reg_write(REG_CMD, 32'h2);
      written = env.cycle;
      wait_source_idle();
      wait_outputs();

      // Count the rounds in which the following sector started after the changes
      if (env.scoreboard.sector_first_in.exists(following.id)) begin
        if (env.scoreboard.sector_first_in[following.id] > written) changed++;
      end
    end
    require(changed == Rounds, "controls and bank changed before every following sector");
  endtask
endclass

function automatic bhr_test create_probe_test(string name);
  case (name)
    "reset_pass_reads": begin
      bhr_test_reset_pass_reads test = new();
      return test;
    end
    "init_partial_discard": begin
      bhr_test_init_partial_discard test = new();
      return test;
    end
    "snapshot_reuse": begin
      bhr_test_snapshot_reuse test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
