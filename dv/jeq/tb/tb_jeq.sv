// Equalizer top-level testbench

module tb_jeq;

  import bhr_jeq_tb_pkg::*;

  localparam time HalfPeriod = 5;

  logic clk = 1'b0;

  bhr_jeq_tb_if tb_if (.clk_i(clk));

  always #(HalfPeriod) clk = ~clk;

  // Let the flops take the reset before the quiet check starts
  // The block's reset stays low from time 0 without an edge when its synchronizer starts at 0, and
  // the flops then take it only at the first clock edge.
  logic checks_on = 1'b0;
  initial #(6 * HalfPeriod) checks_on = 1'b1;

  bhr_jeq u_dut (
      .clk_i          (clk),
      .rst_ni         (tb_if.rst_ni),
      .s_axis_tvalid_i(tb_if.s_axis_tvalid),
      .s_axis_tready_o(tb_if.s_axis_tready),
      .s_axis_tdata_i (tb_if.s_axis_tdata),
      .s_axis_tuser_i (tb_if.s_axis_tuser),
      .s_axis_tlast_i (tb_if.s_axis_tlast),
      .m_axis_tvalid_o(tb_if.m_axis_tvalid),
      .m_axis_tready_i(tb_if.m_axis_tready),
      .m_axis_tdata_o (tb_if.m_axis_tdata),
      .m_axis_tkeep_o (tb_if.m_axis_tkeep),
      .m_axis_tuser_o (tb_if.m_axis_tuser),
      .m_axis_tlast_o (tb_if.m_axis_tlast),
      .paddr_i        (tb_if.paddr),
      .psel_i         (tb_if.psel),
      .penable_i      (tb_if.penable),
      .pwrite_i       (tb_if.pwrite),
      .pwdata_i       (tb_if.pwdata),
      .pstrb_i        (tb_if.pstrb),
      .pprot_i        (tb_if.pprot),
      .prdata_o       (tb_if.prdata),
      .pready_o       (tb_if.pready),
      .pslverr_o      (tb_if.pslverr)
  );

  // Hold the output payload while stalled
  logic [bhr_jeq_pkg::M_TDATA_W+bhr_jeq_pkg::M_TUSER_W+bhr_jeq_pkg::LANES:0] out_payload;
  assign out_payload = {
    tb_if.m_axis_tdata, tb_if.m_axis_tkeep, tb_if.m_axis_tuser, tb_if.m_axis_tlast
  };

  property output_held_p;
    @(posedge clk) disable iff (!tb_if.rst_ni)
    tb_if.m_axis_tvalid && !tb_if.m_axis_tready |=> tb_if.m_axis_tvalid && $stable(
        out_payload
    );
  endproperty
  OutputHeld_A :
  assert property (output_held_p)
  else $error("m_axis payload changed or valid fell while stalled");

  // Keep every port quiet while the reset input is low
  property quiet_in_reset_p;
    @(posedge clk) disable iff (!checks_on)
    !tb_if.rst_ni |-> !tb_if.s_axis_tready && !tb_if.pready && !tb_if.m_axis_tvalid;
  endproperty
  QuietInReset_A :
  assert property (quiet_in_reset_p)
  else $error("a port is ready or valid while rst_ni is low");

  // Known control outputs outside reset
  property known_outputs_p;
    @(posedge clk) disable iff (!tb_if.rst_ni) !$isunknown(
        {tb_if.s_axis_tready, tb_if.m_axis_tvalid, tb_if.pready, tb_if.pslverr}
    );
  endproperty
  KnownOutputs_A :
  assert property (known_outputs_p)
  else $error("a control output is unknown");

  // Pick the test and run it
  initial begin
    jeq_test test;
    string name;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    test = jeq_test_factory::create(name);
    if (test == null) begin
      $display("unknown test %s", name);
      $display("TEST FAILED");
      $finish;
    end
    test.setup(tb_if, name, seed);
    test.run();
    $finish;
  end

endmodule
