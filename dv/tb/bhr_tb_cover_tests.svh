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

// Pick a cover point test by name, or else an adaptation test
function automatic bhr_test create_cover_test(string name);
  case (name)
    "buffers_ahead": begin
      bhr_test_buffers_ahead test = new();
      return test;
    end
    default: return create_adapt_test(name);
  endcase
endfunction
