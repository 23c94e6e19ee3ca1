// Branch metric unit test

package bmu_tb_pkg;

  import bhr_pkg::*;
  import bhr_model_pkg::bhr_snapshot;
  import bhr_model_pkg::bhr_detector;
  import bhr_model_pkg::gamma_vec_t;
  import bhr_model_pkg::det_coef_t;
  import bhr_model_pkg::COST_CAP;
  import bhr_model_pkg::COST_MAX;
  import bhr_model_pkg::LTERM_MAX;
  import bhr_model_pkg::ERROR_MAX;
  import bhr_model_pkg::APRI_CAP;
  import unit_tb_pkg::*;

  // Corners a branch metric record can reach
  typedef enum int {
    CORNER_SATURATED,
    CORNER_AT_LIMIT,
    CORNER_SQUARE_BELOW_CAP,
    CORNER_SQUARE_AT_CAP,
    CORNER_SQUARE_ABOVE_CAP,
    CORNER_SQUARE_CAPPED,
    CORNER_CAPPED_LTERM_ZERO,
    CORNER_CAPPED_LTERM_MAX,
    CORNER_SUM_OVER_CAP,
    CORNER_COST_INNER,
    CORNER_GAMMA_MAX,
    CORNER_FLAT,
    CORNER_FLAT_CAPPED,
    CORNER_NO_CONTEXT,
    CORNER_CONTEXT1_ONLY,
    CORNER_APRI_MIN,
    CORNER_APRI_ZERO,
    CORNER_APRI_MAX,
    CORNER_APRI_CAPPED,
    CORNER_SA_ZERO,
    CORNER_SA_MAX,
    CORNER_PARITY_SWITCH,
    CORNER_OTHER_CHANGED,
    CORNER_SNAPSHOT_AT_HOLD,
    CORNER_COUNT
  } bmu_corner_e;

  // Scales of the a-priori corner: zero, full scale and a few between
  localparam int ApriScales[6] = '{0, SaMax, 1, 512, 0, SaMax};

  // Patterns of the second instance, the size that the layout runs
  localparam int ReducedPatterns = 16;

  // Expected outputs of one record
  typedef struct {
    int cycle;
    bhr_rec_t rec;
    bit parity;
    int sa;
    gamma_vec_t gamma;
    int apri;
    bit corner[CORNER_COUNT];
  } bmu_expect_t;

  class bmu_predictor;

    static function string rec_text(bhr_rec_t value);
      return $sformatf(
          "y0=%0d y1=%0d y2=%0d ctx1=%0d ctx2=%0d flat=%0d apri=%0d",
          int'(value.y0),
          int'(value.y1),
          int'(value.y2),
          int'(value.ctx1),
          int'(value.ctx2),
          int'(value.flat),
          int'(value.apri)
      );
    endfunction

    // Expected costs and a-priori term of one record, with the corners it reaches
    static function bmu_expect_t predict(int cycle, bhr_rec_t value, bit parity,
                                         bhr_snapshot model);
      bmu_expect_t entry;
      int apri_value = int'(value.apri);
      entry.cycle = cycle;
      entry.rec = value;
      entry.parity = parity;
      entry.sa = model.sa;
      entry.corner = '{default: 0};
      bhr_detector::step_gammas(model, int'(value.y0), int'(value.y1), int'(value.y2), value.ctx1,
                                value.ctx2, value.flat, apri_value, entry.gamma);
      entry.apri = bhr_detector::apri_signed(apri_value, model.sa);

      for (int pattern = 0; pattern < NPAT; pattern++) begin
        det_coef_t coef = model.coef[pattern];
        longint error = bhr_detector::whitened_error(
            coef, int'(value.y0), int'(value.y1), int'(value.y2), value.ctx1, value.ctx2
        );
        longint quadratic = bhr_detector::quadratic_term(
            coef, int'(value.y0), int'(value.y1), int'(value.y2), value.ctx1, value.ctx2
        );
        longint magnitude = (error < 0) ? -error : error;
        bit capped = quadratic > COST_CAP;
        if (value.flat) begin
          if (capped && coef.lterm == LTERM_MAX) entry.corner[CORNER_FLAT_CAPPED] = 1;
          continue;
        end

        // Mark the error and cost corners of the pattern
        if (magnitude > ERROR_MAX) entry.corner[CORNER_SATURATED] = 1;
        if (magnitude == ERROR_MAX || magnitude == ERROR_MAX + 1) begin
          entry.corner[CORNER_AT_LIMIT] = 1;
        end
        if (quadratic == COST_CAP - 1) entry.corner[CORNER_SQUARE_BELOW_CAP] = 1;
        if (quadratic == COST_CAP) entry.corner[CORNER_SQUARE_AT_CAP] = 1;
        if (quadratic == COST_CAP + 1) entry.corner[CORNER_SQUARE_ABOVE_CAP] = 1;
        if (capped) entry.corner[CORNER_SQUARE_CAPPED] = 1;
        if (capped && coef.lterm == 0) entry.corner[CORNER_CAPPED_LTERM_ZERO] = 1;
        if (capped && coef.lterm == LTERM_MAX) entry.corner[CORNER_CAPPED_LTERM_MAX] = 1;
        if (!capped && quadratic + coef.lterm > COST_CAP) entry.corner[CORNER_SUM_OVER_CAP] = 1;
        if (magnitude > 0 && magnitude < ERROR_MAX && quadratic < COST_CAP) begin
          entry.corner[CORNER_COST_INNER] = 1;
        end
        if (entry.gamma[pattern] == COST_MAX + APRI_CAP) entry.corner[CORNER_GAMMA_MAX] = 1;
      end
      entry.corner[CORNER_FLAT] = value.flat;
      entry.corner[CORNER_NO_CONTEXT] = !value.ctx1 && !value.ctx2;
      entry.corner[CORNER_CONTEXT1_ONLY] = value.ctx1 && !value.ctx2;
      entry.corner[CORNER_APRI_MIN] = apri_value == ApriMin;
      entry.corner[CORNER_APRI_ZERO] = apri_value == 0;
      entry.corner[CORNER_APRI_MAX] = apri_value == ApriMax;
      entry.corner[CORNER_APRI_CAPPED] = apri_value != 0 &&
          bhr_detector::apri_term(apri_value, model.sa) == APRI_CAP;
      entry.corner[CORNER_SA_ZERO] = model.sa == 0 && apri_value != 0;
      entry.corner[CORNER_SA_MAX] = model.sa == SaMax && apri_value != 0;
      return entry;
    endfunction

    // Describe every output of one instance that differs from the prediction
    // Patterns that the instance does not build must read 0.
    static function void compare(bmu_expect_t entry, string label, int patterns,
                                 logic [NPAT-1:0][GAMMA_W-1:0] gamma, logic signed [GAMMA_W:0] apri,
                                 ref string differences[$]);
      string where = $sformatf(
          "cycle %0d: %s parity=%0d sa=%0d",
          entry.cycle,
          rec_text(
              entry.rec
          ),
          entry.parity,
          entry.sa
      );
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        int expected = (pattern < patterns) ? entry.gamma[pattern] : 0;
        if (gamma[pattern] !== GAMMA_W'(expected)) begin
          differences.push_back($sformatf(
                                "%s: %s gamma[%0d] expected %0d, seen %0d",
                                where,
                                label,
                                pattern,
                                expected,
                                gamma[pattern]
                                ));
        end
      end
      if (apri !== (GAMMA_W + 1)'(entry.apri)) begin
        differences.push_back(
            $sformatf("%s: %s apri expected %0d, seen %0d", where, label, entry.apri, apri));
      end
    endfunction
  endclass

  covergroup bmu_cg with function sample (
      bit saturated,
      bit square_near_cap,
      bit square_at_cap,
      bit square_capped,
      bit capped_lterm_zero,
      bit capped_lterm_max,
      bit sum_over_cap,
      bit gamma_max,
      bit flat,
      bit flat_capped,
      bit [1:0] context_flags,
      int apri_value,
      int sa,
      bit parity_switched,
      bit other_changed
  );
    saturated_cp: coverpoint saturated;
    square_near_cap_cp: coverpoint square_near_cap;
    square_at_cap_cp: coverpoint square_at_cap;
    square_capped_cp: coverpoint square_capped;
    capped_lterm_zero_cp: coverpoint capped_lterm_zero;
    capped_lterm_max_cp: coverpoint capped_lterm_max;
    sum_over_cap_cp: coverpoint sum_over_cap;
    gamma_max_cp: coverpoint gamma_max;
    flat_cp: coverpoint flat;
    flat_capped_cp: coverpoint flat_capped;
    context_cp: coverpoint context_flags {
      bins none = {2'b00}; bins first_only = {2'b01}; bins both = {2'b11};
    }
    apri_cp: coverpoint apri_value {
      bins most_negative = {ApriMin};
      bins negative = {[ApriMin + 1 : -1]};
      bins zero = {0};
      bins positive = {[1 : ApriMax - 1]};
      bins most_positive = {ApriMax};
    }
    sa_cp: coverpoint sa {bins zero = {0}; bins middle = {[1 : SaMax - 1]}; bins max = {SaMax};}
    apri_sa_cross: cross apri_cp, sa_cp;
    parity_switch_cp: coverpoint parity_switched;
    other_changed_cp: coverpoint other_changed;
  endgroup

  // Driver, checker and stimulus of one test
  class bmu_test;
    localparam int ReportLimit = 20;
    localparam int StopLimit = 1000;
    localparam int ProgressInterval = 5000;
    localparam int SnapshotHold = BMU_LAT + 1;

    virtual bmu_if bus;
    string name;
    int seed;
    int cycle_goal;
    unit_random rng;
    bmu_cg coverage;

    int cycle;
    bhr_snap_t snap_now[2];
    bhr_snap_t snap_next[2];
    bhr_snapshot model_now[2];
    int last_use[2];
    int last_change[2];
    bit last_parity;
    bmu_expect_t pending[$];
    int checked;
    int errors;
    int corner_hits[CORNER_COUNT];

    function new(virtual bmu_if bus_value, string name_value, int seed_value, int cycles);
      bus = bus_value;
      name = name_value;
      seed = seed_value;
      cycle_goal = cycles;
      rng = new(longint'(seed));
      coverage = new();
      snap_now[0] = rng.snapshot();
      snap_now[1] = rng.snapshot();
      snap_next = snap_now;
      foreach (snap_now[copy]) model_now[copy] = unit_math::model_snapshot(snap_now[copy]);
      last_use = '{-1000, -1000};
      last_change = '{-1000, -1000};
      last_parity = 0;
      cycle = 0;
      checked = 0;
      errors = 0;
      corner_hits = '{default: 0};
    endfunction

    function void report(string text);
      errors++;
      if (errors <= ReportLimit) $display("MISMATCH %s seed %0d: %s", name, seed, text);
      if (errors == StopLimit) stop();
    endfunction

    // End a run that has gone wrong everywhere
    // The unit's own assertions fail in every cycle as well, so a full run would write gigabytes of
    // messages.
    function void stop();
      $display("stopped at cycle %0d after %0d mismatches", cycle, errors);
      $display("TEST FAILED");
      $finish;
    endfunction

    // Hold the inputs at legal values through reset
    function void idle_inputs();
      bus.snap = snap_now;
      bus.rec = random_record(0, 0);
      bus.parity = 1'b0;
    endfunction

    // Compare the outputs of the cycle that just ended
    function void check_outputs();
      bmu_expect_t entry;
      string differences[$];
      bit other_changed;
      bit [1:0] context_flags;
      if (pending.size() == 0 || pending[0].cycle + BMU_LAT + 1 != cycle) return;
      entry = pending.pop_front();
      bmu_predictor::compare(entry, "full", NPAT, bus.gamma, bus.apri, differences);
      bmu_predictor::compare(entry, "reduced", ReducedPatterns, bus.reduced_gamma, bus.reduced_apri,
                             differences);
      foreach (differences[index]) report(differences[index]);
      checked++;

      // Count the corners this record reached
      other_changed = last_change[!entry.parity] > entry.cycle &&
          last_change[!entry.parity] <= entry.cycle + BMU_LAT;
      entry.corner[CORNER_OTHER_CHANGED] = other_changed;
      foreach (entry.corner[corner]) begin
        if (entry.corner[corner]) corner_hits[corner]++;
      end
      context_flags = {entry.rec.ctx2, entry.rec.ctx1};
      coverage.sample(
          entry.corner[CORNER_SATURATED],
          entry.corner[CORNER_SQUARE_BELOW_CAP] || entry.corner[CORNER_SQUARE_ABOVE_CAP],
          entry.corner[CORNER_SQUARE_AT_CAP], entry.corner[CORNER_SQUARE_CAPPED],
          entry.corner[CORNER_CAPPED_LTERM_ZERO], entry.corner[CORNER_CAPPED_LTERM_MAX],
          entry.corner[CORNER_SUM_OVER_CAP], entry.corner[CORNER_GAMMA_MAX], entry.rec.flat,
          entry.corner[CORNER_FLAT_CAPPED], context_flags, int'(entry.rec.apri), entry.sa,
          entry.corner[CORNER_PARITY_SWITCH], other_changed);
    endfunction

    // Run one cycle: check, apply snapshot changes, drive a record
    task step(bhr_rec_t value, bit value_parity);
      bmu_expect_t entry;
      @(posedge bus.clk_i);
      check_outputs();
      for (int copy = 0; copy < 2; copy++) begin
        if (snap_next[copy] != snap_now[copy]) begin
          if (cycle < last_use[copy] + SnapshotHold) begin
            $fatal(1, "testbench changed snapshot %0d while in use at cycle %0d", copy, cycle);
          end
          if (cycle == last_use[copy] + SnapshotHold) corner_hits[CORNER_SNAPSHOT_AT_HOLD]++;
          snap_now[copy] = snap_next[copy];
          model_now[copy] = unit_math::model_snapshot(snap_now[copy]);
          last_change[copy] = cycle;
        end
        bus.snap[copy] <= snap_now[copy];
      end
      bus.rec <= value;
      bus.parity <= value_parity;

      // Predict the outputs
      entry = bmu_predictor::predict(cycle, value, value_parity, model_now[value_parity]);
      entry.corner[CORNER_PARITY_SWITCH] = value_parity != last_parity && cycle > 0;
      pending.push_back(entry);

      last_use[value_parity] = cycle;
      last_parity = value_parity;
      cycle++;
      if (cycle % ProgressInterval == 0) begin
        $display("cycle %0d: %0d records checked, %0d mismatches", cycle, checked, errors);
      end
    endtask

    // Let the last records leave the pipeline
    task drain();
      repeat (BMU_LAT + 1) begin
        @(posedge bus.clk_i);
        check_outputs();
        cycle++;
      end
    endtask

    // A copy may change once it has been idle for the hold time
    function bit can_change(int copy);
      return cycle >= last_use[copy] + SnapshotHold;
    endfunction

    // Records
    function int random_sample();
      if (rng.chance(15)) return rng.pick('{SampleMin, SampleMax});
      return rng.range(SampleMin, SampleMax);
    endfunction

    function int random_apri();
      if (rng.chance(30)) return rng.pick('{ApriMin, -1, 0, 1, ApriMax});
      return rng.range(ApriMin, ApriMax);
    endfunction

    function bhr_rec_t random_record(int flat_percent, int context_percent);
      bhr_rec_t value;
      value.y0 = SAMPLE_W'(random_sample());
      value.y1 = SAMPLE_W'(random_sample());
      value.y2 = SAMPLE_W'(random_sample());
      case (rng.chance(
          context_percent
      ) ? rng.range(
          0, 1
      ) : 2)
        0: {value.ctx2, value.ctx1} = 2'b00;
        1: {value.ctx2, value.ctx1} = 2'b01;
        default: {value.ctx2, value.ctx1} = 2'b11;
      endcase
      value.flat  = rng.chance(flat_percent);
      value.apri  = LLR_W'(random_apri());
      value.erase = rng.range(0, 1);
      value.known = rng.range(0, 1);
      value.gap   = DIST_W'(rng.range(0, DIST_SAT));
      return value;
    endfunction

    // Record that drives the limit snapshots to their chosen errors
    function bhr_rec_t limit_record(bit negative);
      bhr_rec_t value = random_record(0, 0);
      value.y0   = SAMPLE_W'(negative ? SampleMin : SampleMax);
      value.y1   = SAMPLE_W'(negative ? SampleMax : SampleMin);
      value.ctx1 = 1'b1;
      return value;
    endfunction

    // Load new snapshots into both copies through the legal order
    task load_snapshots(bhr_snap_t first, bhr_snap_t second);
      for (int copy = 0; copy < 2; copy++) begin
        while (!can_change(copy)) step(random_record(10, 10), !copy);
        snap_next[copy] = copy ? second : first;
        step(random_record(10, 10), !copy);
      end
    endtask

    // Parity runs of one kind
    task run_mixed(int length, int flat_percent, int context_percent);
      repeat (length) step(random_record(flat_percent, context_percent), rng.range(0, 1));
    endtask

    task run_alternate(int length);
      repeat (length) step(random_record(10, 10), !last_parity);
    endtask

    // One copy in use while the other changes in every cycle it may
    task run_solo(int length, bit copy, int change_percent);
      repeat (length) begin
        if (can_change(!copy) && rng.chance(change_percent)) begin
          snap_next[!copy] = rng.chance(50) ? rng.snapshot() : rng.perturb(snap_now[!copy]);
        end
        step(random_record(10, 10), copy);
      end
    endtask

    // Short runs of each parity, so that a copy is often taken up right after its change
    task run_short_runs(int length);
      int done = 0;
      while (done < length) begin
        bit copy = rng.range(0, 1);
        int run = rng.range(1, 3);
        if (can_change(!copy) && rng.chance(50)) snap_next[!copy] = rng.snapshot();
        repeat (run) step(random_record(10, 10), copy);
        done += run;
      end
    endtask

    // Tests
    task test_random();
      load_snapshots(rng.snapshot(), rng.snapshot());
      while (cycle < cycle_goal) begin
        case (rng.range(
            0, 3
        ))
          0: run_mixed(rng.range(20, 200), 10, 10);
          1: run_solo(rng.range(10, 60), rng.range(0, 1), 50);
          2: run_alternate(rng.range(10, 100));
          default: run_short_runs(rng.range(20, 100));
        endcase
      end
    endtask

    // Error magnitude past its limit: samples and means at opposite rails, large taps
    task saturation_corner();
      bhr_snap_t extreme[2];
      for (int copy = 0; copy < 2; copy++) begin
        extreme[copy] = rng.snapshot();
        for (int pattern = 0; pattern < NPAT; pattern++) begin
          bit negative = rng.range(0, 1);
          extreme[copy].det[pattern].m0 = MEAN_W'(negative ? MeanMax : MeanMin);
          extreme[copy].det[pattern].m1 = MEAN_W'(negative ? MeanMax : MeanMin);
          extreme[copy].det[pattern].m2 = MEAN_W'(negative ? MeanMax : MeanMin);
          extreme[copy].det[pattern].t1 = TAP_W'(rng.pick('{TapMin, -TapOne, TapOne, TapMax}));
          extreme[copy].det[pattern].t2 = TAP_W'(rng.pick('{TapMin, -TapOne, TapOne, TapMax}));
        end
      end
      load_snapshots(extreme[0], extreme[1]);
      repeat (150) begin
        bhr_rec_t value = random_record(5, 10);
        bit negative = rng.range(0, 1);
        value.y0 = SAMPLE_W'(negative ? SampleMin : SampleMax);
        value.y1 = SAMPLE_W'(rng.pick('{SampleMin, SampleMax}));
        value.y2 = SAMPLE_W'(rng.pick('{SampleMin, SampleMax}));
        step(value, rng.range(0, 1));
      end
    endtask

    // Error magnitude at its limit
    task limit_corner();
      bhr_snap_t limit_snap[2];
      for (int copy = 0; copy < 2; copy++) begin
        limit_snap[copy] = rng.snapshot();
        for (int pattern = 0; pattern < NPAT; pattern++) begin
          limit_snap[copy].det[pattern] =
              rng.limit_coef(pattern[0], ErrorMagnitudeMax - 2 + pattern / 4);
        end
      end
      load_snapshots(limit_snap[0], limit_snap[1]);
      repeat (100) step(limit_record(rng.range(0, 1)), rng.range(0, 1));
    endtask

    // Quadratic terms at, around and past the cap, on one record with either lterm extreme
    // Kind 4 sets an lterm that lifts an uncapped quadratic term past the cap.
    task cap_corner();
      bhr_snap_t capped[2];
      bhr_rec_t value = random_record(0, 30);
      value.y0 = SAMPLE_W'(rng.range(-64, 63));
      for (int copy = 0; copy < 2; copy++) begin
        capped[copy] = rng.snapshot();
        if (rng.chance(50)) capped[copy].ctl.sa = SA_W'(SaMax);
        for (int pattern = 0; pattern < NPAT; pattern++) begin
          longint quadratic;
          int lterm = rng.pick('{0, LTERM_MAX, rng.range(0, LTERM_MAX)});
          case (rng.range(
              0, 7
          ))
            0: quadratic = COST_CAP - 1;
            1: quadratic = COST_CAP;
            2: quadratic = COST_CAP + 1;
            3: quadratic = COST_CAP + rng.range(2, 3 * COST_CAP);
            4: begin
              quadratic = COST_CAP - rng.range(0, LTERM_MAX - 1);
              lterm = rng.range(COST_CAP - int'(quadratic) + 1, LTERM_MAX);
            end
            5: quadratic = rng.range(1, COST_CAP - 2);
            6: quadratic = rng.range(COST_CAP - LTERM_MAX, COST_CAP + LTERM_MAX);
            default: quadratic = COST_CAP + rng.range(2, 16);
          endcase
          capped[copy].det[pattern] = rng.quadratic_coef(value, quadratic, lterm);
        end
      end
      load_snapshots(capped[0], capped[1]);
      repeat (60) begin
        bhr_rec_t repeated = value;
        repeated.flat  = rng.chance(20);
        repeated.apri  = LLR_W'(random_apri());
        repeated.erase = rng.range(0, 1);
        repeated.known = rng.range(0, 1);
        repeated.gap   = DIST_W'(rng.range(0, DIST_SAT));
        step(repeated, rng.range(0, 1));
      end
    endtask

    // A-priori extremes under one scale
    task apri_corner(int sa);
      bhr_snap_t scaled[2];
      for (int copy = 0; copy < 2; copy++) begin
        scaled[copy] = rng.snapshot();
        scaled[copy].ctl.sa = SA_W'(sa);
      end
      load_snapshots(scaled[0], scaled[1]);
      repeat (120) begin
        bhr_rec_t value = random_record(20, 10);
        value.apri = LLR_W'(rng.pick('{ApriMin, ApriMin + 1, -1, 0, 1, ApriMax - 1, ApriMax}));
        step(value, rng.range(0, 1));
      end
    endtask

    task test_corners();
      $display("corner: error saturation");
      repeat (8) saturation_corner();
      $display("corner: error at the limit");
      repeat (8) limit_corner();
      $display("corner: quadratic term at the cap");
      repeat (12) cap_corner();
      $display("corner: flat steps");
      load_snapshots(rng.snapshot(), rng.snapshot());
      run_mixed(400, 60, 10);
      $display("corner: context flags");
      repeat (2) begin
        load_snapshots(rng.snapshot(), rng.snapshot());
        run_mixed(200, 5, 70);
      end
      $display("corner: a-priori terms");
      foreach (ApriScales[index]) apri_corner(ApriScales[index]);
      repeat (2) apri_corner(rng.sa());
      $display("corner: parity changes");
      repeat (16) begin
        run_solo(rng.range(20, 40), rng.range(0, 1), 100);
        run_alternate(rng.range(20, 40));
        run_short_runs(rng.range(20, 40));
      end
    endtask

    task test_parity();
      load_snapshots(rng.snapshot(), rng.snapshot());
      run_alternate(300);
      while (cycle < cycle_goal) begin
        run_solo(rng.range(12, 40), rng.range(0, 1), 100);
        run_alternate(rng.range(20, 120));
        run_short_runs(rng.range(20, 120));
      end
    endtask

    // Corners that a test must reach
    function void require(bmu_corner_e corner);
      if (corner_hits[corner] == 0) begin
        errors++;
        $display("corner %s was never reached", corner.name());
      end
    endfunction

    task run();
      $display("test %s, seed %0d, %0d cycles", name, seed, cycle_goal);
      case (name)
        "random":  test_random();
        "corners": test_corners();
        "parity":  test_parity();
        default: begin
          errors++;
          $display("unknown test %s", name);
        end
      endcase
      for (int corner = 0; corner < CORNER_COUNT; corner++) require(bmu_corner_e'(corner));
      drain();

      // Summary
      for (int corner = 0; corner < CORNER_COUNT; corner++) begin
        bmu_corner_e corner_name = bmu_corner_e'(corner);
        $display("  %s %0d", corner_name.name(), corner_hits[corner]);
      end
      $display("%0d records checked over %0d cycles, %0d mismatches", checked, cycle, errors);
      if (checked == 0) begin
        errors++;
        $display("no record was checked");
      end
    endtask
  endclass

endpackage
