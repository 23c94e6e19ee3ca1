// Tentative Viterbi testbench

`timescale 1ns / 1ps

module tb_jeq_vit;

  import bhr_jeq_pkg::*;
  import jeq_vit_tb_pkg::*;

  localparam time ClockPeriod = 1.562ns;
  localparam int WatchdogCycles = 2_000_000;

  logic clk_i;
  jeq_cfg_t cfg;
  vit_test test;

  jeq_vit_if bus (.clk_i(clk_i));

  // Read port of the sector configurations
  assign cfg = bus.cfg_table[bus.cfg_slot];

  bhr_jeq_vit u_vit (
      .clk_i     (clk_i),
      .rst_ni    (bus.rst_ni),
      .hdr_i     (bus.hdr),
      .y_i       (bus.y),
      .out_i     (bus.out),
      .end_i     (bus.end_state),
      .cfg_slot_o(bus.cfg_slot),
      .cfg_i     (cfg),
      .decision_o(bus.decision)
  );

  // Generate the clock
  initial begin
    clk_i = 1'b0;
    forever #(ClockPeriod / 2) clk_i = ~clk_i;
  end

  // Stop a hung run
  initial begin
    repeat (WatchdogCycles) @(posedge clk_i);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    string test_name;
    int seed;
    int sectors;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sectors=%d", sectors)) sectors = 200;
    test = new(bus, test_name, seed, sectors);
    test.run();
    if (test.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
