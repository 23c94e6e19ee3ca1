// Merge harness testbench

`timescale 1ns / 1ps

module tb_merge_check;

  import bhr_pkg::*;

  localparam time ClockPeriod = 1.666ns;
  localparam int unsigned BeatWidth = WIN_IDX_W - 1;
  localparam int unsigned ResetCycles = 5;
  localparam int unsigned PhaseCycles = 2000;
  localparam int unsigned DrainCycles = 3000;
  localparam int unsigned CatchUpCycles = 1000;
  localparam int unsigned MinWindows = 100;
  localparam int unsigned MinWatched = 50;

  // The lane slot spacing, and the shorter spacing of the proofs, then lanes at full rate
  localparam int unsigned NumHarnesses = 3;
  localparam int unsigned Spacing[NumHarnesses] = '{SLOT_CYCLES, 2, SLOT_CYCLES};
  localparam bit Paced[NumHarnesses] = '{1'b0, 1'b0, 1'b1};
  localparam int unsigned PacedHarness = 2;

  logic clk;
  logic rst_n;
  logic [1:0] hand[NumHarnesses];
  logic [1:0] empty[NumHarnesses];
  logic [TAG_W-1:0] tag[NumHarnesses][2];
  logic [1:0] training[NumHarnesses];
  logic [1:0] first[NumHarnesses];
  logic [1:0] last[NumHarnesses];
  logic [BeatWidth-1:0] beats[NumHarnesses][2];
  bhr_llr_t llr[NumHarnesses][2];
  logic watch[NumHarnesses];
  logic [WIN_IDX_W-1:0] watch_index[NumHarnesses];
  logic watch_lane[NumHarnesses];
  logic m_ready[NumHarnesses];
  logic idle[NumHarnesses];
  logic window_out[NumHarnesses];
  logic watch_out[NumHarnesses];

  for (genvar harness = 0; harness < NumHarnesses; harness++) begin : g_harness
    bhr_merge_check #(
        .SlotSpacing(Spacing[harness]),
        .Paced      (Paced[harness])
    ) u_check (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .hand_i       (hand[harness]),
        .empty_i      (empty[harness]),
        .tag_i        (tag[harness]),
        .training_i   (training[harness]),
        .first_i      (first[harness]),
        .last_i       (last[harness]),
        .beats_i      (beats[harness]),
        .llr_i        (llr[harness]),
        .watch_i      (watch[harness]),
        .watch_index_i(watch_index[harness]),
        .watch_lane_i (watch_lane[harness]),
        .m_ready_i    (m_ready[harness]),
        .idle_o       (idle[harness]),
        .window_out_o (window_out[harness]),
        .watch_out_o  (watch_out[harness])
    );
  end

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  // Percentages of one stimulus phase
  int unsigned empty_percent[NumHarnesses];
  int unsigned hand_percent[NumHarnesses];
  int unsigned ready_percent[NumHarnesses];
  int unsigned short_percent[NumHarnesses];

  // Count windows and watched bits that left
  int unsigned windows[NumHarnesses];
  int unsigned watched[NumHarnesses];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int harness = 0; harness < NumHarnesses; harness++) begin
        windows[harness] += int'(window_out[harness]);
        watched[harness] += int'(watch_out[harness]);
      end
    end
  end

  function automatic bit chance(input int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Draw the choices of one cycle
  task automatic drive_cycle(input int harness, input bit draining);
    for (int lane = 0; lane < 2; lane++) begin
      hand[harness][lane] = draining || chance(hand_percent[harness]);
      empty[harness][lane] = draining || chance(empty_percent[harness]);
      tag[harness][lane] = TAG_W'($urandom);
      training[harness][lane] = chance(20);
      first[harness][lane] = chance(30);
      last[harness][lane] = chance(30);
      beats[harness][lane] = chance(short_percent[harness]) ? BeatWidth'($urandom) : '1;
      llr[harness][lane] = bhr_llr_t'($urandom);
    end
    watch[harness] = chance(60);
    watch_index[harness] = WIN_IDX_W'($urandom);
    watch_lane[harness] = chance(50);
    m_ready[harness] = draining || chance(ready_percent[harness]);

    // Hand on the full-rate schedule and keep the output ready, with the fields the paced check
    // fixes
    if (Paced[harness]) begin
      hand[harness] = {g_harness[PacedHarness].u_check.half_slot, 1'b1};
      m_ready[harness] = 1'b1;
      tag[harness] = '{default: '0};
      training[harness] = '0;
      first[harness] = '0;
      last[harness] = '0;
      llr[harness] = '{default: '0};
    end
  endtask

  task automatic pick_phase(input int harness);
    int unsigned ready_choice[4] = '{100, 80, 40, 5};
    int unsigned hand_choice [3] = '{100, 60, 15};
    empty_percent[harness] = $urandom_range(50, 5);
    hand_percent[harness]  = hand_choice[$urandom_range(2)];
    ready_percent[harness] = ready_choice[$urandom_range(3)];
    short_percent[harness] = $urandom_range(60);
    $display("harness %0d phase: empty %0d%%, hand %0d%%, ready %0d%%, short %0d%%", harness,
             empty_percent[harness], hand_percent[harness], ready_percent[harness],
             short_percent[harness]);
  endtask

  function automatic bit all_idle();
    for (int harness = 0; harness < NumHarnesses; harness++) begin
      if (!idle[harness]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  initial begin
    int unsigned cycles;
    int unsigned seed;
    bit failed;

    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 40000;
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    failed = 1'b0;
    for (int harness = 0; harness < NumHarnesses; harness++) begin
      windows[harness] = 0;
      watched[harness] = 0;
      pick_phase(harness);
      drive_cycle(harness, 1'b0);
    end

    // Reset with a falling edge before the first clock
    rst_n = 1'b1;
    #(ClockPeriod / 4) rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // Run random phases
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      for (int harness = 0; harness < NumHarnesses; harness++) begin
        if (cycle % PhaseCycles == 0 && cycle != 0) begin
          pick_phase(harness);
        end
        drive_cycle(harness, 1'b0);
      end
      if (cycle % PhaseCycles == 0) begin
        for (int harness = 0; harness < NumHarnesses; harness++) begin
          $display("cycle %0d: harness %0d has %0d windows out, %0d watched bits checked", cycle,
                   harness, windows[harness], watched[harness]);
        end
      end
      @(negedge clk);
    end

    // Hand empty positions until both lanes have caught up, then wait for every window
    for (int unsigned cycle = 0; cycle < DrainCycles && !all_idle(); cycle++) begin
      for (int harness = 0; harness < NumHarnesses; harness++) begin
        drive_cycle(harness, 1'b1);
        if (cycle >= CatchUpCycles && !Paced[harness]) begin
          hand[harness] = '0;
        end
      end
      @(negedge clk);
    end

    for (int harness = 0; harness < NumHarnesses; harness++) begin
      $display("harness %0d (slot spacing %0d): %0d windows out, %0d watched bits checked",
               harness, Spacing[harness], windows[harness], watched[harness]);
      if (!idle[harness]) begin
        $display("harness %0d holds windows after %0d drain cycles", harness, DrainCycles);
        failed = 1'b1;
      end
      if (windows[harness] < MinWindows || watched[harness] < MinWatched) begin
        $display("harness %0d saw too little traffic: at least %0d windows and %0d watched bits",
                 harness, MinWindows, MinWatched);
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
