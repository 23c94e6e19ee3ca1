// Tentative Viterbi test

package jeq_vit_tb_pkg;

  import bhr_jeq_pkg::*;
  import jeq_vit_model_pkg::*;

  // Kinds of target and of filter output a sector can have
  typedef enum int {
    TARGET_DEFAULT,
    TARGET_ASYMMETRIC_HIGH,
    TARGET_ASYMMETRIC_LOW,
    TARGET_NEGATIVE,
    TARGET_EXTREME,
    TARGET_RANDOM
  } target_kind_e;

  typedef enum int {
    SIGNAL_NOISY,
    SIGNAL_UNIFORM,
    SIGNAL_RAILS
  } signal_kind_e;

  // One sector as driven
  class vit_sector;
    int number;
    int slot;
    target_kind_e target_kind;
    signal_kind_e signal_kind;
    int g[3];
    int groups;
    int y[];
    int out[];
    bit acq[];
    int gap[];
    jeq_end_t end_state;
  endclass

  // Expected record of the decision stream
  typedef struct {
    int sector;
    jeq_hdr_t hdr;
    bit decided;
    bit [LANES-1:0] bits;
    int ideal[LANES];
    int y[LANES];
    int out[LANES];
    jeq_end_t end_state;
  } expect_t;

  covergroup sector_cg with function sample (
      int groups, target_kind_e target, signal_kind_e signal, int first_gap
  );
    groups_cp: coverpoint groups {
      bins none = {0};
      bins undecided = {[1 : 4]};
      bins one_decided = {5};
      bins short_run = {[6 : 40]};
      bins long_run = {[41 : $]};
    }
    target_cp: coverpoint target;
    signal_cp: coverpoint signal;
    gap_cp: coverpoint first_gap {bins back_to_back = {0}; bins idle = {[1 : $]};}
    groups_gap_cross: cross groups_cp, gap_cp;
    target_signal_cross: cross target_cp, signal_cp;
  endgroup

  covergroup record_cg with function sample (bit last, bit decided, int gap_before);
    kind_cp: coverpoint {
      last, decided
    } {
      bins decided = {2'b01};
      bins flushed = {2'b00};
      bins end_record = {2'b10};
      illegal_bins decided_end = {2'b11};
    }
    gap_cp: coverpoint gap_before {bins next_cycle = {0}; bins later = {[1 : $]};}
    kind_gap_cross: cross kind_cp, gap_cp;
  endgroup

  // Driver, model and checker of one test
  class vit_test;
    localparam int ReportLimit = 20;
    localparam int DrainLimit = 2000;
    localparam int ResetCycles = 4;
    localparam int ProgressSectors = 50;
    localparam int LatencyLimit = 4;

    virtual jeq_vit_if bus;
    string test_name;
    int seed;
    int sector_total;
    int errors;
    int cycle;
    int records_checked;
    int decided_checked;
    int flushed_checked;
    int ends_checked;
    int resets_done;
    int gap_since_output;
    int latency_max;
    bit in_reset;
    realtime period;
    realtime driven_at[string];
    expect_t expected[$];
    sector_cg sector_coverage;
    record_cg record_coverage;

    function new(virtual jeq_vit_if bus_value, string name, int seed_value, int sectors);
      bus = bus_value;
      test_name = name;
      seed = seed_value;
      sector_total = sectors;
      errors = 0;
      records_checked = 0;
      decided_checked = 0;
      flushed_checked = 0;
      ends_checked = 0;
      resets_done = 0;
      gap_since_output = 0;
      latency_max = 0;
      in_reset = 1'b1;
      void'($urandom(seed));
      sector_coverage = new();
      record_coverage = new();
      if (!(test_name inside {"random", "back_to_back", "rails", "long", "reset"})) begin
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

    // Gaussian-like noise from a sum of uniforms
    function int noise(int deviation);
      int total;
      total = 0;
      for (int term = 0; term < 4; term++) total += range(-deviation, deviation);
      return total / 2;
    endfunction

    function int clip(int value, int width);
      int high;
      high = (1 << (width - 1)) - 1;
      if (value > high) return high;
      if (value < -high - 1) return -high - 1;
      return value;
    endfunction

    // Choose a sector's target
    function void pick_target(vit_sector sector);
      target_kind_e kind;
      if (test_name == "rails") begin
        kind = chance(50) ? TARGET_EXTREME : target_kind_e'(range(0, TARGET_RANDOM));
      end else begin
        kind = target_kind_e'(range(0, TARGET_RANDOM));
      end
      sector.target_kind = kind;
      case (kind)
        TARGET_DEFAULT: sector.g = '{16, 32, 16};
        TARGET_ASYMMETRIC_HIGH: sector.g = '{16, 19, 6};
        TARGET_ASYMMETRIC_LOW: sector.g = '{16, 14, 5};
        TARGET_NEGATIVE: sector.g = chance(50) ? '{16, -12, -4} : '{-16, 10, 3};
        TARGET_EXTREME: begin
          for (int tap = 0; tap < 3; tap++) sector.g[tap] = chance(50) ? 127 : -128;
        end
        default: begin
          for (int tap = 0; tap < 3; tap++) sector.g[tap] = range(-128, 127);
        end
      endcase
    endfunction

    // Choose a sector's length
    function int pick_groups();
      case (test_name)
        "back_to_back": return range(0, 7);
        "long": return range(500, 3000);
        default: begin
          if (chance(20)) return range(0, 5);
          if (chance(10)) return range(100, 600);
          return range(6, 40);
        end
      endcase
    endfunction

    // Idle cycles before a record
    function int pick_gap();
      case (test_name)
        "back_to_back", "long": return 0;
        default: begin
          if (chance(70)) return 0;
          if (chance(80)) return range(1, 3);
          return range(4, 20);
        end
      endcase
    endfunction

    // Fill a sector with filter outputs
    function void fill(vit_sector sector);
      int deviation;
      bit bits[$];
      vit_model model;
      model = new(sector.g[0], sector.g[1], sector.g[2]);
      if (test_name == "rails") begin
        sector.signal_kind = chance(60) ? SIGNAL_RAILS : signal_kind_e'(range(0, SIGNAL_RAILS));
      end else begin
        sector.signal_kind = chance(70) ? SIGNAL_NOISY : signal_kind_e'(range(0, SIGNAL_RAILS));
      end
      deviation = chance(20) ? range(100, 600) : range(0, 120);
      sector.y = new[LANES * sector.groups];
      sector.out = new[LANES * sector.groups];
      sector.acq = new[sector.groups];
      sector.gap = new[sector.groups + 1];
      bits = '{$urandom_range(1), $urandom_range(1)};
      foreach (sector.y[symbol]) begin
        bits.push_back($urandom_range(1));
        case (sector.signal_kind)
          SIGNAL_NOISY: begin
            int value;
            value = 16 * model.ideal(bits[$], bits[$-1], bits[$-2]) + noise(deviation);
            sector.y[symbol] = clip(value, Y_W);
          end
          SIGNAL_UNIFORM: sector.y[symbol] = range(-32768, 32767);
          default: begin
            case (range(
                0, 3
            ))
              0: sector.y[symbol] = 32767;
              1: sector.y[symbol] = -32768;
              2: sector.y[symbol] = chance(50) ? range(32000, 32767) : range(-32768, -32000);
              default: sector.y[symbol] = range(-32768, 32767);
            endcase
          end
        endcase
        sector.out[symbol] = range(-128, 127);
      end
      // Start some sectors on ties, where only equal start metrics give the lowest state
      if (chance(30)) begin
        int quiet;
        quiet = range(1, 3) * LANES;
        for (int symbol = 0; symbol < quiet && symbol < sector.y.size(); symbol++) begin
          sector.y[symbol] = 0;
        end
      end
      foreach (sector.acq[group]) sector.acq[group] = $urandom_range(1);
      foreach (sector.gap[record]) sector.gap[record] = pick_gap();
      sector.end_state = jeq_end_t'({$urandom, $urandom});
    endfunction

    // Expected records of a sector, from the reference
    function void expect_sector(vit_sector sector);
      vit_model model;
      vit_result_t results[];
      model = new(sector.g[0], sector.g[1], sector.g[2]);
      model.run(sector.y, results);
      for (int group = 0; group <= sector.groups; group++) begin
        expect_t item;
        item.sector = sector.number;
        item.hdr = '0;
        item.hdr.valid = 1'b1;
        item.hdr.last = group == sector.groups;
        item.hdr.slot = SLOT_W'(sector.slot);
        item.hdr.index = GROUP_W'(group);
        item.decided = 1'b0;
        item.bits = '0;
        item.ideal = '{default: 0};
        item.y = '{default: 0};
        item.out = '{default: 0};
        item.end_state = sector.end_state;
        if (group < sector.groups) begin
          item.hdr.acq = sector.acq[group];
          item.decided = results[group].decided;
          item.bits = results[group].bits;
          item.ideal = results[group].ideal;
          for (int lane = 0; lane < LANES; lane++) begin
            item.y[lane]   = sector.y[LANES*group+lane];
            item.out[lane] = sector.out[LANES*group+lane];
          end
        end
        expected.push_back(item);
      end
    endfunction

    // Junk on the inputs of an idle cycle
    task automatic drive_idle();
      bus.hdr = jeq_hdr_t'($urandom);
      bus.hdr.valid = 1'b0;
      bus.y = jeq_y_lanes_t'({$urandom, $urandom});
      bus.out = jeq_out_lanes_t'($urandom);
      bus.end_state = jeq_end_t'({$urandom, $urandom});
    endtask

    // Check one record of the decision stream against the oldest expected one
    function void check(jeq_decision_t got);
      expect_t item;
      string   where;
      if (expected.size() == 0) begin
        report($sformatf(
               "record slot %0d index %0d last %0d with none expected",
               got.hdr.slot,
               got.hdr.index,
               got.hdr.last
               ));
        return;
      end
      item  = expected.pop_front();
      where = $sformatf("sector %0d group %0d", item.sector, item.hdr.index);
      record_coverage.sample(got.hdr.last, got.decided, gap_since_output);
      records_checked++;
      if (got.hdr.last !== item.hdr.last || got.hdr.slot !== item.hdr.slot ||
          got.hdr.index !== item.hdr.index || got.hdr.acq !== item.hdr.acq) begin
        report($sformatf(
               "%s: header slot %0d index %0d last %0d acq %0d, expected %0d %0d %0d %0d",
               where,
               got.hdr.slot,
               got.hdr.index,
               got.hdr.last,
               got.hdr.acq,
               item.hdr.slot,
               item.hdr.index,
               item.hdr.last,
               item.hdr.acq
               ));
        return;
      end
      if (got.decided !== item.decided) begin
        report($sformatf("%s: decided %0d, expected %0d", where, got.decided, item.decided));
      end
      if (item.hdr.last) begin
        ends_checked++;
        if (got.end_state !== item.end_state) begin
          report($sformatf("%s: end state %h, expected %h", where, got.end_state, item.end_state));
        end
        return;
      end
      if (item.decided) begin
        string key;
        int latency;
        decided_checked++;
        // The decisions of group g leave at most four cycles after group g + 4 came in
        key = $sformatf("%0d/%0d", item.sector, item.hdr.index + DECISION_GROUPS);
        if (driven_at.exists(key)) begin
          latency = int'(($realtime - driven_at[key]) / period);
          if (latency > latency_max) latency_max = latency;
          if (latency > LatencyLimit) begin
            report($sformatf(
                   "%s: decided %0d cycles after group %0d came in, over %0d",
                   where,
                   latency,
                   item.hdr.index + DECISION_GROUPS,
                   LatencyLimit
                   ));
          end
        end else begin
          report($sformatf(
                 "%s: decided before group %0d came in", where, item.hdr.index + DECISION_GROUPS));
        end
      end else begin
        flushed_checked++;
      end
      if (item.decided && got.bits !== item.bits) begin
        report($sformatf("%s: bits %b, expected %b", where, got.bits, item.bits));
      end
      for (int lane = 0; lane < LANES; lane++) begin
        int ideal;
        ideal = item.decided ? item.ideal[lane] : 0;
        if (item.decided && int'(got.ideal[lane]) !== ideal) begin
          report($sformatf(
                 "%s lane %0d: ideal %0d, expected %0d", where, lane, int'(got.ideal[lane]), ideal
                 ));
        end
        if (int'(got.y[lane]) !== item.y[lane] || int'(got.out[lane]) !== item.out[lane]) begin
          report($sformatf(
                 "%s lane %0d: y %0d o %0d, expected %0d %0d",
                 where,
                 lane,
                 int'(got.y[lane]),
                 int'(got.out[lane]),
                 item.y[lane],
                 item.out[lane]
                 ));
        end
      end
    endfunction

    // Sample the output once per cycle, between edges
    task automatic monitor();
      forever begin
        @(negedge bus.clk_i);
        cycle++;
        if (in_reset) begin
          if (bus.decision.hdr.valid !== 1'b0) report("record during reset");
          continue;
        end
        if (bus.decision.hdr.valid === 1'b1) begin
          check(bus.decision);
          gap_since_output = 0;
        end else begin
          if (bus.decision.hdr.valid !== 1'b0) report("unknown output valid");
          gap_since_output++;
        end
      end
    endtask

    // Reset just after an edge, so that the monitor sees either no reset or a whole one
    task automatic reset_dut();
      @(posedge bus.clk_i);
      bus.rst_ni = 1'b0;
      in_reset   = 1'b1;
      drive_idle();
      repeat (ResetCycles) @(negedge bus.clk_i);
      bus.rst_ni = 1'b1;
      expected.delete();
      in_reset = 1'b0;
    endtask

    // Drive every sector, its records after their idle cycles
    task automatic drive();
      int reset_at;
      int slot;
      slot = 0;
      reset_at = test_name == "reset" ? range(1, 20) : -1;
      for (int number = 0; number < sector_total; number++) begin
        vit_sector sector;
        bit abandoned;
        sector = new();
        sector.number = number;
        sector.slot = slot;
        slot = (slot + 1) % SLOTS;
        pick_target(sector);
        sector.groups = pick_groups();
        fill(sector);
        sector_coverage.sample(sector.groups, sector.target_kind, sector.signal_kind,
                               sector.gap[0]);
        expect_sector(sector);
        abandoned = 1'b0;
        for (int record = 0; record <= sector.groups && !abandoned; record++) begin
          repeat (sector.gap[record]) begin
            @(negedge bus.clk_i);
            drive_idle();
          end
          @(negedge bus.clk_i);
          if (record == 0) begin
            jeq_cfg_t cfg;
            cfg = jeq_cfg_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
            cfg.g0 = SAMPLE_W'(sector.g[0]);
            cfg.g1 = SAMPLE_W'(sector.g[1]);
            cfg.g2 = SAMPLE_W'(sector.g[2]);
            bus.cfg_table[sector.slot] = cfg;
          end
          driven_at[$sformatf("%0d/%0d", sector.number, record)] = $realtime;
          bus.hdr = '0;
          bus.hdr.valid = 1'b1;
          bus.hdr.last = record == sector.groups;
          bus.hdr.slot = SLOT_W'(sector.slot);
          bus.hdr.index = GROUP_W'(record);
          if (record < sector.groups) begin
            bus.hdr.acq = sector.acq[record];
            for (int lane = 0; lane < LANES; lane++) begin
              bus.y[lane]   = Y_W'(sector.y[LANES*record+lane]);
              bus.out[lane] = SAMPLE_W'(sector.out[LANES*record+lane]);
            end
            bus.end_state = jeq_end_t'({$urandom, $urandom});
          end else begin
            bus.y = jeq_y_lanes_t'({$urandom, $urandom});
            bus.out = jeq_out_lanes_t'($urandom);
            bus.end_state = sector.end_state;
          end
          // Reset in the middle of a sector, with records of it and of earlier sectors in flight
          if (number == reset_at && record == sector.groups / 2) begin
            reset_dut();
            resets_done++;
            reset_at  = number + range(3, 30);
            abandoned = 1'b1;
          end
        end
        if ((number + 1) % ProgressSectors == 0) begin
          $display("sector %0d of %0d driven, %0d records checked", number + 1, sector_total,
                   records_checked);
        end
      end
      @(negedge bus.clk_i);
      drive_idle();
    endtask

    task automatic run();
      bus.rst_ni = 1'b0;
      drive_idle();
      for (int slot = 0; slot < SLOTS; slot++) bus.cfg_table[slot] = '0;
      cycle = 0;
      @(negedge bus.clk_i);
      period = $realtime;
      @(negedge bus.clk_i);
      period = $realtime - period;
      fork
        monitor();
      join_none
      repeat (ResetCycles) @(negedge bus.clk_i);
      bus.rst_ni = 1'b1;
      in_reset   = 1'b0;
      $display("test %s seed %0d: %0d sectors", test_name, seed, sector_total);
      drive();

      // Drain what is still in flight
      for (int wait_cycle = 0; wait_cycle < DrainLimit && expected.size() != 0; wait_cycle++) begin
        @(negedge bus.clk_i);
      end
      repeat (20) @(negedge bus.clk_i);
      if (expected.size() != 0) begin
        report($sformatf(
               "%0d records never came, first of sector %0d", expected.size(), expected[0].sector));
      end
      if (test_name == "reset" && resets_done == 0) report("no reset was applied");
      if (decided_checked == 0 || flushed_checked == 0 || ends_checked == 0) begin
        report($sformatf(
               "too little checked: %0d decided, %0d flushed, %0d end records",
               decided_checked,
               flushed_checked,
               ends_checked
               ));
      end
      $display(
          "checked %0d records: %0d decided groups, %0d flushed groups, %0d end records, %0d resets",
          records_checked, decided_checked, flushed_checked, ends_checked, resets_done);
      $display("longest decision latency %0d cycles", latency_max);
    endtask
  endclass

endpackage
