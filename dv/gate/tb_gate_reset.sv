// Gate-level reset testbench

module tb_gate_reset;

  import bhr_pkg::*;

  localparam time HalfPeriod = 5;
  localparam int ResetCycles = 8;
  localparam int WatchCycles = 2000;
  localparam int ApbWaitLimit = 400;

  logic                    clk = 1'b0;
  logic                    rst_n;

  logic                    s_axis_tvalid = 1'b0;
  logic                    s_axis_tready;
  logic [   S_TDATA_W-1:0] s_axis_tdata = '0;
  logic [   S_TUSER_W-1:0] s_axis_tuser = '0;
  logic                    s_axis_tlast = 1'b0;
  logic                    m_axis_tvalid;
  logic                    m_axis_tready = 1'b1;
  logic [   M_TDATA_W-1:0] m_axis_tdata;
  logic [   M_TUSER_W-1:0] m_axis_tuser;
  logic                    m_axis_tlast;
  logic                    status_valid = 1'b0;
  logic                    status_ready;
  logic [       TAG_W-1:0] status_tag = '0;
  logic                    status_pass = 1'b0;
  logic [  APB_ADDR_W-1:0] paddr = '0;
  logic                    psel = 1'b0;
  logic                    penable = 1'b0;
  logic                    pwrite = 1'b0;
  logic [  APB_DATA_W-1:0] pwdata = '0;
  logic [APB_DATA_W/8-1:0] pstrb = '0;
  logic [             2:0] pprot = '0;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pready;
  logic                    pslverr;

  always #(HalfPeriod) clk = ~clk;

  bhr_ddnp u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tuser_i (s_axis_tuser),
      .s_axis_tlast_i (s_axis_tlast),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tuser_o (m_axis_tuser),
      .m_axis_tlast_o (m_axis_tlast),
      .status_valid_i (status_valid),
      .status_ready_o (status_ready),
      .status_tag_i   (status_tag),
      .status_pass_i  (status_pass),
      .paddr_i        (paddr),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr)
  );

  int errors = 0;
  int cycle = 0;
  bit in_reset = 1'b1;

  // Check the control outputs one unit before each rising edge
  function automatic void check_outputs(string phase);
    logic [4:0] controls;
    controls = {s_axis_tready, m_axis_tvalid, status_ready, pready, pslverr};
    if ($isunknown(controls)) begin
      errors++;
      if (errors <= 20) begin
        $display(
            "cycle %0d, %s: unknown control output: s_axis_tready %b m_axis_tvalid %b status_ready %b pready %b pslverr %b",
            cycle, phase, s_axis_tready, m_axis_tvalid, status_ready, pready, pslverr);
      end
    end else if (in_reset && (s_axis_tready || m_axis_tvalid || status_ready || pready)) begin
      errors++;
      if (errors <= 20) begin
        $display("cycle %0d, in reset: a port is ready or valid", cycle);
      end
    end
  endfunction

  always @(negedge clk) begin
    #(HalfPeriod - 1);
    cycle++;
    check_outputs(in_reset ? "in reset" : "after release");
  end

  initial begin
    logic [APB_DATA_W-1:0] id;
    logic error;
    int waited;

    // Start the design from X and give the reset a falling edge before the first clock edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    $display("reset held for %0d cycles from an unknown start", ResetCycles);
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    $display("reset released at cycle %0d, watching %0d cycles", cycle, WatchCycles);
    repeat (WatchCycles) @(negedge clk);

    // Read the identification register once
    paddr = APB_ADDR_W'(bhr_model_pkg::REG_ID);
    psel  = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    forever begin
      #(HalfPeriod - 1);
      if (pready === 1'b1 || waited >= ApbWaitLimit) break;
      @(negedge clk);
      waited++;
    end
    id = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    if (waited >= ApbWaitLimit) begin
      errors++;
      $display("APB read of ID: no ready within %0d cycles", ApbWaitLimit);
    end else if (id !== bhr_model_pkg::ID_VALUE || error !== 1'b0) begin
      errors++;
      $display("APB read of ID: %h with PSLVERR %b, expected %h without error", id, error,
               bhr_model_pkg::ID_VALUE);
    end else begin
      $display("APB read of ID: %h after %0d wait cycles", id, waited);
    end
    repeat (16) @(negedge clk);

    $display("%0d cycles, %0d errors", cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // End the run if it stalls
  initial begin
    #((2 * (ResetCycles + WatchCycles + ApbWaitLimit + 100)) * HalfPeriod);
    $display("watchdog: the run did not finish");
    $display("TEST FAILED");
    $finish;
  end

endmodule
