// Adaptation testbench

module tb_adapt;

  import bhr_adapt_pkg::*;

  localparam time HalfPeriod = 5;

  logic clk = 1'b0;

  bhr_tb_if tb_if (.clk_i(clk));
  bhr_adapt_if adapt_if (.clk_i(clk));

  always #(HalfPeriod) clk = ~clk;

  bhr_ddnp u_dut (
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
      .m_axis_tuser_o (tb_if.m_axis_tuser),
      .m_axis_tlast_o (tb_if.m_axis_tlast),
      .status_valid_i (tb_if.status_valid),
      .status_ready_o (tb_if.status_ready),
      .status_tag_i   (tb_if.status_tag),
      .status_pass_i  (tb_if.status_pass),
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

  // Probe the issued updates
  assign adapt_if.valid    = u_dut.u_rls.issue_valid;
  assign adapt_if.pattern  = u_dut.u_rls.issue_pattern;
  assign adapt_if.tag      = u_dut.u_rls.issue_tag;
  assign adapt_if.samples  = u_dut.u_rls.issue_samples;
  assign adapt_if.forget_k = 4'(u_dut.u_rls.issue_forget_k);

  initial begin
    bhr_adapt_test test;
    test = new(tb_if, adapt_if);
    test.run();
  end

endmodule
