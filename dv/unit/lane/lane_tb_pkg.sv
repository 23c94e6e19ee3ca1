// Detection lane test

package lane_tb_pkg;

  import bhr_pkg::*;
  import unit_tb_pkg::*;
  import lane_plan_pkg::*;
  import bhr_model_pkg::METRIC_W;

  // Corners a lane run can reach
  typedef enum int {
    CORNER_BACK_TO_BACK,
    CORNER_ALL_JOBS,
    CORNER_F_FROM_ACQ,
    CORNER_B_FROM_ACQ,
    CORNER_ONE_WINDOW,
    CORNER_SHORT_LAST,
    CORNER_APRI_MIN,
    CORNER_APRI_MAX,
    CORNER_FLAT_AT_EDGE,
    CORNER_EXT_SATURATED,
    CORNER_EXT_INNER,
    CORNER_RELEASE_AT_SPAN,
    CORNER_SNAPSHOT_CHANGE_0,
    CORNER_SNAPSHOT_CHANGE_1,
    CORNER_PARITY_SWITCH,
    CORNER_RESET_IN_FLIGHT,
    CORNER_METRIC_WRAP,
    CORNER_WIDE_SPREAD,
    CORNER_GAMMA_MAX,
    CORNER_IDLE_START,
    CORNER_COUNT
  } lane_corner_e;

  // Expected window descriptor and LLR
  typedef struct {
    int slot_index;
    bit b_valid;
    bhr_win_t win;
  } win_expect_t;

  typedef struct {
    int slot_index;
    int sector;
    int bit_index;
    int idx;
    bhr_llr_t llr;
  } llr_expect_t;

  covergroup slot_cg with function sample (
      bit [3:0] jobs,
      bit f_from_acq,
      bit b_from_acq,
      int extra,
      bit one_window,
      bit short_last,
      bit parity_switch
  );
    // Job sets {FA, F, BA, B} that no schedule makes
    // Three empty positions separate sectors, so BA comes only with F, FA and F come only with BA,
    // and FA without F comes without B.
    jobs_cp: coverpoint jobs {
      ignore_bins impossible = {2, 3, 9, 10, 11, 12, 13};
    }
    f_from_acq_cp: coverpoint f_from_acq;
    b_from_acq_cp: coverpoint b_from_acq;
    spacing_cp: coverpoint extra {
      bins back_to_back = {0}; bins near = {[1 : 16]}; bins far = {[17 : $]};
    }
    one_window_cp: coverpoint one_window;
    short_last_cp: coverpoint short_last;
    parity_switch_cp: coverpoint parity_switch;
    jobs_spacing_cross: cross jobs_cp, spacing_cp;
  endgroup

  covergroup llr_cg with function sample (int ext, bit flat, int apri, int idx);
    ext_cp: coverpoint ext {
      bins most_negative = {-31};
      bins negative = {[-30 : -1]};
      bins zero = {0};
      bins positive = {[1 : 30]};
      bins most_positive = {31};
    }
    flat_cp: coverpoint flat;
    apri_cp: coverpoint apri {
      bins most_negative = {ApriMin};
      bins negative = {[ApriMin + 1 : -1]};
      bins zero = {0};
      bins positive = {[1 : ApriMax - 1]};
      bins most_positive = {ApriMax};
    }
    edge_cp: coverpoint idx {bins first = {0}; bins inner = {[1 : 62]}; bins last = {63};}
    ext_apri_cross: cross ext_cp, apri_cp;
  endgroup

  // Driver, monitor and checker of one test
  class lane_test;
    localparam int FirstSlotLatest = 16;
    localparam int ResetCycles = 5;
    localparam int ReportLimit = 20;
    localparam int StopLimit = 1000;
    localparam int ProgressSlots = 50;
    localparam int DrainLimit = 1000;
    localparam int QuietCycles = 200;
    localparam int JunkHold = 4;

    virtual lane_if bus;
    string profile_name;
    int seed;
    int lane;
    unit_random rng;
    profile_t profile;
    lane_plan plan;
    lane_plan plans[$];
    int reset_at;
    slot_cg slot_coverage;
    llr_cg llr_coverage;

    int cycle;
    int next_slot;
    int record_slot;
    int span_index[2];
    bhr_snap_t junk_snap[2];
    win_expect_t win_queue[$];
    llr_expect_t llr_queue[$];
    int wins_seen;
    int last_job_parity;
    int llrs_checked;
    int errors;
    int corner_hits[CORNER_COUNT];

    function new(virtual lane_if bus_value, string profile_value, int lane_value, int seed_value);
      bus = bus_value;
      profile_name = profile_value;
      lane = lane_value;
      seed = seed_value;
      rng = new(longint'(seed));
      errors = 0;
      profile = profile_of(profile_name);
      if (!(profile_name inside {"random", "back_to_back", "reset", "corners"})) begin
        errors++;
        $display("unknown profile %s", profile_name);
      end
      slot_coverage = new();
      llr_coverage  = new();
      llrs_checked  = 0;
      corner_hits   = '{default: 0};
      foreach (junk_snap[copy]) junk_snap[copy] = rng.snapshot();
    endfunction

    function void report(string text);
      errors++;
      if (errors <= ReportLimit) begin
        $display("MISMATCH %s lane %0d seed %0d cycle %0d: %s", profile_name, lane, seed,
                 cycle - 1, text);
      end
      if (errors == StopLimit) stop();
    endfunction

    // End a run that has gone wrong everywhere, so that the log stays small
    function void stop();
      $display("stopped at cycle %0d after %0d mismatches", cycle - 1, errors);
      $display("TEST FAILED");
      $finish;
    endfunction

    function string slot_text(int slot_index);
      lane_slot entry = plan.slots[slot_index];
      return $sformatf(
          "slot %0d (position %0d, start %0d, spacing +%0d, jobs fa%0d f%0d ba%0d b%0d)",
          slot_index,
          entry.position,
          entry.start,
          (slot_index > 0) ? plan.slots[slot_index-1].extra : -1,
          entry.slot.fa_valid,
          entry.slot.f_valid,
          entry.slot.ba_valid,
          entry.slot.b_valid
      );
    endfunction

    // Expected window and LLRs of a slot
    function void expect_slot(int slot_index);
      lane_slot entry = plan.slots[slot_index];
      win_expect_t window;
      window.slot_index = slot_index;
      window.b_valid = entry.slot.b_valid;
      window.win = entry.slot.b_win;
      window.win.empty = !entry.slot.b_valid;
      win_queue.push_back(window);
      if (entry.slot.b_valid) begin
        lane_sector sector = plan.sectors[entry.stream_sector[STR_B]];
        for (int idx = WIN_BITS - 1; idx >= 0; idx--) begin
          llr_expect_t item;
          int bit_index = entry.stream_window[STR_B] * WIN_BITS + idx;
          item.slot_index = slot_index;
          item.sector = sector.index;
          item.bit_index = bit_index;
          item.idx = idx;
          item.llr.ext = LLR_W'(sector.ext[bit_index]);
          item.llr.dec = sector.dec[bit_index];
          item.llr.appmag = APPMAG_W'(sector.appmag[bit_index]);
          item.llr.y = SAMPLE_W'(sector.y[bit_index]);
          item.llr.erase = sector.erase[bit_index];
          item.llr.known = sector.known[bit_index];
          item.llr.gap = DIST_W'(sector.gap[bit_index]);
          llr_queue.push_back(item);
        end
      end
      count_slot(slot_index);
    endfunction

    // Corners of a slot
    function void count_slot(int slot_index);
      lane_slot entry = plan.slots[slot_index];
      bhr_slot_t value = entry.slot;
      int extra = (slot_index > 0) ? plan.slots[slot_index-1].extra : 1000;
      bit one_window = value.b_valid && value.b_win.first && value.b_win.last;
      bit short_last = value.b_valid && value.b_win.last && value.b_win.len < WIN_BITS;
      bit parity_switch = 0;
      if (extra == 0) corner_hits[CORNER_BACK_TO_BACK]++;
      if (slot_index == 0 && entry.start >= SLOT_SPAN) corner_hits[CORNER_IDLE_START]++;
      if (value.fa_valid && value.f_valid && value.ba_valid && value.b_valid) begin
        corner_hits[CORNER_ALL_JOBS]++;
      end
      if (value.f_valid && value.f_from_acq) corner_hits[CORNER_F_FROM_ACQ]++;
      if (value.b_valid && value.b_from_acq) corner_hits[CORNER_B_FROM_ACQ]++;
      if (one_window) corner_hits[CORNER_ONE_WINDOW]++;
      if (value.b_valid && plan.sectors[entry.stream_sector[STR_B]].peak >= (1 << METRIC_W)) begin
        corner_hits[CORNER_METRIC_WRAP]++;
      end
      if (value.b_valid &&
          plan.sectors[entry.stream_sector[STR_B]].spread >= (1 << (METRIC_W - 2))) begin
        corner_hits[CORNER_WIDE_SPREAD]++;
      end
      if (short_last) corner_hits[CORNER_SHORT_LAST]++;

      // Jobs of one slot share a sector, so the parity changes only from one slot to the next
      for (int stream = 0; stream < NSTREAM; stream++) begin
        if (entry.stream_sector[stream] >= 0) begin
          bit parity = plan.sectors[entry.stream_sector[stream]].parity;
          if (last_job_parity >= 0 && parity != last_job_parity) parity_switch = 1;
          last_job_parity = parity;
        end
      end
      if (parity_switch) corner_hits[CORNER_PARITY_SWITCH]++;
      slot_coverage.sample({value.fa_valid, value.f_valid, value.ba_valid, value.b_valid},
                           value.f_valid && value.f_from_acq, value.b_valid && value.b_from_acq,
                           extra, one_window, short_last, parity_switch);
    endfunction

    // Check the outputs of the cycle that just ended
    function void monitor();
      if ($isunknown(bus.llr_valid) || $isunknown(bus.win_valid)) begin
        report($sformatf("unknown valid: llr_valid=%b win_valid=%b", bus.llr_valid, bus.win_valid));
        return;
      end

      // An LLR counts against the windows seen in earlier cycles only
      if (bus.llr_valid) begin
        if (llr_queue.size() == 0) begin
          report($sformatf("llr idx %0d with no B job outstanding", bus.llr_idx));
        end else begin
          llr_expect_t item = llr_queue.pop_front();
          check_llr(item);
        end
      end

      if (bus.win_valid) begin
        if (win_queue.size() == 0) begin
          report($sformatf("window %p with no slot outstanding", bus.win));
        end else begin
          win_expect_t window = win_queue.pop_front();
          bit match = bus.win === window.win;
          if (!match) begin
            report(
                $sformatf(
                "%s: window expected %p, seen %p", slot_text(window.slot_index), window.win, bus.win
                ));
          end
          wins_seen = window.slot_index + 1;
        end
      end
    endfunction

    function void check_llr(llr_expect_t item);
      lane_sector sector = plan.sectors[item.sector];
      string where;
      bit padding = item.bit_index >= sector.count;
      string padding_text = padding ? " (padding)" : "";
      int apri_value = padding ? 0 : sector.apri[item.bit_index];
      bit flat = sector.flat_at(item.bit_index);
      where = $sformatf(
          "%s sector %0d (%0d bits, sa %0d, so %0d) bit %0d%s idx %0d",
          slot_text(
              item.slot_index
          ),
          item.sector,
          sector.count,
          sector.model.sa,
          sector.model.so,
          item.bit_index,
          padding_text,
          item.idx
      );
      if (wins_seen <= item.slot_index) report($sformatf("%s: llr before its window", where));
      if (bus.llr_idx !== WIN_IDX_W'(item.idx)) begin
        report($sformatf("%s: llr_idx seen %0d", where, bus.llr_idx));
      end
      if (bus.llr.ext !== item.llr.ext || bus.llr.dec !== item.llr.dec ||
          bus.llr.appmag !== item.llr.appmag) begin
        report($sformatf(
               "%s: app %0d apri %0d: ext/dec/appmag expected %0d/%0d/%0d, seen %0d/%0d/%0d",
               where,
               sector.app[item.bit_index],
               apri_value,
               int'(item.llr.ext),
               int'(item.llr.dec),
               int'(item.llr.appmag),
               int'(bus.llr.ext),
               int'(bus.llr.dec),
               int'(bus.llr.appmag)
               ));
      end
      if (bus.llr.y !== item.llr.y || bus.llr.erase !== item.llr.erase ||
          bus.llr.known !== item.llr.known || bus.llr.gap !== item.llr.gap) begin
        report($sformatf(
               "%s: y/erase/known/gap expected %0d/%0d/%0d/%0d, seen %0d/%0d/%0d/%0d",
               where,
               int'(item.llr.y),
               int'(item.llr.erase),
               int'(item.llr.known),
               int'(item.llr.gap),
               int'(bus.llr.y),
               int'(bus.llr.erase),
               int'(bus.llr.known),
               int'(bus.llr.gap)
               ));
      end
      llrs_checked++;

      // Corners of the bit
      if (!padding) begin
        int ext_value = int'($signed(item.llr.ext));
        if (apri_value == ApriMin) corner_hits[CORNER_APRI_MIN]++;
        if (apri_value == ApriMax) corner_hits[CORNER_APRI_MAX]++;
        if (sector.gamma_max[item.bit_index]) corner_hits[CORNER_GAMMA_MAX]++;
        if (flat && (item.idx == 0 || item.idx == WIN_BITS - 1)) begin
          corner_hits[CORNER_FLAT_AT_EDGE]++;
        end
        if (ext_value == int'(LLR_MAX) || ext_value == -int'(LLR_MAX)) begin
          corner_hits[CORNER_EXT_SATURATED]++;
        end else begin
          corner_hits[CORNER_EXT_INNER]++;
        end
        llr_coverage.sample(ext_value, flat, apri_value, item.idx);
      end
    endfunction

    // Snapshot copy for this cycle: a sector's value inside its span, junk between spans
    function bhr_snap_t snapshot_for(int copy);
      while (span_index[copy] < plan.spans[copy].size() &&
             plan.spans[copy][span_index[copy]].last < cycle) begin
        span_index[copy]++;
      end
      if (span_index[copy] < plan.spans[copy].size() &&
          plan.spans[copy][span_index[copy]].first <= cycle &&
          plan.spans[copy][span_index[copy]].sector >= 0) begin
        snap_span_t span = plan.spans[copy][span_index[copy]];
        if (span.first == cycle) begin
          corner_hits[copy?CORNER_SNAPSHOT_CHANGE_1 : CORNER_SNAPSHOT_CHANGE_0]++;
        end
        if (span.last == cycle && span.exact_release) corner_hits[CORNER_RELEASE_AT_SPAN]++;
        return plan.sectors[span.sector].snap;
      end
      if (cycle % JunkHold == 0) junk_snap[copy] = rng.snapshot();
      return junk_snap[copy];
    endfunction

    // Drive the inputs of one cycle
    function void drive();
      bhr_rec_t [NSTREAM-1:0] records;
      bhr_snap_t snapshots[2];
      if (next_slot < plan.slots.size() && plan.slots[next_slot].start == cycle) begin
        bus.slot_start <= 1'b1;
        bus.slot <= plan.slots[next_slot].slot;
        expect_slot(next_slot);
        next_slot++;
        if (next_slot % ProgressSlots == 0) begin
          $display("cycle %0d: %0d of %0d slots started, %0d llrs checked, %0d mismatches", cycle,
                   next_slot, plan.slots.size(), llrs_checked, errors);
        end
      end else begin
        bus.slot_start <= 1'b0;
        bus.slot <= plan.junk_slot();
      end

      while (record_slot < plan.slots.size() &&
             cycle >= plan.slots[record_slot].start + REC_LAT + SLOT_CYCLES) begin
        record_slot++;
      end
      for (int stream = 0; stream < NSTREAM; stream++) begin
        if (record_slot < plan.slots.size() &&
            cycle >= plan.slots[record_slot].start + REC_LAT) begin
          records[stream] = plan.record_of(plan.slots[record_slot], stream,
                                           cycle - plan.slots[record_slot].start - REC_LAT);
        end else begin
          records[stream] = plan.junk_record();
        end
      end
      bus.rec <= records;

      for (int copy = 0; copy < 2; copy++) snapshots[copy] = snapshot_for(copy);
      bus.snap <= snapshots;
    endfunction

    function void require(lane_corner_e corner);
      if (corner_hits[corner] == 0) begin
        errors++;
        $display("corner %s was never reached", corner.name());
      end
    endfunction


    // Cycle of the first slot of a run: the first cycle after reset, a few cycles later, or after
    // the lane has idled for longer than a whole slot
    function int first_start(int run_index);
      if (profile.idle_start_period > 0 && run_index % profile.idle_start_period == 0) begin
        return rng.range(SLOT_SPAN, 2 * SLOT_SPAN);
      end
      return rng.chance(50) ? 0 : rng.range(1, FirstSlotLatest);
    endfunction

    // Plan the runs and check each windowed prediction against the model's sector detection
    function void build_plans();
      int widest = 0;
      for (int index = 0; index <= profile.resets; index++) begin
        lane_plan next = new(profile, lane, rng);
        int model_differences = 0;
        next.build(first_start(index), rng.range(0, 1));
        foreach (next.sectors[sector]) begin
          model_differences += next.sectors[sector].cross_check();

          // The specification's metric width holds every spread that its caps allow
          if (next.sectors[sector].spread > widest) widest = next.sectors[sector].spread;
          if (next.sectors[sector].spread >= (1 << (METRIC_W - 1))) begin
            errors++;
            $display("sector %0d: metric spread %0d does not fit %0d bits", sector,
                     next.sectors[sector].spread, METRIC_W);
          end
        end
        $display("run %0d: %0d sectors, %0d positions, %0d slots, longest back-to-back run %0d",
                 index, next.sectors.size(), next.position_sector.size(), next.slots.size(),
                 next.longest_back_to_back_run);
        if (model_differences != 0) begin
          errors++;
          $display("windowed prediction differs from the model's sector detection in %0d bits",
                   model_differences);
        end
        plans.push_back(next);
      end
      $display("widest metric spread %0d, limit %0d", widest, 1 << (METRIC_W - 1));
    endfunction

    // Take the next run and start it from position 0
    function void start_run();
      plan = plans.pop_front();
      reset_at = (plans.size() > 0) ? plan.reset_cycle() : -1;
      win_queue.delete();
      llr_queue.delete();
      cycle = 0;
      next_slot = 0;
      record_slot = 0;
      span_index = '{0, 0};
      wins_seen = 0;
      last_job_parity = -1;
    endfunction

    // Hold the inputs at legal values through reset
    function void idle_inputs();
      bhr_rec_t [NSTREAM-1:0] records;
      for (int stream = 0; stream < NSTREAM; stream++) records[stream] = plan.junk_record();
      bus.slot_start = 1'b0;
      bus.slot = plan.junk_slot();
      bus.rec = records;
      bus.snap = junk_snap;
    endfunction

    // Reset in the middle of a run: no window or LLR may come out during or after it
    task reset_lane();
      if (llr_queue.size() > 0) corner_hits[CORNER_RESET_IN_FLIGHT]++;
      $display("cycle %0d: reset with %0d llrs outstanding", cycle, llr_queue.size());
      @(negedge bus.clk_i) bus.rst_ni = 1'b0;
      bus.slot_start = 1'b0;
      repeat (ResetCycles) begin
        @(posedge bus.clk_i);
        if (bus.llr_valid !== 1'b0 || bus.win_valid !== 1'b0) begin
          report($sformatf("llr_valid=%b win_valid=%b during reset", bus.llr_valid, bus.win_valid));
        end
      end
      @(negedge bus.clk_i) bus.rst_ni = 1'b1;
    endtask

    // Plan the runs and hold the inputs at legal values through reset
    function void prepare();
      $display("profile %s, lane %0d, seed %0d", profile_name, lane, seed);
      build_plans();
      start_run();
      idle_inputs();
    endfunction

    task run();
      int quiet = 0;

      // Run the slots, then let the last LLRs drain
      while (cycle < plan.end_cycle() + REC_LAT + DrainLimit && quiet < QuietCycles) begin
        @(posedge bus.clk_i);
        if (cycle > 0) monitor();
        if (cycle == reset_at) begin
          reset_lane();
          start_run();
          continue;
        end
        drive();
        cycle++;
        if (next_slot == plan.slots.size() && win_queue.size() == 0 && llr_queue.size() == 0 &&
            cycle > plan.end_cycle() + REC_LAT) begin
          quiet++;
        end
      end
      if (win_queue.size() != 0 || llr_queue.size() != 0) begin
        errors++;
        $display("%0d windows and %0d llrs never came out", win_queue.size(), llr_queue.size());
      end

      // Corners that every profile reaches
      require(CORNER_BACK_TO_BACK);
      require(CORNER_ALL_JOBS);
      require(CORNER_F_FROM_ACQ);
      require(CORNER_B_FROM_ACQ);
      require(CORNER_SHORT_LAST);
      require(CORNER_FLAT_AT_EDGE);
      require(CORNER_EXT_SATURATED);
      require(CORNER_EXT_INNER);
      require(CORNER_RELEASE_AT_SPAN);
      require(CORNER_SNAPSHOT_CHANGE_0);
      require(CORNER_SNAPSHOT_CHANGE_1);
      require(CORNER_METRIC_WRAP);
      require(CORNER_WIDE_SPREAD);
      require(CORNER_GAMMA_MAX);
      if (profile.resets > 0) require(CORNER_RESET_IN_FLIGHT);
      if (profile.idle_start_period > 0) require(CORNER_IDLE_START);
      if (profile_name != "back_to_back") begin
        require(CORNER_ONE_WINDOW);
        require(CORNER_APRI_MIN);
        require(CORNER_APRI_MAX);
        require(CORNER_PARITY_SWITCH);
      end else if (plan.longest_back_to_back_run < 40) begin
        errors++;
        $display("longest back-to-back run is only %0d slots", plan.longest_back_to_back_run);
      end

      // Summary
      for (int corner = 0; corner < CORNER_COUNT; corner++) begin
        lane_corner_e corner_name = lane_corner_e'(corner);
        $display("  %s %0d", corner_name.name(), corner_hits[corner]);
      end
      $display("%0d llrs checked, %0d mismatches", llrs_checked, errors);
      if (llrs_checked == 0) begin
        errors++;
        $display("no llr was checked");
      end
    endtask
  endclass

endpackage
