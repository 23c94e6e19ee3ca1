// Joint FIR and LMS test

package jeq_fir_lms_tb_pkg;

  import bhr_jeq_pkg::*;
  import jeq_fir_lms_model_pkg::*;

  // One sector as driven
  class fir_lms_sector;
    int number;
    int slot;
    settings_t settings;
    int groups;
    int u1[];
    int u2[];
    int err[];
    bit data[];
    bit acq[];
    int gap[];
    jeq_end_t end_state;
  endclass

  // Expected record of the FIR output
  typedef struct {
    int sector;
    jeq_hdr_t hdr;
    int y[LANES];
    int out[LANES];
    jeq_end_t end_state;
  } expect_t;

  // Error record waiting for its cycle
  typedef struct {
    int cycle;
    jeq_lms_err_t record;
  } err_slot_t;

  covergroup sector_cg with function sample (
      int groups, int mu, bit freeze, bit held, bit captured
  );
    groups_cp: coverpoint groups {
      bins none = {0};
      bins no_update = {[1 : DELAY_LMS]};
      bins updates = {[DELAY_LMS + 1 : 100]};
      bins long_run = {[101 : $]};
    }
    mu_cp: coverpoint mu {
      bins zero = {0}; bins fast = {[1 : 7]}; bins usual = {[8 : 15]}; bins slow = {[16 : 31]};
    }
    freeze_cp: coverpoint freeze;
    held_cp: coverpoint held;
    captured_cp: coverpoint captured;
    groups_captured_cross: cross groups_cp, captured_cp;
  endgroup

  // Driver, model and checker of one test
  class fir_lms_test;
    localparam int ReportLimit = 20;
    localparam int DrainCycles = 200;
    localparam int ResetCycles = 4;
    localparam int ProgressSectors = 50;
    localparam int TakeAhead = 3;

    virtual jeq_fir_lms_if bus;
    string test_name;
    int seed;
    int sector_total;
    int err_delay;
    int errors;
    int cycle;
    int groups_checked;
    int ends_checked;
    int taps_checked;
    int writes_done;
    int captures_done;
    int resets_done;
    int saturated_taps;
    int wait_cycles;
    fir_lms_model model;
    int taps_due;
    expect_t expected[$];
    err_slot_t err_queue[$];
    sector_cg sector_coverage;

    function new(virtual jeq_fir_lms_if bus_value, string name, int seed_value, int count);
      bus = bus_value;
      test_name = name;
      seed = seed_value;
      sector_total = count;
      errors = 0;
      groups_checked = 0;
      ends_checked = 0;
      taps_checked = 0;
      writes_done = 0;
      captures_done = 0;
      resets_done = 0;
      saturated_taps = 0;
      wait_cycles = 0;
      void'($urandom(seed));
      model = new();
      sector_coverage = new();
      // The frame hands the error record of group h ten cycles after group h + 4 enters the FIR
      if (!$value$plusargs("err_delay=%d", err_delay)) err_delay = 10;
      if (!(test_name inside {"random", "writes", "steps", "reset"})) begin
        errors++;
        $display("unknown test %s", test_name);
      end
    endfunction

    function void report(string text);
      errors++;
      if (errors <= ReportLimit) begin
        $display("MISMATCH %s seed %0d cycle %0d: %s", test_name, seed, cycle, text);
      end
    endfunction

    function int range(int low, int high);
      return low + int'($urandom_range(high - low));
    endfunction

    function bit chance(int percent);
      return $urandom_range(99) < percent;
    endfunction

    // Make a sector with its symbols and the errors of its decided groups
    function fir_lms_sector make_sector(int number);
      fir_lms_sector sector;
      int spread;
      int err_spread;
      sector = new();
      sector.number = number;
      sector.slot = number % SLOTS;
      if (chance(15)) sector.groups = range(0, DELAY_LMS);
      else if (chance(10)) sector.groups = range(150, 400);
      else sector.groups = range(DELAY_LMS + 1, 90);
      if (test_name == "steps") sector.settings.mu = chance(50) ? range(0, 6) : range(0, 31);
      else sector.settings.mu = chance(80) ? range(8, 15) : range(0, 31);
      sector.settings.slot = sector.slot;
      sector.settings.main_tap = chance(85) ? range(0, 9) : range(10, 15);
      sector.settings.freeze = chance(10);
      spread = chance(30) ? 2047 : range(50, 600);
      err_spread = chance(30) ? 2047 : range(10, 300);
      sector.u1 = new[LANES * sector.groups];
      sector.u2 = new[LANES * sector.groups];
      sector.err = new[LANES * sector.groups];
      sector.data = new[LANES * sector.groups];
      foreach (sector.u1[position]) begin
        sector.u1[position]  = range(-spread - 1, spread);
        sector.u2[position]  = range(-spread - 1, spread);
        sector.err[position] = range(-err_spread - 1, err_spread);
      end
      for (int group = 0; group < sector.groups; group++) begin
        int kind;
        kind = range(0, 3);
        for (int lane = 0; lane < LANES; lane++) begin
          sector.data[LANES*group+lane] = kind == 0 ? 1'b0 : kind == 1 ? $urandom_range(1) : 1'b1;
        end
      end
      sector.acq = new[sector.groups];
      foreach (sector.acq[group]) sector.acq[group] = $urandom_range(1);
      sector.gap = new[sector.groups + 1];
      foreach (sector.gap[record]) begin
        sector.gap[record] = chance(75) ? 0 : chance(80) ? range(1, 3) : range(4, 25);
      end
      sector.end_state = jeq_end_t'({$urandom, $urandom});
      return sector;
    endfunction

    // Filter the sector in the model and queue what the FIR must give
    function void expect_sector(fir_lms_sector sector);
      output_t result[];
      model.begin_sector(sector.slot);
      model.run_sector(sector.settings, sector.u1, sector.u2, sector.err, sector.data, result);
      for (int group = 0; group <= sector.groups; group++) begin
        expect_t item;
        item.sector = sector.number;
        item.hdr = '0;
        item.hdr.valid = 1'b1;
        item.hdr.last = group == sector.groups;
        item.hdr.slot = SLOT_W'(sector.slot);
        item.hdr.index = GROUP_W'(group);
        item.end_state = sector.end_state;
        item.y = '{default: 0};
        item.out = '{default: 0};
        if (group < sector.groups) begin
          item.hdr.acq = sector.acq[group];
          for (int lane = 0; lane < LANES; lane++) begin
            item.y[lane]   = result[LANES*group+lane].y;
            item.out[lane] = result[LANES*group+lane].out;
          end
        end
        expected.push_back(item);
      end
      foreach (model.start[tap]) begin
        if (model.start[tap] == (1 << (TAP_W - 1)) - 1 || model.start[tap] == -(1 << (TAP_W - 1)))
          saturated_taps++;
      end
    endfunction

    // Check the FIR output of the last edge
    function void check_output();
      expect_t item;
      string   where;
      if (bus.fir_hdr.valid !== 1'b1) begin
        if (bus.fir_hdr.valid !== 1'b0) report("unknown FIR output valid");
        return;
      end
      if (expected.size() == 0) begin
        report("FIR record with none expected");
        return;
      end
      item  = expected.pop_front();
      where = $sformatf("sector %0d group %0d", item.sector, item.hdr.index);
      if (bus.fir_hdr !== item.hdr) begin
        report($sformatf("%s: header %p, expected %p", where, bus.fir_hdr, item.hdr));
        return;
      end
      if (item.hdr.last) begin
        ends_checked++;
        if (bus.fir_end !== item.end_state) report($sformatf("%s: end state differs", where));
        return;
      end
      groups_checked++;
      for (int lane = 0; lane < LANES; lane++) begin
        if (int'(bus.fir_y[lane]) !== item.y[lane] || int'(bus.fir_out[lane]) !== item.out[lane])
        begin
          report($sformatf(
                 "%s lane %0d: y %0d o %0d, expected %0d %0d",
                 where,
                 lane,
                 int'(bus.fir_y[lane]),
                 int'(bus.fir_out[lane]),
                 item.y[lane],
                 item.out[lane]
                 ));
        end
      end
    endfunction

    // Check the taps the FIR last used against the model between sectors
    function void check_taps(int number);
      taps_checked++;
      foreach (model.start[tap]) begin
        if (longint'(bus.taps[tap]) !== model.start[tap]) begin
          report($sformatf(
                 "after sector %0d: tap %0d is %0d, expected %0d",
                 number,
                 tap,
                 longint'(bus.taps[tap]),
                 model.start[tap]
                 ));
        end
      end
    endfunction

    task automatic drive_idle();
      bus.hdr = jeq_hdr_t'($urandom);
      bus.hdr.valid = 1'b0;
      bus.u = jeq_u_lanes_t'({$urandom, $urandom, $urandom});
      bus.end_state = jeq_end_t'({$urandom, $urandom});
    endtask

    task automatic quiet_side_inputs();
      bus.err = jeq_lms_err_t'({$urandom, $urandom, $urandom});
      bus.err.hdr.valid = 1'b0;
      bus.tap_write = 1'b0;
      bus.tap_index = '0;
      bus.tap_value = jeq_tap_t'($urandom);
      bus.take = 1'b0;
      bus.take_slot = SLOT_W'($urandom);
    endtask

    // Tap writes at random, when the LMS lets them in
    function void maybe_write();
      int rate;
      rate = test_name == "writes" ? 25 : 4;
      if (bus.tap_wait === 1'b1 || !chance(rate)) return;
      bus.tap_write = 1'b1;
      bus.tap_index = $clog2(TAPS_TOTAL)'(range(0, TAPS_TOTAL - 1));
      if (chance(20)) bus.tap_value = chance(50) ? jeq_tap_t'(524287) : jeq_tap_t'(-524288);
      else bus.tap_value = jeq_tap_t'(range(-80000, 80000));
      model.write(int'(bus.tap_index), longint'(bus.tap_value));
      writes_done++;
    endfunction

    // Reset the block and the model between two sectors' records
    task automatic reset_all();
      @(posedge bus.clk_i);
      bus.rst_ni = 1'b0;
      drive_idle();
      quiet_side_inputs();
      repeat (ResetCycles) @(negedge bus.clk_i);
      bus.rst_ni = 1'b1;
      model.reset();
      expected.delete();
      err_queue.delete();
      resets_done++;
    endtask

    // One cycle: check the outputs of the last edge, then drive the inputs of the next
    task automatic run();
      int taken;
      int reset_at;
      bus.rst_ni = 1'b0;
      drive_idle();
      quiet_side_inputs();
      for (int slot = 0; slot < SLOTS; slot++) bus.cfg_table[slot] = '0;
      repeat (ResetCycles) @(negedge bus.clk_i);
      bus.rst_ni = 1'b1;
      cycle = 0;
      taken = 0;
      taps_due = -1;
      reset_at = test_name == "reset" ? range(2, 10) : -1;
      $display("test %s seed %0d: %0d sectors, errors %0d cycles after their group + 4", test_name,
               seed, sector_total, err_delay);
      for (int number = 0; number < sector_total; number++) begin
        fir_lms_sector sector;
        sector = make_sector(number);
        for (int record = 0; record <= sector.groups; record++) begin
          // The sector's first beat comes at least a cycle before its first record
          for (int idle = 0;; idle++) begin
            bit is_record;
            bit due;
            @(negedge bus.clk_i);
            cycle++;
            check_output();
            wait_cycles += bus.tap_wait === 1'b1;
            if (bus.tap_wait !== model.waiting()) begin
              report($sformatf("tap wait %b, expected %b", bus.tap_wait, model.waiting()));
            end
            if (taps_due >= 0) begin
              check_taps(taps_due);
              taps_due = -1;
            end
            quiet_side_inputs();
            due = idle >= sector.gap[record];
            is_record = due && !(record == 0 && taken <= number);

            // Writes first, so that a write in the cycle of a first beat is captured by it
            maybe_write();
            // First beats run a few sectors ahead, and always before the sector's first record
            if (taken <= number + TakeAhead && (chance(
                    30
                ) || (taken <= number && due && record == 0))) begin
              bus.take = 1'b1;
              bus.take_slot = SLOT_W'(taken % SLOTS);
              captures_done += model.take(taken % SLOTS);
              taken++;
            end

            // Error records on their cycle
            if (err_queue.size() != 0 && err_queue[0].cycle <= cycle) begin
              bus.err = err_queue.pop_front().record;
            end

            if (!is_record) begin
              drive_idle();
              continue;
            end
            if (record == 0) begin
              jeq_cfg_t cfg;
              cfg = jeq_cfg_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
              cfg.mu = MU_W'(sector.settings.mu);
              cfg.main_tap = FIR_TAP_IDX_W'(sector.settings.main_tap);
              cfg.freeze = sector.settings.freeze;
              bus.cfg_table[sector.slot] = cfg;
              sector_coverage.sample(
                  sector.groups, sector.settings.mu, sector.settings.freeze,
                  sector.settings.main_tap < FIR_TAPS,
                  model.captured.size() != 0 && model.captured[0].slot == sector.slot);
              expect_sector(sector);
            end
            bus.hdr = '0;
            bus.hdr.valid = 1'b1;
            bus.hdr.last = record == sector.groups;
            bus.hdr.slot = SLOT_W'(sector.slot);
            bus.hdr.index = GROUP_W'(record);
            if (record < sector.groups) begin
              bus.hdr.acq = sector.acq[record];
              for (int lane = 0; lane < LANES; lane++) begin
                bus.u[0][lane] = U_W'(sector.u1[LANES*record+lane]);
                bus.u[1][lane] = U_W'(sector.u2[LANES*record+lane]);
              end
              // The error record of group h follows group h + 4
              if (record >= DECISION_GROUPS) begin
                err_slot_t item;
                int decided;
                decided = record - DECISION_GROUPS;
                item.cycle = cycle + err_delay;
                item.record = '0;
                item.record.hdr.valid = 1'b1;
                item.record.hdr.slot = SLOT_W'(sector.slot);
                item.record.hdr.index = GROUP_W'(decided);
                for (int lane = 0; lane < LANES; lane++) begin
                  item.record.data[lane] = sector.data[LANES*decided+lane];
                  item.record.err[lane]  = ERR_W'(sector.err[LANES*decided+lane]);
                end
                err_queue.push_back(item);
              end
            end else begin
              bus.end_state = sector.end_state;
              // Check the taps once the end record has passed
              taps_due = number;
            end
            break;
          end
        end

        if (number == reset_at) begin
          @(negedge bus.clk_i);
          cycle++;
          check_output();
          check_taps(number);
          taps_due = -1;
          reset_all();
          reset_at = number + range(3, 12);
          taken = number + 1;
        end
        if ((number + 1) % ProgressSectors == 0) begin
          $display("sector %0d of %0d driven, %0d groups checked", number + 1, sector_total,
                   groups_checked);
        end
      end

      // Drain the FIR and the remaining error records
      repeat (DrainCycles) begin
        @(negedge bus.clk_i);
        cycle++;
        check_output();
        if (taps_due >= 0) begin
          check_taps(taps_due);
          taps_due = -1;
        end
        quiet_side_inputs();
        if (err_queue.size() != 0 && err_queue[0].cycle <= cycle) begin
          bus.err = err_queue.pop_front().record;
        end
        drive_idle();
      end
      if (expected.size() != 0) report($sformatf("%0d FIR records never came", expected.size()));
      if (groups_checked == 0 || taps_checked == 0) report("nothing checked");
      if (test_name == "reset" && resets_done == 0) report("no reset was applied");
      $display("checked %0d groups, %0d end records, taps after %0d sectors", groups_checked,
               ends_checked, taps_checked);
      $display(
          "%0d tap writes, %0d captured sets, %0d cycles of waiting writes, %0d saturated taps seen, %0d resets",
          writes_done, captures_done, wait_cycles, saturated_taps, resets_done);
    endtask
  endclass

endpackage
