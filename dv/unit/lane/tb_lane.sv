// Detection lane testbench

`timescale 1ns / 1ps

module tb_lane;

  import bhr_pkg::*;
  import lane_tb_pkg::*;

  localparam time ClockPeriod = 1.666ns;
  localparam int ResetCycles = 5;
  localparam int WatchdogCycles = 1_000_000;

  logic clk_i;
  lane_test test;

  lane_if bus (.clk_i(clk_i));

  bhr_lane u_lane (
      .clk_i       (clk_i),
      .rst_ni      (bus.rst_ni),
      .slot_start_i(bus.slot_start),
      .slot_i      (bus.slot),
      .rec_i       (bus.rec),
      .snap_i      (bus.snap),
      .win_valid_o (bus.win_valid),
      .win_o       (bus.win),
      .llr_valid_o (bus.llr_valid),
      .llr_idx_o   (bus.llr_idx),
      .llr_o       (bus.llr)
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
    string profile_name;
    int seed;
    int lane;
    if (!$value$plusargs("profile=%s", profile_name)) profile_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("lane=%d", lane)) lane = 0;
    test = new(bus, profile_name, lane, seed);
    test.prepare();

    // Reset, low before the first rising edge
    bus.rst_ni = 1'b1;
    #(ClockPeriod / 4) bus.rst_ni = 1'b0;
    repeat (ResetCycles) @(posedge clk_i);
    @(negedge clk_i) bus.rst_ni = 1'b1;

    test.run();
    if (test.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
