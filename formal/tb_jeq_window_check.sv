// Equalizer raw window and clamp harness testbench

`timescale 1ns / 1ps

module tb_jeq_window_check;

  import bhr_jeq_pkg::*;

  localparam time ClockPeriod = 1.562ns;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned PhaseCycles = 5000;
  localparam int unsigned FirDelay = 5;
  localparam int unsigned DecisionDelay = 9;
  localparam int unsigned NumCorners = 8;
  localparam string CornerNames[NumCorners] = '{
      "advance at its lower clamp",
      "advance at its upper clamp",
      "frequency term at 0",
      "frequency term at its maximum",
      "sector started",
      "group placed",
      "tap read from the older half of the window",
      "tap read of the newest sample"
  };

  logic clk;
  logic rst_n;
  logic s_valid;
  logic [TAG_W-1:0] s_user;
  logic s_last;
  logic slot_free;
  logic [SLOT_W-1:0] slot_next;
  jeq_cfg_t cfg;
  jeq_hdr_t fir_hdr;
  jeq_y_lanes_t fir_y;
  jeq_decision_t dec;
  logic mark_valid;
  logic [SLOT_W-1:0] mark_slot;
  logic [GROUP_W-1:0] mark_group;
  jeq_hdr_t place_hdr;
  logic [NumCorners-1:0] corner;

  bhr_jeq_window_check u_check (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s_valid_i     (s_valid),
      .s_user_i      (s_user),
      .s_last_i      (s_last),
      .slot_free_i   (slot_free),
      .slot_next_i   (slot_next),
      .cfg_i         (cfg),
      .fir_hdr_i     (fir_hdr),
      .fir_y_i       (fir_y),
      .dec_i         (dec),
      .mark_valid_i  (mark_valid),
      .mark_slot_i   (mark_slot),
      .mark_group_i  (mark_group),
      .place_hdr_o   (place_hdr),
      .sector_start_o(corner[4]),
      .read_oldest_o (corner[6]),
      .read_newest_o (corner[7]),
      .clamp_ends_o  (corner[3:0])
  );

  assign corner[5] = place_hdr.valid && !place_hdr.last;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  function automatic bit chance(input int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Count the cycles each corner was reached
  int unsigned hits[NumCorners];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < NumCorners; index++) begin
        hits[index] += int'(corner[index]);
      end
    end
  end

  // Phase settings
  int unsigned valid_percent;
  int unsigned free_percent;
  int unsigned beats_top;
  int unsigned delay_top;
  int unsigned shift_top;
  int unsigned mark_percent;
  int unsigned reset_percent;

  task automatic pick_phase();
    int unsigned lengths[4] = '{2, 12, 60, 400};
    valid_percent = chance(50) ? 100 : $urandom_range(50, 100);
    free_percent = chance(70) ? 100 : $urandom_range(20, 100);
    beats_top = lengths[$urandom_range(3)];
    delay_top = chance(50) ? 63 : $urandom_range(0, 8);
    shift_top = chance(50) ? 4 : 20;
    mark_percent = $urandom_range(0, 10);
    reset_percent = chance(20) ? 1 : 0;
    $display("phase: valid %0d%%, free %0d%%, up to %0d beats, delays up to %0d, shifts up to %0d",
             valid_percent, free_percent, beats_top, delay_top, shift_top);
  endtask

  // Draw the configuration, which the timing unit takes at each sector's start
  task automatic draw_config();
    logic [FREQ_W-1:0] ratios[4] = '{'0, FREQ_MAX, '1, RATIO_RESET};
    cfg = jeq_cfg_t'($bits(jeq_cfg_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                        $urandom, $urandom}));
    cfg.ratio = chance(30) ? ratios[$urandom_range(3)] : FREQ_W'($urandom_range(0, FREQ_MAX));
    cfg.r1_delay = SKEW_W'($urandom_range(0, delay_top));
    cfg.r2_delay = SKEW_W'($urandom_range(0, delay_top));
    cfg.kp_acq = SHIFT_W'($urandom_range(0, shift_top));
    cfg.ki_acq = SHIFT_W'($urandom_range(0, shift_top));
    cfg.kp_trk = SHIFT_W'($urandom_range(0, shift_top));
    cfg.ki_trk = SHIFT_W'($urandom_range(0, shift_top));
    cfg.acq_groups = 8'($urandom_range(0, 90));
  endtask

  // Return the placement records as FIR records and as decisions
  jeq_hdr_t fir_line[FirDelay];
  jeq_hdr_t dec_line[DecisionDelay];
  logic marked;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < FirDelay; stage++) begin
        fir_line[stage] <= '0;
      end
      for (int stage = 0; stage < DecisionDelay; stage++) begin
        dec_line[stage] <= '0;
      end
    end else begin
      fir_line[0] <= place_hdr;
      for (int stage = 1; stage < FirDelay; stage++) begin
        fir_line[stage] <= fir_line[stage-1];
      end
      dec_line[0] <= fir_line[FirDelay-1];
      for (int stage = 1; stage < DecisionDelay - FirDelay; stage++) begin
        dec_line[stage] <= dec_line[stage-1];
      end
    end
  end

  // Draw the inputs of one cycle
  int unsigned beat;
  int unsigned beats;

  task automatic draw_cycle();
    draw_config();
    fir_hdr = fir_line[FirDelay-1];
    for (int lane = 0; lane < LANES; lane++) begin
      fir_y[lane] = chance(20) ? (chance(50) ? 16'sh7fff : -16'sh8000) : jeq_y_t'($urandom);
    end
    dec = jeq_decision_t'($bits(jeq_decision_t)'({$urandom, $urandom, $urandom, $urandom, $urandom,
                                                  $urandom, $urandom, $urandom}));
    dec.hdr = dec_line[DecisionDelay-FirDelay-1];
    dec.decided = 1'b1;
    mark_valid = 1'b0;
    mark_slot = dec.hdr.slot;
    mark_group = dec.hdr.index;
    if (dec.hdr.valid && !dec.hdr.last && dec.hdr.index == '0) begin
      marked = 1'b0;
    end
    if (dec.hdr.valid && !dec.hdr.last && !marked && chance(mark_percent)) begin
      mark_valid = 1'b1;
      marked = 1'b1;
    end
    slot_free = chance(free_percent);
    s_valid = chance(valid_percent);
    s_user = TAG_W'($urandom);
    s_last = 1'b0;
    if (s_valid) begin
      if (beat == 0) begin
        beats = $urandom_range(1, beats_top);
      end
      beat++;
      if (beat == beats) begin
        s_last = 1'b1;
        beat   = 0;
      end
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_next <= '0;
    end else if (u_check.u_intake.take_o) begin
      slot_next <= slot_next + 1'b1;
    end
  end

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
    for (int index = 0; index < NumCorners; index++) begin
      hits[index] = 0;
    end

    // Reset with a falling edge before the first clock
    rst_n  = 1'b1;
    beat   = 0;
    marked = 1'b0;
    pick_phase();
    s_valid = 1'b0;
    s_user = '0;
    s_last = 1'b0;
    slot_free = 1'b1;
    mark_valid = 1'b0;
    mark_slot = '0;
    mark_group = '0;
    fir_hdr = '0;
    fir_y = '0;
    dec = '0;
    draw_config();
    #(ClockPeriod / 4) rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // Run random phases, with an occasional reset, after which a sector starts afresh
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      if (cycle % PhaseCycles == 0 && cycle != 0) begin
        pick_phase();
        $display("cycle %0d: %0d sectors, %0d groups", cycle, hits[4], hits[5]);
      end
      draw_cycle();
      if (chance(reset_percent) && chance(5)) begin
        rst_n = 1'b0;
        s_valid = 1'b0;
        beat = 0;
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
