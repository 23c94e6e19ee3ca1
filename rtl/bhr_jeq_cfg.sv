// Equalizer sector configurations

`include "bhr_assert.svh"

module bhr_jeq_cfg
  import bhr_jeq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,  // verilator lint_off SYNCASYNCNET // disable iff of the assertions samples the reset

    input logic                  capture_i,
    input logic     [SLOT_W-1:0] capture_slot_i,
    input logic     [ TAG_W-1:0] capture_tag_i,
    input jeq_cfg_t              live_i,

    input  logic     [SLOT_W-1:0] timing_slot_i,
    output jeq_cfg_t              timing_cfg_o,
    input  logic     [SLOT_W-1:0] vit_slot_i,
    output jeq_cfg_t              vit_cfg_o,
    input  logic     [SLOT_W-1:0] lms_slot_i,
    output jeq_cfg_t              lms_cfg_o,
    input  logic     [SLOT_W-1:0] frame_slot_i,
    output jeq_cfg_t              frame_cfg_o
);

  jeq_cfg_t slot_cfg_q[SLOTS];
  jeq_cfg_t captured;

  // Take the tag of the first beat
  always_comb begin
    captured = live_i;
    captured.tag = capture_tag_i;
  end

  // Capture the new sector's slot
  // The slots hold data only, because a slot is read only after the first beat that wrote it.
  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      slot_cfg_q[capture_slot_i] <= captured;
    end
  end

  // Read ports
  assign timing_cfg_o = slot_cfg_q[timing_slot_i];
  assign vit_cfg_o = slot_cfg_q[vit_slot_i];
  assign lms_cfg_o = slot_cfg_q[lms_slot_i];
  assign frame_cfg_o = slot_cfg_q[frame_slot_i];

  // Check the capture
  `BHR_ASSERT_KNOWN(CaptureKnown_A, capture_i)
  `BHR_ASSERT(CaptureSlotKnown_A, capture_i |-> !$isunknown(capture_slot_i))
  `BHR_ASSERT(CaptureLiveKnown_A, capture_i |-> !$isunknown(captured))
  `BHR_ASSERT(CaptureStored_A, capture_i |=> slot_cfg_q[$past(capture_slot_i)] == $past(captured))

endmodule
