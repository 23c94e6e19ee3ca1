// Recursion engine harness testbench

`timescale 1ns / 1ps

module tb_lane_acs_check;

  import bhr_pkg::*;

  localparam time ClockPeriod = 1.666ns;
  localparam int unsigned ResetCycles = 5;
  localparam int unsigned PhaseCycles = 5000;
  localparam int unsigned NumEngines = 8;

  // Reduced size of the proofs and the real size, each forward and backward, chained and plain
  localparam int unsigned SmallWidth = 6;
  localparam int unsigned SmallCost = 4;
  localparam int unsigned SmallLog = 1;
  localparam int unsigned SmallApri = 2;

  // Quadratic terms are drawn up to twice the cap, so that the cap applies
  localparam int unsigned QuadraticWidth = $clog2(COST_CAP + 1) + 1;
  localparam int unsigned SmallQuadraticWidth = $clog2(SmallCost + 1) + 1;

  logic clk;
  logic rst_n;
  logic start;
  logic run;
  logic load;
  logic chain;
  logic apri_bit;
  logic [NumEngines-1:0] spread_reached;
  logic [NumEngines-1:0] compare_reached;

  // Costs drawn at the real size and mapped to the reduced one, caps to caps
  logic [NPAT-1:0][QuadraticWidth-1:0] quadratic;
  logic [NPAT-1:0][LOG_W-1:0] log_term;
  logic [$clog2(APRI_CAP+1)-1:0] apri;
  logic [NPAT-1:0][SmallQuadraticWidth-1:0] small_quadratic;
  logic [NPAT-1:0][$clog2(SmallLog+1)-1:0] small_log;
  logic [$clog2(SmallApri+1)-1:0] small_apri;

  always_comb begin
    for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
      small_quadratic[pattern] = (quadratic[pattern] >= COST_CAP) ?
          SmallQuadraticWidth'(SmallCost + quadratic[pattern] % 4) :
          SmallQuadraticWidth'(quadratic[pattern] % (SmallCost + 1));
      small_log[pattern] = (log_term[pattern] == LTERM_MAX) ? SmallLog :
          $clog2(SmallLog + 1)'(log_term[pattern] % (SmallLog + 1));
    end
    small_apri = (apri == APRI_CAP) ? SmallApri : $clog2(SmallApri + 1)'(apri % (SmallApri + 1));
  end

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
    localparam bit Backward = engine[0];
    localparam bit Small = engine[1];
    localparam bit Chained = !engine[2];

    if (Small) begin : g_small
      bhr_lane_acs_check #(
          .BACKWARD(Backward),
          .CHAINED(Chained),
          .MetricWidth(SmallWidth),
          .CostCap(SmallCost),
          .LogMax(SmallLog),
          .ApriCap(SmallApri)
      ) u_check (
          .clk_i            (clk),
          .rst_ni           (rst_n),
          .quadratic_i      (small_quadratic),
          .log_i            (small_log),
          .apri_i           (small_apri),
          .apri_bit_i       (apri_bit),
          .start_i          (start),
          .run_i            (run),
          .load_i           (load),
          .chain_i          (chain),
          .spread_reached_o (spread_reached[engine]),
          .compare_reached_o(compare_reached[engine])
      );
    end else begin : g_full
      bhr_lane_acs_check #(
          .BACKWARD(Backward),
          .CHAINED(Chained),
          .MetricWidth(METRIC_W),
          .CostCap(COST_CAP),
          .LogMax(LTERM_MAX),
          .ApriCap(APRI_CAP)
      ) u_check (
          .clk_i            (clk),
          .rst_ni           (rst_n),
          .quadratic_i      (quadratic),
          .log_i            (log_term),
          .apri_i           (apri),
          .apri_bit_i       (apri_bit),
          .start_i          (start),
          .run_i            (run),
          .load_i           (load),
          .chain_i          (chain),
          .spread_reached_o (spread_reached[engine]),
          .compare_reached_o(compare_reached[engine])
      );
    end
  end

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  // Count the cycles each bound was reached
  int unsigned spread_hits [NumEngines];
  int unsigned compare_hits[NumEngines];
  int unsigned steps;

  always @(posedge clk) begin
    if (rst_n) begin
      steps += int'(run);
      for (int engine = 0; engine < NumEngines; engine++) begin
        spread_hits[engine] += int'(spread_reached[engine]);
        compare_hits[engine] += int'(compare_reached[engine]);
      end
    end
  end

  function automatic bit chance(input int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Phase settings
  int unsigned march_percent;
  bit march_up;
  int unsigned march_bit;
  int unsigned apri_percent;
  int unsigned idle_percent;
  bit lane_slots;
  int unsigned slot_step;
  bit begun;
  bit start_next;

  // Give one pattern the largest channel cost, with a quadratic term at or above the cap
  task automatic charge(input int unsigned pattern);
    quadratic[pattern] = QuadraticWidth'($urandom_range(2 * COST_CAP + 1, COST_CAP));
    log_term[pattern]  = LOG_W'(LTERM_MAX);
  endtask

  task automatic discharge(input int unsigned pattern);
    quadratic[pattern] = '0;
    log_term[pattern]  = '0;
  endtask

  // Draw the costs of one step
  // Marching phases charge the largest cost to every pattern with one bit set, moving that bit one
  // place a step. Bit k of one step's pattern is bit k + 1 of the next step's, so the charged paths
  // pile up the costs of several steps on one side of a compare, which is how the bounds are
  // reached.
  task automatic draw_costs();
    march_bit = march_up ? (march_bit + 1) % PAT_W : (march_bit + PAT_W - 1) % PAT_W;
    if (chance(10)) begin
      march_bit = $urandom_range(PAT_W - 1);
    end
    for (int unsigned pattern = 0; pattern < NPAT; pattern++) begin
      if (chance(march_percent)) begin
        if (pattern[march_bit]) begin
          charge(pattern);
        end else begin
          discharge(pattern);
        end
      end else if (chance(50)) begin
        if (chance(50)) begin
          charge(pattern);
        end else begin
          discharge(pattern);
        end
      end else begin
        quadratic[pattern] = QuadraticWidth'($urandom_range(2 * COST_CAP + 1));
        log_term[pattern]  = LOG_W'($urandom_range(LTERM_MAX));
      end
    end
    apri_bit = $urandom_range(1);
    if (!chance(apri_percent)) begin
      apri = '0;
    end else if (chance(70)) begin
      apri = APRI_CAP;
    end else begin
      apri = $clog2(APRI_CAP + 1)'($urandom_range(APRI_CAP));
    end
  endtask

  // Start and run as the lane does, or at random
  // Every start follows a cycle that copies the start metrics and does not step, and the chain
  // flag of that copy decides whether the start continues or begins from zero.
  task automatic draw_control();
    if (start_next) begin
      start = 1'b1;
      run = lane_slots || !chance(idle_percent);
      load = 1'b0;
      start_next = 1'b0;
      slot_step = 1;
      begun = begun || (run && !chain);
      return;
    end
    start = 1'b0;
    if (lane_slots && slot_step != 0) begin
      run = 1'b1;
      load = 1'b0;
      slot_step = (slot_step == WIN_BITS - 1) ? 0 : slot_step + 1;
    end else begin
      load = lane_slots ? !chance(idle_percent) : chance(5) || !begun;
      run = !load && !lane_slots && !chance(idle_percent);
    end
    if (load) begin
      chain = begun && chance(50);
      start_next = 1'b1;
    end
  endtask

  task automatic pick_phase();
    int unsigned march_choice[3] = '{0, 90, 100};
    march_percent = march_choice[$urandom_range(2)];
    march_up = chance(50);
    apri_percent = $urandom_range(100);
    idle_percent = $urandom_range(30);
    lane_slots = chance(60);
    slot_step = 0;
    $display("phase: march %0d%% %s, a-priori %0d%%, idle %0d%%, %s", march_percent,
             march_up ? "up" : "down", apri_percent, idle_percent,
             lane_slots ? "lane slots" : "random start and run");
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
    steps  = 0;
    failed = 1'b0;
    begun  = 1'b0;
    for (int engine = 0; engine < NumEngines; engine++) begin
      spread_hits[engine]  = 0;
      compare_hits[engine] = 0;
    end

    // Reset with a falling edge before the first clock, then copy zero metrics for the first start
    rst_n = 1'b1;
    pick_phase();
    draw_costs();
    start = 1'b0;
    run = 1'b0;
    load = 1'b0;
    chain = 1'b0;
    #(ClockPeriod / 4) rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    begun = 1'b0;
    start_next = 1'b0;

    // Run random phases
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      if (cycle % PhaseCycles == 0 && cycle != 0) begin
        pick_phase();
        $display("cycle %0d: %0d steps", cycle, steps);
      end
      draw_costs();
      draw_control();
      @(negedge clk);
    end

    // Require the reduced engines to have reached both bounds
    for (int engine = 0; engine < NumEngines; engine++) begin
      $display("engine %0d: spread bound reached %0d times, compare bound %0d times", engine,
               spread_hits[engine], compare_hits[engine]);
    end
    for (int engine = 0; engine < NumEngines; engine++) begin
      if (engine[1] && (spread_hits[engine] == 0 || compare_hits[engine] == 0)) begin
        $display("reduced engine %0d never reached a bound", engine);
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
