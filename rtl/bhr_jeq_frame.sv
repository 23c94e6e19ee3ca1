// Equalizer framing

`include "bhr_assert.svh"

module bhr_jeq_frame
  import bhr_jeq_pkg::*;
  import bhr_jeq_frame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,  // verilator lint_off SYNCASYNCNET // disable iff of the assertions samples the reset

    input jeq_decision_t decision_i,

    output logic     [SLOT_W-1:0] cfg_slot_o,
    input  jeq_cfg_t              cfg_i,

    input  logic              take_i,
    input  logic [SLOT_W-1:0] take_slot_i,
    output logic              slot_free_o,
    output logic [SLOT_W-1:0] slot_next_o,

    output logic               mark_valid_o,
    output logic [ SLOT_W-1:0] mark_slot_o,
    output logic [GROUP_W-1:0] mark_group_o,

    output jeq_lms_err_t lms_err_o,

    output logic        report_valid_o,
    output jeq_report_t report_o,

    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
    output logic [M_TDATA_W-1:0] m_axis_tdata_o,
    output logic [    LANES-1:0] m_axis_tkeep_o,
    output logic [M_TUSER_W-1:0] m_axis_tuser_o,
    output logic                 m_axis_tlast_o
);

  frame_rec_t synced;
  frame_rec_t sent;
  logic close_taken;
  logic [SLOT_W-1:0] close_slot;
  logic [SLOT_W-1:0] report_slot;

  // Search the mark and mark the data
  bhr_jeq_frame_sync u_sync (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .decision_i  (decision_i),
      .cfg_slot_o  (cfg_slot_o),
      .cfg_i       (cfg_i),
      .mark_valid_o(mark_valid_o),
      .mark_slot_o (mark_slot_o),
      .mark_group_o(mark_group_o),
      .lms_err_o   (lms_err_o),
      .rec_o       (synced)
  );

  // Form and send the beats
  bhr_jeq_frame_out u_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rec_i          (synced),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .close_taken_o  (close_taken),
      .close_slot_o   (close_slot),
      .rec_o          (sent)
  );

  // Sum the squared errors and report
  bhr_jeq_frame_sse u_sse (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rec_i         (sent),
      .report_valid_o(report_valid_o),
      .report_slot_o (report_slot),
      .report_o      (report_o)
  );

  // Hand out and free the slots
  // Slots are taken and freed in order. The oldest slot is released in the cycle of the later
  // of its two events, its closing beat taken and its report, so that it is free from the next
  // cycle. Only the first of the two events is recorded.
  logic [SLOT_W:0] held_q;
  logic [SLOT_W:0] held_d;
  logic [SLOT_W-1:0] next_q;
  logic [SLOT_W-1:0] oldest_q;
  logic [SLOTS-1:0] taken_q;
  logic [SLOTS-1:0] taken_d;
  logic [SLOTS-1:0] reported_q;
  logic [SLOTS-1:0] reported_d;
  logic oldest_taken;
  logic oldest_reported;
  logic release_slot;

  assign oldest_taken = taken_q[oldest_q] || close_taken && close_slot == oldest_q;
  assign oldest_reported = reported_q[oldest_q] || report_valid_o && report_slot == oldest_q;
  assign release_slot = held_q != '0 && oldest_taken && oldest_reported;

  always_comb begin
    taken_d = taken_q;
    reported_d = reported_q;
    if (close_taken) begin
      taken_d[close_slot] = 1'b1;
    end
    if (report_valid_o) begin
      reported_d[report_slot] = 1'b1;
    end
    if (release_slot) begin
      taken_d[oldest_q] = 1'b0;
      reported_d[oldest_q] = 1'b0;
    end
  end

  assign held_d = held_q + (SLOT_W + 1)'(take_i) - (SLOT_W + 1)'(release_slot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      next_q <= '0;
      oldest_q <= '0;
      taken_q <= '0;
      reported_q <= '0;
    end else begin
      held_q <= held_d;
      next_q <= next_q + SLOT_W'(take_i);
      oldest_q <= oldest_q + SLOT_W'(release_slot);
      taken_q <= taken_d;
      reported_q <= reported_d;
    end
  end

  assign slot_free_o = held_q != (SLOT_W + 1)'(SLOTS);
  assign slot_next_o = next_q;

  // Check the slots
  function automatic logic slot_held(logic [SLOT_W-1:0] slot, logic [SLOT_W-1:0] oldest,
                                     logic [SLOT_W:0] held);
    return (SLOT_W + 1)'(SLOT_W'(slot - oldest)) < held;
  endfunction

  `BHR_ASSERT_KNOWN(TakeKnown_A, take_i)
  `BHR_ASSERT(TakeWhenFree_A, take_i |-> slot_free_o)
  `BHR_ASSERT(TakeInOrder_A, take_i |-> take_slot_i == next_q)
  `BHR_ASSERT(HeldInRange_A, held_q <= (SLOT_W + 1)'(SLOTS))
  `BHR_ASSERT(NextAfterHeld_A, SLOT_W'(oldest_q + SLOT_W'(held_q)) == next_q)
  `BHR_ASSERT(TakenOnce_A, close_taken |-> !taken_q[close_slot])
  `BHR_ASSERT(TakenHeld_A, close_taken |-> slot_held(close_slot, oldest_q, held_q))
  `BHR_ASSERT(ReportedOnce_A, report_valid_o |-> !reported_q[report_slot])
  `BHR_ASSERT(ReportedHeld_A, report_valid_o |-> slot_held(report_slot, oldest_q, held_q))
  `BHR_ASSERT(SecondEventReleases_A, (taken_q & reported_q) == '0)
  `BHR_ASSERT(RecordsOfHeldSlots_A, decision_i.hdr.valid |-> slot_held(decision_i.hdr.slot,
                                                                       oldest_q, held_q))
  `BHR_COVER(AllSlotsHeld_C, !slot_free_o)
  `BHR_COVER(TakeAndRelease_C, take_i && release_slot)
  `BHR_COVER(TakenBeforeReported_C, close_taken && !reported_q[close_slot])
  `BHR_COVER(ReportedBeforeTaken_C, report_valid_o && !taken_q[report_slot])
  `BHR_COVER(ReleaseOnTaken_C, release_slot && close_taken && !report_valid_o)
  `BHR_COVER(ReleaseOnReport_C, release_slot && report_valid_o && !close_taken)
  `BHR_COVER(TakeAfterLastSlotReleased_C, release_slot && !slot_free_o ##1 take_i)

endmodule
