// Joint FIR and LMS testbench

`timescale 1ns / 1ps

module tb_jeq_fir_lms;

  import bhr_jeq_pkg::*;
  import jeq_fir_lms_tb_pkg::*;

  localparam time ClockPeriod = 1.562ns;
  localparam int WatchdogCycles = 2_000_000;

  logic clk_i;
  jeq_coefs_t coef;
  jeq_cfg_t cfg;
  fir_lms_test test;

  jeq_fir_lms_if bus (.clk_i(clk_i));

  // Read port of the sector configurations
  assign cfg = bus.cfg_table[bus.cfg_slot];

  bhr_jeq_lms u_lms (
      .clk_i      (clk_i),
      .rst_ni     (bus.rst_ni),
      .hdr_i      (bus.hdr),
      .u_i        (bus.u),
      .coef_o     (coef),
      .err_i      (bus.err),
      .cfg_slot_o (bus.cfg_slot),
      .cfg_i      (cfg),
      .tap_write_i(bus.tap_write),
      .tap_index_i(bus.tap_index),
      .tap_value_i(bus.tap_value),
      .tap_wait_o (bus.tap_wait),
      .take_i     (bus.take),
      .take_slot_i(bus.take_slot),
      .taps_o     (bus.taps)
  );

  bhr_jeq_fir u_fir (
      .clk_i (clk_i),
      .rst_ni(bus.rst_ni),
      .hdr_i (bus.hdr),
      .u_i   (bus.u),
      .end_i (bus.end_state),
      .coef_i(coef),
      .hdr_o (bus.fir_hdr),
      .y_o   (bus.fir_y),
      .out_o (bus.fir_out),
      .end_o (bus.fir_end)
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
    if (!$value$plusargs("sectors=%d", sectors)) sectors = 100;
    test = new(bus, test_name, seed, sectors);
    test.run();
    if (test.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
