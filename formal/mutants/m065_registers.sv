// Registers fed with two related report streams

module m065_registers
  import bhr_jeq_pkg::*;
  import m065_relations::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [APB_DATA_W-1:0] pwdata_i,
    input logic [APB_DATA_W/8-1:0] pstrb_i,
    input logic [2:0] pprot_i,
    input logic take_i,
    input logic lost_i,
    input logic report_valid_i,
    input jeq_report_t orig_i,
    input jeq_report_t mutant_i,
    input logic tap_wait_i,
    input jeq_taps_t taps_i
);

  typedef struct packed {
    logic [APB_DATA_W-1:0] prdata;
    logic pready;
    logic pslverr;
    jeq_cfg_t live;
    logic tap_write;
    logic [$clog2(TAPS_TOTAL)-1:0] tap_index;
    jeq_tap_t tap_value;
  } ports_t;

  ports_t orig;
  ports_t mutant;

  bhr_jeq_csr u_orig (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .paddr_i       (paddr_i),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (orig.prdata),
      .pready_o      (orig.pready),
      .pslverr_o     (orig.pslverr),
      .take_i        (take_i),
      .lost_i        (lost_i),
      .live_o        (orig.live),
      .report_valid_i(report_valid_i),
      .report_i      (orig_i),
      .tap_write_o   (orig.tap_write),
      .tap_index_o   (orig.tap_index),
      .tap_value_o   (orig.tap_value),
      .tap_wait_i    (tap_wait_i),
      .taps_i        (taps_i)
  );

  bhr_jeq_csr u_mutant (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .paddr_i       (paddr_i),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (mutant.prdata),
      .pready_o      (mutant.pready),
      .pslverr_o     (mutant.pslverr),
      .take_i        (take_i),
      .lost_i        (lost_i),
      .live_o        (mutant.live),
      .report_valid_i(report_valid_i),
      .report_i      (mutant_i),
      .tap_write_o   (mutant.tap_write),
      .tap_index_o   (mutant.tap_index),
      .tap_value_o   (mutant.tap_value),
      .tap_wait_i    (tap_wait_i),
      .taps_i        (taps_i)
  );

  logic state_equal;

  always_comb begin
    state_equal = u_orig.addr_q == u_mutant.addr_q && u_orig.write_q == u_mutant.write_q &&
        u_orig.wdata_q == u_mutant.wdata_q && u_orig.strb_q == u_mutant.strb_q &&
        u_orig.ratio_written_q == u_mutant.ratio_written_q &&
        u_orig.status_q == u_mutant.status_q && u_orig.reported_q == u_mutant.reported_q &&
        u_orig.last_tag_q == u_mutant.last_tag_q && u_orig.found_q == u_mutant.found_q &&
        u_orig.sync_pos_q == u_mutant.sync_pos_q && u_orig.sse_q == u_mutant.sse_q &&
        u_orig.final_freq_q == u_mutant.final_freq_q &&
        u_orig.final_phase_q == u_mutant.final_phase_q;
    for (int index = 0; index < 10; index++) begin
      state_equal &= u_orig.rw_q[index] == u_mutant.rw_q[index];
    end
    for (int counter = 0; counter < 6; counter++) begin
      state_equal &= u_orig.counts[counter] == u_mutant.counts[counter];
    end
  end

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    // Start both units from one state, held in reset
    if (first_q) begin
      assume (!rst_ni);
      assume (state_equal);
    end

    // The two framing units give reports that differ only in the end state while no report is
    // valid (task sums).
    assume (report_alike(report_valid_i, orig_i, mutant_i));

    if (!first_q) begin
      assert (state_equal);
      assert (orig == mutant);
    end
  end

endmodule
