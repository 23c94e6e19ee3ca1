// Adaptation pipeline testbench

`timescale 1ns / 1ps

module tb_rls;

  import bhr_pkg::*;
  import rls_tb_pkg::*;

  localparam time ClockPeriod = 1.666ns;
  localparam int ResetCycles = 5;

  logic clk_i;
  rls_test test;

  rls_if bus (.clk_i(clk_i));

  bhr_rls u_rls (
      .clk_i       (clk_i),
      .rst_ni      (bus.rst_ni),
      .cand_valid_i(bus.cand_valid),
      .cand_i      (bus.cand),
      .cfg_i       (bus.cfg),
      .hold_i      (bus.hold),
      .select_i    (bus.select),
      .dirty_i     (bus.dirty),
      .owner_i     (bus.owner),
      .src_read_o  (bus.src_read),
      .src_addr_o  (bus.src_addr),
      .src_state_i (bus.src_state),
      .wb_valid_o  (bus.wb_valid),
      .wb_pattern_o(bus.wb_pattern),
      .wb_tag_o    (bus.wb_tag),
      .wb_state_o  (bus.wb_state),
      .inflight_o  (bus.inflight),
      .end_valid_o (bus.end_valid),
      .end_tag_o   (bus.end_tag),
      .ev_o        (bus.ev)
  );

  // Observe the issue and the arithmetic's inputs
  assign bus.issue_valid = u_rls.issue_valid;
  assign bus.issue_pattern = u_rls.issue_pattern;
  assign bus.issue_tag = u_rls.issue_tag;
  assign bus.issue_samples = u_rls.issue_samples;
  assign bus.issue_forget_k = u_rls.issue_forget_k;
  assign bus.math_valid = u_rls.u_math.valid_i;
  assign bus.math_state = u_rls.u_math.state_i;
  assign bus.math_samples = u_rls.u_math.samples_i;
  assign bus.math_forget_k = u_rls.u_math.forget_k_i;
  assign bus.math_cfg = u_rls.u_math.cfg_i;
  assign bus.math_side = u_rls.u_math.side_i;

  // Generate the clock
  initial begin
    clk_i = 1'b0;
    forever #(ClockPeriod / 2) clk_i = ~clk_i;
  end

  // Stop a hung run
  initial begin
    int cycles;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    repeat (cycles + 20000) @(posedge clk_i);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    string profile_name;
    int seed;
    int cycles;
    if (!$value$plusargs("profile=%s", profile_name)) profile_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    test = new(bus, profile_name, seed, cycles);
    test.idle_inputs();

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
