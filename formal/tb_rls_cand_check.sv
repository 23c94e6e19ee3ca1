// Candidate rules harness testbench

`timescale 1ns / 1ps

module tb_rls_cand_check;

  import bhr_pkg::*;

  localparam time ClockPeriod = 1.666ns;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned PhaseCycles = 2000;
  localparam int unsigned MaxBeats = 160;
  localparam int unsigned NumCorners = 8;
  localparam string CornerNames[NumCorners] = '{
      "bit 0 chosen",
      "bit 1 chosen",
      "both bits eligible",
      "skipped below the threshold",
      "skipped for an erasure behind",
      "skipped for an erasure ahead",
      "eligible with an erasure just outside the margin behind",
      "eligible with an erasure just outside the margin ahead"
  };

  logic clk;
  logic rst_n;
  logic cand_valid;
  bhr_cand_t cand;
  bhr_rls_cfg_t cfg;
  logic [NumCorners-1:0] corner;
  logic both_eligible;
  logic edge_behind;
  logic edge_ahead;

  bhr_rls_cand_check u_check (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cand_valid_i    (cand_valid),
      .cand_i          (cand),
      .cfg_i           (cfg),
      .pick_bit0_o     (corner[0]),
      .pick_bit1_o     (corner[1]),
      .both_eligible_o (both_eligible),
      .skip_threshold_o(corner[3]),
      .skip_behind_o   (corner[4]),
      .skip_ahead_o    (corner[5]),
      .edge_behind_o   (edge_behind),
      .edge_ahead_o    (edge_ahead)
  );

  // An edge counts only when the bit is still taken
  assign corner[2] = both_eligible;
  assign corner[6] = edge_behind && corner[0];
  assign corner[7] = edge_ahead && corner[0];

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  // Count the cycles each corner was reached
  int unsigned hits[NumCorners];
  int unsigned transfers;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < NumCorners; index++) begin
        hits[index] += int'(corner[index]);
      end
      transfers += int'(cand_valid);
    end
  end

  function automatic bit chance(input int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Phase settings
  int unsigned valid_percent;
  int unsigned erase_percent;
  int unsigned confident_percent;
  int unsigned enable_percent;
  int unsigned training_percent;
  int unsigned reset_percent;
  int unsigned margin_top;
  int unsigned length_top;

  task automatic pick_phase();
    int unsigned erasures[4] = '{0, 1, 4, 20};
    int unsigned margins [4] = '{0, 3, 8, 63};
    valid_percent = chance(40) ? 100 : $urandom_range(20, 100);
    erase_percent = erasures[$urandom_range(3)];
    confident_percent = chance(50) ? 100 : $urandom_range(50, 100);
    enable_percent = chance(50) ? 100 : 70;
    training_percent = $urandom_range(0, 100);
    reset_percent = chance(20) ? 1 : 0;
    margin_top = margins[$urandom_range(3)];
    length_top = chance(50) ? 8 : MaxBeats;
    $display("phase: valid %0d%%, erased %0d%%, confident %0d%%, margin up to %0d", valid_percent,
             erase_percent, confident_percent, margin_top);
  endtask

  // Draw one sector's bits, with each gap the distance to the next erased bit of the sector
  bhr_llr_t bits[2*MaxBeats];
  int unsigned beats;
  logic training;
  logic [TAG_W-1:0] tag;

  task automatic draw_sector();
    int unsigned gap;
    beats = $urandom_range(1, length_top);
    training = chance(training_percent);
    tag = TAG_W'($urandom);
    for (int unsigned index = 0; index < 2 * beats; index++) begin
      bits[index] = bhr_llr_t'($bits(bhr_llr_t)'({$urandom, $urandom}));
      bits[index].erase = chance(erase_percent);
      bits[index].appmag = chance(confident_percent) ? APPMAG_W'($urandom_range(8, 63)) :
          APPMAG_W'($urandom_range(0, 7));
    end
    gap = DIST_SAT;
    for (int index = 2 * beats - 1; index >= 0; index--) begin
      bits[index].gap = DIST_W'(gap);
      gap = bits[index].erase ? 1 : (gap == DIST_SAT ? DIST_SAT : gap + 1);
    end
  endtask

  // Draw the configuration, which the unit takes only with a first transfer
  task automatic draw_config();
    cfg = bhr_rls_cfg_t'($bits(bhr_rls_cfg_t)'({$urandom, $urandom, $urandom, $urandom, $urandom}));
    cfg.train_en = chance(enable_percent);
    cfg.dd_en = chance(enable_percent);
    cfg.threshold = APPMAG_W'($urandom_range(0, 10));
    cfg.margin = MARGIN_W'($urandom_range(0, margin_top));
  endtask

  int unsigned beat;
  logic sending;

  // Draw the inputs of one cycle
  task automatic draw_cycle();
    draw_config();
    cand_valid = 1'b0;
    cand = bhr_cand_t'($bits(bhr_cand_t)'({$urandom, $urandom, $urandom}));
    if (!chance(valid_percent)) begin
      return;
    end
    if (!sending) begin
      draw_sector();
      beat = 0;
      sending = 1'b1;
    end
    cand_valid = 1'b1;
    cand.tag = tag;
    cand.training = training;
    cand.first = beat == 0;
    cand.last = beat == beats - 1;
    cand.bit0 = bits[2*beat];
    cand.bit1 = bits[2*beat+1];
    beat++;
    if (beat == beats) begin
      sending = 1'b0;
    end
  endtask

  initial begin
    int unsigned cycles;
    int unsigned seed;
    bit failed;

    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 50000;
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    failed = 1'b0;
    transfers = 0;
    for (int index = 0; index < NumCorners; index++) begin
      hits[index] = 0;
    end

    // Reset with a falling edge before the first clock
    rst_n   = 1'b1;
    sending = 1'b0;
    pick_phase();
    cand_valid = 1'b0;
    cand = '0;
    draw_config();
    #(ClockPeriod / 4) rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // Run random phases, with an occasional reset, after which a sector starts afresh
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      if (cycle % PhaseCycles == 0 && cycle != 0) begin
        pick_phase();
        $display("cycle %0d: %0d transfers, %0d chosen", cycle, transfers, hits[0] + hits[1]);
      end
      draw_cycle();
      if (chance(reset_percent) && chance(10)) begin
        rst_n = 1'b0;
        cand_valid = 1'b0;
        sending = 1'b0;
        repeat ($urandom_range(1, ResetCycles)) @(negedge clk);
        rst_n = 1'b1;
      end
      @(negedge clk);
    end

    // Require every corner
    for (int index = 0; index < NumCorners; index++) begin
      $display("%s: %0d", CornerNames[index], hits[index]);
      if (hits[index] == 0) begin
        $display("corner never reached: %s", CornerNames[index]);
        failed = 1'b1;
      end
    end
    if (failed) begin
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
