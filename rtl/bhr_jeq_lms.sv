// Equalizer LMS taps

`include "bhr_assert.svh"

module bhr_jeq_lms
  import bhr_jeq_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Groups entering the FIR, and their coefficients
    input jeq_hdr_t hdr_i,
    input jeq_u_lanes_t [READERS-1:0] u_i,
    output jeq_coefs_t coef_o,

    // Error records of decided groups
    input jeq_lms_err_t err_i,

    // Sector configuration of the oldest error record
    output logic [SLOT_W-1:0] cfg_slot_o,
    input jeq_cfg_t cfg_i,

    // Tap writes, and first beats that capture them
    input logic tap_write_i,
    input logic [$clog2(TAPS_TOTAL)-1:0] tap_index_i,
    input jeq_tap_t tap_value_i,
    output logic tap_wait_o,
    input logic take_i,
    input logic [SLOT_W-1:0] take_slot_i,

    // Taps as the FIR last used them
    output jeq_taps_t taps_o
);

  localparam int unsigned StepWidth = TAP_W + 3;
  localparam int unsigned Captures = 4;
  localparam int unsigned CaptureAddrWidth = $clog2(Captures);
  localparam int unsigned DueOffset = DELAY_LMS - 1;

  typedef logic signed [StepWidth-1:0] step_t;

  // Tap values captured at a first beat for their sector's start
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [TAPS_TOTAL-1:0] mask;
    jeq_taps_t value;
  } capture_t;

  function automatic jeq_taps_t reset_taps();
    jeq_taps_t taps;
    taps = '0;
    taps[MAIN_RESET] = MAIN_TAP_RESET;
    return taps;
  endfunction

  // Coefficient of a tap, sat10((w + 512) >>> 10)
  function automatic jeq_coef_t round_tap(input jeq_tap_t tap);
    logic signed [TAP_W:0] rounded;
    rounded = ($signed({tap[TAP_W-1], tap}) + (TAP_W + 1)'(512)) >>> (TAP_FRAC - FIR_COEF_FRAC);
    if (rounded > (TAP_W + 1)'(2 ** (FIR_COEF_W - 1) - 1)) begin
      return jeq_coef_t'(2 ** (FIR_COEF_W - 1) - 1);
    end
    return jeq_coef_t'(rounded);
  endfunction

  // Updated tap, sat20((2w - step) >>> 1)
  function automatic jeq_tap_t update_tap(input jeq_tap_t tap, input step_t step);
    logic signed [StepWidth:0] doubled;
    logic signed [StepWidth:0] halved;
    doubled = (StepWidth + 1)'($signed({tap, 1'b0})) - (StepWidth + 1)'(step);
    halved  = doubled >>> 1;
    if (halved > (StepWidth + 1)'(2 ** (TAP_W - 1) - 1)) begin
      return jeq_tap_t'(2 ** (TAP_W - 1) - 1);
    end
    if (halved < -(StepWidth + 1)'(2 ** (TAP_W - 1))) begin
      return jeq_tap_t'(-(2 ** (TAP_W - 1)));
    end
    return jeq_tap_t'(halved);
  endfunction

  // Pending writes, captured by the next first beat with the write of that cycle
  logic [TAPS_TOTAL-1:0] pending_q;
  jeq_taps_t pending_value_q;
  logic [TAPS_TOTAL-1:0] pending_d;
  jeq_taps_t pending_value_d;
  logic capture;

  always_comb begin
    pending_d = pending_q;
    pending_value_d = pending_value_q;
    if (tap_write_i) begin
      pending_d[tap_index_i] = 1'b1;
      pending_value_d[tap_index_i] = tap_value_i;
    end
  end

  assign capture = take_i && pending_d != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= take_i ? '0 : pending_d;
    end
  end

  always_ff @(posedge clk_i) begin
    pending_value_q <= pending_value_d;
  end

  // Captured sets, oldest first
  capture_t capture_q[Captures];
  logic [CaptureAddrWidth-1:0] capture_write_q;
  logic [CaptureAddrWidth-1:0] capture_read_q;
  logic [CaptureAddrWidth:0] capture_count_q;
  capture_t capture_head;
  logic sector_start;
  logic capture_apply;

  assign capture_head = capture_q[capture_read_q];
  assign sector_start = hdr_i.valid && hdr_i.index == '0;
  assign capture_apply = sector_start && capture_count_q != '0 && capture_head.slot == hdr_i.slot;
  assign tap_wait_o = capture_count_q == (CaptureAddrWidth + 1)'(Captures);

  always_ff @(posedge clk_i) begin
    if (capture) begin
      capture_q[capture_write_q] <= '{
          slot: take_slot_i,
          mask: pending_d,
          value: pending_value_d
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_write_q <= '0;
      capture_read_q  <= '0;
      capture_count_q <= '0;
    end else begin
      if (capture) begin
        capture_write_q <= capture_write_q + 1'b1;
      end
      if (capture_apply) begin
        capture_read_q <= capture_read_q + 1'b1;
      end
      capture_count_q <= capture_count_q + (CaptureAddrWidth + 1)'(capture) -
          (CaptureAddrWidth + 1)'(capture_apply);
    end
  end

  // Gradients and steps
  logic step_valid;
  logic [SLOT_W-1:0] step_slot;
  logic [GROUP_W-1:0] step_due;
  step_t [TAPS_TOTAL-1:0] step;
  logic due;
  logic step_match;
  logic take;

  bhr_jeq_lms_grad u_grad (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .hdr_i       (hdr_i),
      .u_i         (u_i),
      .err_i       (err_i),
      .cfg_slot_o  (cfg_slot_o),
      .cfg_i       (cfg_i),
      .step_valid_o(step_valid),
      .step_slot_o (step_slot),
      .step_due_o  (step_due),
      .step_o      (step),
      .step_take_i (take)
  );

  // Apply the step of group m - 19 after group m takes its coefficients
  // Group m + 1 is the first to see the update. When m turns out to be the sector's last group,
  // its end record restores the taps that m used, which drops the update.
  assign due = hdr_i.valid && !hdr_i.last && hdr_i.index >= GROUP_W'(DueOffset);
  assign step_match = step_valid && step_slot == hdr_i.slot && step_due == hdr_i.index;
  assign take = due && step_match;

  // Taps of the group on the input
  jeq_taps_t tap_q;
  jeq_taps_t used_q;
  jeq_taps_t group_tap;

  always_comb begin
    for (int unsigned tap = 0; tap < TAPS_TOTAL; tap++) begin
      group_tap[tap] = capture_apply && capture_head.mask[tap] ? capture_head.value[tap] :
          tap_q[tap];
      coef_o[tap] = round_tap(group_tap[tap]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_q  <= reset_taps();
      used_q <= reset_taps();
    end else if (hdr_i.valid) begin
      if (!hdr_i.last || hdr_i.index == '0) begin
        used_q <= group_tap;
      end
      for (int unsigned tap = 0; tap < TAPS_TOTAL; tap++) begin
        if (take) begin
          tap_q[tap] <= update_tap(group_tap[tap], step[tap]);
        end else if (hdr_i.last && hdr_i.index != '0) begin
          tap_q[tap] <= used_q[tap];
        end else begin
          tap_q[tap] <= group_tap[tap];
        end
      end
    end
  end

  assign taps_o = used_q;

  // Check that every update has arrived by the time it is due
  `BHR_ASSERT(UpdateOnTime_A, due |-> step_match)
  `BHR_ASSERT_KNOWN(InputValidKnown_A, hdr_i.valid)
  `BHR_ASSERT(HeaderKnown_A, hdr_i.valid |-> !$isunknown(hdr_i))

  // Check the tap writes and the captured sets
  `BHR_ASSERT_KNOWN(WriteKnown_A, tap_write_i)
  `BHR_ASSERT_KNOWN(TakeKnown_A, take_i)
  `BHR_ASSERT(WriteNotWaiting_A, tap_write_i |-> !tap_wait_o)
  `BHR_ASSERT(WriteIndexRange_A, tap_write_i |-> tap_index_i < $bits(tap_index_i)'(TAPS_TOTAL))
  `BHR_ASSERT(CaptureRoom_A, capture |-> !tap_wait_o)
  `BHR_ASSERT(FullLeavesNothingPending_A, tap_wait_o |-> pending_q == '0)
  `BHR_ASSERT(
      CaptureAtStart_A,
      capture_count_q != '0 && hdr_i.valid && hdr_i.slot == capture_head.slot |-> hdr_i.index == '0)

endmodule
