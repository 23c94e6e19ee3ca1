// RLS arithmetic testbench

`timescale 1ns / 1ps

module tb_rls_math;

  import bhr_pkg::*;
  import rls_math_tb_pkg::*;

  localparam time ClockPeriod = 1.666ns;
  localparam int ResetCycles = 5;

  logic clk_i;
  rls_math_test test;

  rls_math_if #(.SIDE_W(SideW)) bus (.clk_i(clk_i));

  bhr_rls_math #(
      .SIDE_W(SideW)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (bus.rst_ni),
      .valid_i   (bus.valid_i),
      .state_i   (bus.state_i),
      .samples_i (bus.samples_i),
      .forget_k_i(bus.forget_k_i),
      .cfg_i     (bus.cfg_i),
      .side_i    (bus.side_i),
      .valid_o   (bus.valid_o),
      .state_o   (bus.state_o),
      .diverge_o (bus.diverge_o),
      .side_o    (bus.side_o)
  );

  // Generate the clock
  initial begin
    clk_i = 1'b0;
    forever #(ClockPeriod / 2) clk_i = ~clk_i;
  end

  // Stop a hung run
  initial begin
    int updates;
    if (!$value$plusargs("updates=%d", updates)) updates = 20000;
    repeat (4 * updates + 50000) @(posedge clk_i);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    string name;
    int seed;
    int updates;
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("updates=%d", updates)) updates = 20000;
    test = new(bus, name, seed, updates);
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
