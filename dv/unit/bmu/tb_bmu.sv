// Branch metric unit testbench

`timescale 1ns / 1ps

module tb_bmu;

  import bhr_pkg::*;
  import bmu_tb_pkg::*;

  localparam time ClockPeriod = 1.666ns;
  localparam int ResetCycles = 5;

  logic clk_i;
  bmu_test test;

  bmu_if bus (.clk_i(clk_i));

  bhr_bmu #(
      .PATTERNS(NPAT)
  ) u_bmu (
      .clk_i   (clk_i),
      .rst_ni  (bus.rst_ni),
      .rec_i   (bus.rec),
      .parity_i(bus.parity),
      .snap_i  (bus.snap),
      .gamma_o (bus.gamma),
      .apri_o  (bus.apri)
  );

  // Reduced build on the same inputs
  bhr_bmu #(
      .PATTERNS(ReducedPatterns)
  ) u_bmu_reduced (
      .clk_i   (clk_i),
      .rst_ni  (bus.rst_ni),
      .rec_i   (bus.rec),
      .parity_i(bus.parity),
      .snap_i  (bus.snap),
      .gamma_o (bus.reduced_gamma),
      .apri_o  (bus.reduced_apri)
  );

  // Generate the clock
  initial begin
    clk_i = 1'b0;
    forever #(ClockPeriod / 2) clk_i = ~clk_i;
  end

  // Stop a hung run
  initial begin
    int cycles;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    repeat (2 * cycles + 20000) @(posedge clk_i);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    string name;
    int seed;
    int cycles;
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    test = new(bus, name, seed, cycles);
    test.idle_inputs();

    // Reset, low before the first rising edge
    bus.rst_ni = 1'b1;
    #(ClockPeriod / 4) bus.rst_ni = 1'b0;
    repeat (ResetCycles) @(posedge clk_i);
    @(negedge clk_i) bus.rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);

    test.run();
    if (test.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
