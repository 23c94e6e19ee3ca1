// Candidate record checker

interface bhr_cand_if (
    input logic clk_i
);

  logic               valid;
  bhr_pkg::bhr_cand_t cand;

endinterface

package bhr_cand_pkg;

  import bhr_pkg::bhr_cand_t;
  import bhr_pkg::bhr_llr_t;
  import bhr_model_pkg::*;
  import bhr_tb_pkg::*;

  // Output transfer and the candidate record seen with it
  class bhr_cand_item;
    bhr_sector_record record;
    int beat;
    longint cycle;
    bhr_cand_t cand;
  endclass

  class bhr_cand_checker extends bhr_beat_check;
    virtual bhr_cand_if cand_vif;
    virtual bhr_tb_if vif;
    bhr_env env;
    bhr_cand_item pending[$];
    int transfers;
    int checked;
    int erased_bits;
    int gap_exact_63;
    int gap_exact_64;
    int gap_saturated;

    // Per-bit values of the sector under comparison
    bhr_sector_record sector;
    int sector_y[$];
    bit sector_erased[$];
    bit sector_known[$];
    int sector_gap[$];

    function new(virtual bhr_cand_if cand_vif);
      this.cand_vif = cand_vif;
    endfunction

    // Join the test's scoreboard, then check every cycle at the monitor's sample point
    task run(bhr_test test);
      while (test.env == null) @(posedge cand_vif.clk_i);
      env = test.env;
      vif = env.vif;
      env.scoreboard.beat_checks.push_back(this);
      forever begin
        @(negedge vif.clk_i);
        #(SAMPLE_DELAY);
        check_valid();
        compare_ready();
      end
    endtask

    // Check that a record comes with every output transfer and in no other cycle
    function void check_valid();
      bit transfer;
      if (vif.rst_ni !== 1'b1) return;
      transfer = vif.m_axis_tvalid === 1'b1 && vif.m_axis_tready === 1'b1;
      if (cand_vif.valid !== transfer) begin
        env.scoreboard.error($sformatf(
                             "cand_valid is %b in a cycle %s an output transfer",
                             cand_vif.valid,
                             transfer ? "with" : "without"
                             ));
      end else if (transfer && $isunknown(cand_vif.cand)) begin
        env.scoreboard.error($sformatf("candidate record has unknown bits: %h", cand_vif.cand));
      end
    endfunction

    // Keep each output transfer with the sector and beat the scoreboard gave it
    virtual function void output_beat(bhr_sector_record record, int beat);
      bhr_cand_item item;
      transfers++;
      if (cand_vif.valid !== 1'b1) return;
      item = new();
      item.record = record;
      item.beat = beat;
      item.cycle = env.cycle;
      item.cand = cand_vif.cand;
      pending.push_back(item);
    endfunction

    // Compare in output order once the sector's expected values exist
    function void compare_ready();
      while (pending.size() > 0 && pending[0].record.expected != null) begin
        compare(pending.pop_front());
      end
    endfunction

    // Take the sector's bits from the same source as its expected LLRs
    function void load_sector(bhr_sector_record record);
      int y[$];
      bit erase[$];
      sector = record;
      sector_known = {};
      if (record.complete || record.plan == null) begin
        y = record.y;
        erase = record.erase;
      end else begin
        for (int k = 0; k < record.plan.bits(); k++) begin
          y.push_back(record.plan.sample_of(k));
          erase.push_back(record.plan.erase_of(k));
        end
      end
      if (record.plan != null) begin
        for (int k = 0; k < record.plan.bits(); k++) begin
          sector_known.push_back(record.plan.tuser[k/2][2+k%2]);
        end
      end else begin
        env.scoreboard.error($sformatf(
                             "sector %0d: no source plan to give its known bits", record.id));
      end
      sector_y = y;
      bhr_detector::erased_bits(record.snap, y, erase, sector_erased);
      bhr_detector::erasure_gaps(sector_erased, sector_gap);
    endfunction

    function void compare(bhr_cand_item item);
      bhr_sector_record record = item.record;
      int beat = item.beat;
      bit expected_first = (beat == 0);
      bit expected_last = record.complete && beat == record.beats_in() - 1;
      string where;
      if (record != sector) load_sector(record);

      // Leave beats past the sector to the scoreboard
      if (2 * beat + 1 >= record.expected.llr.size()) return;
      checked++;
      where = $sformatf("sector %0d beat %0d (cycle %0d)", record.id, beat, item.cycle);

      // Compare the sector fields
      if (int'(item.cand.tag) != record.tag || item.cand.training != record.training ||
          item.cand.first != expected_first || item.cand.last != expected_last) begin
        env.scoreboard.error($sformatf(
                             "%s: candidate tag/training/first/last expected %0d/%0d/%0d/%0d, seen %0d/%0d/%0d/%0d",
                             where,
                             record.tag,
                             record.training,
                             expected_first,
                             expected_last,
                             item.cand.tag,
                             item.cand.training,
                             item.cand.first,
                             item.cand.last
                             ));
      end

      // Compare both bits
      compare_bit(where, record, 2 * beat, item.cand.bit0);
      compare_bit(where, record, 2 * beat + 1, item.cand.bit1);
    endfunction

    function void compare_bit(string where, bhr_sector_record record, int k, bhr_llr_t seen);
      string differences = "";
      int expected_gap = sector_gap[k];
      bit expected_known = (k < sector_known.size()) ? sector_known[k] : 1'b0;

      // Collect every field that differs
      if (int'($signed(seen.ext)) != record.expected.llr[k]) begin
        differences = {
          differences, $sformatf(" ext %0d/%0d", record.expected.llr[k], $signed(seen.ext))
        };
      end
      if (seen.dec != record.expected.decision[k]) begin
        differences = {
          differences,
          $sformatf(
              " dec %0d/%0d (APP %0d)",
              record.expected.decision[k],
              seen.dec,
              record.expected.app[k]
          )
        };
      end
      if (int'(seen.appmag) != record.expected.app_magnitude[k]) begin
        differences = {
          differences,
          $sformatf(
              " appmag %0d/%0d (APP %0d)",
              record.expected.app_magnitude[k],
              seen.appmag,
              record.expected.app[k]
          )
        };
      end
      if (int'($signed(seen.y)) != sector_y[k]) begin
        differences = {differences, $sformatf(" y %0d/%0d", sector_y[k], $signed(seen.y))};
      end
      if (seen.erase != sector_erased[k]) begin
        differences = {differences, $sformatf(" erase %0d/%0d", sector_erased[k], seen.erase)};
      end
      if (seen.known != expected_known) begin
        differences = {differences, $sformatf(" known %0d/%0d", expected_known, seen.known)};
      end
      if (int'(seen.gap) != expected_gap) begin
        differences = {differences, $sformatf(" gap %0d/%0d", expected_gap, seen.gap)};
      end
      if (differences != "") begin
        env.scoreboard.error($sformatf(
                             "%s bit %0d: candidate field expected/seen%s", where, k, differences));
      end

      // Count the distance cases that reached the check
      if (sector_erased[k]) erased_bits++;
      if (expected_gap == ERASURE_GAP_MAX - 1) gap_exact_63++;
      else if (expected_gap == ERASURE_GAP_MAX) begin
        if (k + ERASURE_GAP_MAX < sector_erased.size() && sector_erased[k+ERASURE_GAP_MAX]) begin
          gap_exact_64++;
        end else begin
          gap_saturated++;
        end
      end
    endfunction

    // Print the count before the verdict
    virtual function void report();
      compare_ready();
      $display(
          "candidate records: %0d transfers, %0d checked; %0d erased bits; gap exactly 63 %0d, exactly 64 %0d, saturated %0d",
          transfers, checked, erased_bits, gap_exact_63, gap_exact_64, gap_saturated);
      if (pending.size() > 0) begin
        env.scoreboard.error($sformatf(
                             "%0d candidate records were never compared, the first from sector %0d beat %0d",
                             pending.size(),
                             pending[0].record.id,
                             pending[0].beat
                             ));
      end
    endfunction
  endclass

endpackage
