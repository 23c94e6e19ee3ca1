// Timing loop testbench

`timescale 1ns / 1ps

module tb_jeq_timing;

  import bhr_jeq_pkg::*;
  import timing_tb_pkg::*;

  localparam time ClockPeriod = 1.5625ns;
  localparam int ResetCycles = 5;

  logic clk_i;
  timing_test test;

  timing_if bus (.clk_i(clk_i));

  bhr_jeq_intake u_intake (
      .clk_i       (clk_i),
      .rst_ni      (bus.rst_ni),
      .s_valid_i   (bus.s_valid),
      .s_ready_o   (bus.s_ready),
      .s_data_i    (bus.s_data),
      .s_user_i    (bus.s_user),
      .s_last_i    (bus.s_last),
      .slot_free_i (bus.slot_free),
      .slot_next_i (bus.slot_next),
      .take_o      (bus.take),
      .take_slot_o (bus.take_slot),
      .take_tag_o  (bus.take_tag),
      .lost_o      (bus.lost),
      .head_o      (bus.head),
      .head_valid_o(bus.head_valid),
      .next_o      (bus.next),
      .next_valid_o(bus.next_valid),
      .pop_i       (bus.pop),
      .keep_i      (bus.keep),
      .window_o    (bus.window)
  );

  bhr_jeq_timing u_dut (
      .clk_i           (clk_i),
      .rst_ni          (bus.rst_ni),
      .head_i          (bus.head),
      .head_valid_i    (bus.head_valid),
      .next_i          (bus.next),
      .next_valid_i    (bus.next_valid),
      .pop_o           (bus.pop),
      .keep_o          (bus.keep),
      .cfg_slot_o      (bus.cfg_slot),
      .cfg_i           (bus.cfg),
      .place_hdr_o     (bus.place_hdr),
      .place_instants_o(bus.place_instants),
      .place_end_o     (bus.place_end),
      .fir_hdr_i       (bus.fir_hdr),
      .fir_y_i         (bus.fir_y),
      .dec_i           (bus.dec),
      .mark_valid_i    (bus.mark_valid),
      .mark_slot_i     (bus.mark_slot),
      .mark_group_i    (bus.mark_group)
  );

  for (genvar reader = 0; reader < READERS; reader++) begin : gen_interp
    bhr_jeq_interp #(
        .Reader(reader)
    ) u_interp (
        .clk_i     (clk_i),
        .rst_ni    (bus.rst_ni),
        .hdr_i     (bus.place_hdr),
        .instants_i(bus.place_instants),
        .end_i     (bus.place_end),
        .window_i  (bus.window),
        .hdr_o     (bus.u_hdr[reader]),
        .u_o       (bus.u[reader]),
        .end_o     (bus.u_end[reader])
    );
  end

  // Observe the placement decision and the loop state
  assign bus.dut_active = u_dut.active_q;
  assign bus.dut_place = u_dut.place;
  assign bus.dut_finish = u_dut.finish;
  assign bus.dut_start = u_dut.start;
  assign bus.dut_index = u_dut.step_q.index;
  assign bus.dut_base = u_dut.base_q;
  assign bus.dut_read = u_dut.read;
  assign bus.dut_read_key = u_dut.read_key;
  assign bus.dut_jump_valid = u_dut.jump_valid;

  // Generate the clock
  initial begin
    clk_i = 1'b0;
    forever #(ClockPeriod / 2) clk_i = ~clk_i;
  end

  // Stop a hung run
  initial begin
    int sectors;
    if (!$value$plusargs("sectors=%d", sectors)) sectors = 40;
    repeat (sectors * 3000 + 20000) @(posedge clk_i);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    string profile;
    int seed;
    int sectors;
    int fir_delay;
    int vit_delay;
    if (!$value$plusargs("profile=%s", profile)) profile = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sectors=%d", sectors)) sectors = 40;
    if (!$value$plusargs("fir_delay=%d", fir_delay)) fir_delay = 9;
    if (!$value$plusargs("vit_delay=%d", vit_delay)) vit_delay = 13;
    foreach (bus.cfg_table[slot]) bus.cfg_table[slot] = '0;
    test = new(bus, profile, seed, sectors, fir_delay, vit_delay);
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
