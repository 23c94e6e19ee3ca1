// Issue check harness testbench

`timescale 1ns / 1ps

module tb_rls_issue_check;

  import bhr_pkg::*;

  localparam time ClockPeriod = 1.666ns;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned PhaseCycles = 2000;
  localparam int unsigned NumCorners = 8;
  localparam string CornerNames[NumCorners] = '{
      "issue",
      "issue from the shadow copy",
      "busy skip",
      "owner skip",
      "hold skip",
      "busy skip in the last busy cycle",
      "issue right after the busy window",
      "last cycle in flight"
  };

  logic clk;
  logic rst_n;
  logic pick_valid;
  logic [PAT_W-1:0] pick_pattern;
  logic [TAG_W-1:0] pick_tag;
  logic signed [2:0][SAMPLE_W-1:0] pick_samples;
  bhr_rls_cfg_t pick_cfg;
  logic hold;
  logic [NPAT-1:0] select;
  logic [NPAT-1:0] dirty;
  bhr_owner_t [NPAT-1:0] owner;
  logic [NumCorners-1:0] corner;

  bhr_rls_issue_check u_check (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .pick_valid_i  (pick_valid),
      .pick_pattern_i(pick_pattern),
      .pick_tag_i    (pick_tag),
      .pick_samples_i(pick_samples),
      .pick_cfg_i    (pick_cfg),
      .hold_i        (hold),
      .select_i      (select),
      .dirty_i       (dirty),
      .owner_i       (owner),
      .issue_o       (corner[0]),
      .shadow_issue_o(corner[1]),
      .busy_skip_o   (corner[2]),
      .owner_skip_o  (corner[3]),
      .hold_skip_o   (corner[4]),
      .busy_end_o    (corner[5]),
      .reissue_o     (corner[6]),
      .flight_end_o  (corner[7])
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  // Count the cycles each corner was reached
  int unsigned hits[NumCorners];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < NumCorners; index++) begin
        hits[index] += int'(corner[index]);
      end
    end
  end

  function automatic bit chance(input int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Phase settings
  int unsigned valid_percent;
  int unsigned hold_percent;
  int unsigned hold_stay_percent;
  int unsigned change_percent;
  int unsigned dirty_percent;
  int unsigned own_percent;
  int unsigned reset_percent;
  int unsigned pattern_pool;
  int unsigned tag_pool;
  logic [PAT_W-1:0] pattern_base;

  task automatic pick_phase();
    int unsigned pools[4] = '{1, 2, 4, NPAT};
    valid_percent = chance(40) ? 100 : $urandom_range(20, 100);
    hold_percent = chance(40) ? 0 : $urandom_range(1, 20);
    hold_stay_percent = $urandom_range(0, 95);
    change_percent = chance(30) ? 0 : $urandom_range(1, 30);
    dirty_percent = $urandom_range(0, 100);
    own_percent = $urandom_range(0, 100);
    reset_percent = chance(20) ? 1 : 0;
    pattern_pool = pools[$urandom_range(3)];
    tag_pool = chance(50) ? 1 : 1 << TAG_W;
    pattern_base = PAT_W'($urandom);
    $display("phase: valid %0d%%, hold %0d%%, %0d patterns, %0d tags, dirty %0d%%, owned %0d%%",
             valid_percent, hold_percent, pattern_pool, tag_pool, dirty_percent, own_percent);
  endtask

  // Draw a new state for one entry
  // An entry is owned by the tag of the candidates or by another owner, as the phase sets.
  task automatic draw_entry(input int unsigned pattern);
    select[pattern] = $urandom_range(1);
    dirty[pattern] = chance(dirty_percent);
    owner[pattern].fw = !chance(own_percent) && chance(50);
    owner[pattern].tag = chance(own_percent) ? pick_tag : TAG_W'($urandom);
  endtask

  // Draw the inputs of one cycle
  task automatic draw_cycle();
    pick_valid = chance(valid_percent);
    pick_pattern = pattern_base + PAT_W'($urandom_range(pattern_pool - 1));
    pick_tag = TAG_W'($urandom_range(tag_pool - 1));
    pick_samples = {3{SAMPLE_W'($urandom)}};
    pick_cfg =
        bhr_rls_cfg_t'($bits(bhr_rls_cfg_t)'({$urandom, $urandom, $urandom, $urandom, $urandom}));
    if (hold) begin
      hold = chance(hold_stay_percent);
    end else begin
      hold = chance(hold_percent);
    end
    for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
      if (chance(change_percent)) begin
        draw_entry(pattern);
      end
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
    for (int index = 0; index < NumCorners; index++) begin
      hits[index] = 0;
    end

    // Reset with a falling edge before the first clock
    rst_n = 1'b1;
    hold = 1'b0;
    pick_tag = '0;
    pick_phase();
    for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
      draw_entry(pattern);
    end
    draw_cycle();
    #(ClockPeriod / 4) rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // Run random phases, with an occasional reset inside a phase
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      if (cycle % PhaseCycles == 0 && cycle != 0) begin
        pick_phase();
        $display("cycle %0d: %0d issues", cycle, hits[0]);
      end
      draw_cycle();
      if (chance(reset_percent) && chance(10)) begin
        rst_n = 1'b0;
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
