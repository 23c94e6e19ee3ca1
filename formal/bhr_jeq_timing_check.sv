// Equalizer timing clamp proof harness

`include "bhr_assert.svh"

module bhr_jeq_timing_check
  import bhr_jeq_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  jeq_sector_t head_i,
    input  logic        head_valid_i,
    input  jeq_sector_t next_i,
    input  logic        next_valid_i,
    output logic        pop_o,

    output logic [READERS-1:0][WINDOW_ADDR_W-1:0] keep_o,

    output logic     [SLOT_W-1:0] cfg_slot_o,
    input  jeq_cfg_t              cfg_i,

    output jeq_hdr_t                    place_hdr_o,
    output jeq_instants_t [READERS-1:0] place_instants_o,
    output jeq_end_t                    place_end_o,

    input jeq_hdr_t     fir_hdr_i,
    input jeq_y_lanes_t fir_y_i,

    input jeq_decision_t dec_i,

    input logic               mark_valid_i,
    input logic [ SLOT_W-1:0] mark_slot_i,
    input logic [GROUP_W-1:0] mark_group_i,

    output logic advance_low_o,
    output logic advance_high_o,
    output logic freq_low_o,
    output logic freq_high_o
);

  localparam logic [GROUP_W-1:0] JumpGroup = GROUP_W'(ZPS_APPLY - 1);
  localparam logic [POS_W-1:0] AdvanceMin = POS_W'(ADVANCE_MIN);
  localparam logic [POS_W-1:0] AdvanceMax = POS_W'(ADVANCE_MAX);

  // Unit under proof
  bhr_jeq_timing u_timing (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .head_i          (head_i),
      .head_valid_i    (head_valid_i),
      .next_i          (next_i),
      .next_valid_i    (next_valid_i),
      .pop_o           (pop_o),
      .keep_o          (keep_o),
      .cfg_slot_o      (cfg_slot_o),
      .cfg_i           (cfg_i),
      .place_hdr_o     (place_hdr_o),
      .place_instants_o(place_instants_o),
      .place_end_o     (place_end_o),
      .fir_hdr_i       (fir_hdr_i),
      .fir_y_i         (fir_y_i),
      .dec_i           (dec_i),
      .mark_valid_i    (mark_valid_i),
      .mark_slot_i     (mark_slot_i),
      .mark_group_i    (mark_group_i)
  );

  // Name the loop state
  logic active;
  logic place;
  logic [GROUP_W-1:0] index;
  logic [ADVANCE_W-1:0] advance;
  logic [FREQ_W-1:0] freq;
  logic [FREQ_W-1:0] lead_freq;
  logic [FREQ_W-1:0] last_freq;
  logic [FREQ_W-1:0] carry_freq;
  logic [POS_W-1:0] base;

  assign active = u_timing.active_q;
  assign place = u_timing.place;
  assign index = u_timing.step_q.index;
  assign advance = u_timing.step_q.advance;
  assign freq = u_timing.step_q.freq;
  assign lead_freq = u_timing.lead_q.freq;
  assign last_freq = u_timing.freq_last_q;
  assign carry_freq = u_timing.carry_freq_q;
  assign base = u_timing.t_q;

  // Follow the base from one placed group to the next
  logic moved_q;
  logic [POS_W-1:0] base_q;
  logic [POS_W-1:0] moved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_q <= 1'b0;
      base_q  <= '0;
    end else begin
      moved_q <= place && index != JumpGroup;
      base_q  <= base;
    end
  end

  assign moved = base - base_q;

  // Name the checks
  logic advance_within;
  logic step_within;
  logic freq_within;
  logic end_within;
  logic state_within;

  assign advance_within = !moved_q || moved >= AdvanceMin && moved <= AdvanceMax;
  assign step_within = !active || index == JumpGroup ||
      advance >= ADVANCE_MIN && advance <= ADVANCE_MAX;
  assign freq_within = freq <= FREQ_MAX && lead_freq <= FREQ_MAX;
  assign end_within = !place_hdr_o.valid || !place_hdr_o.last || place_end_o.freq <= FREQ_MAX;
  assign state_within = last_freq <= FREQ_MAX && carry_freq <= FREQ_MAX;

  // Report the clamp's ends to a testbench
  assign advance_low_o = moved_q && moved == AdvanceMin;
  assign advance_high_o = moved_q && moved == AdvanceMax;
  assign freq_low_o = active && lead_freq == '0;
  assign freq_high_o = active && lead_freq == FREQ_MAX;

`ifdef FORMAL
  // Start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Check the clamps, and the stored terms behind them
  always_comb begin
    if (rst_ni) begin
      assert (advance_within);
      assert (step_within);
      assert (freq_within);
      assert (end_within);
      assert (state_within);
    end
  end

  // Reach both ends of both clamps
  always_comb begin
    if (rst_ni) begin
      cover (advance_low_o);
      cover (advance_high_o);
      cover (freq_low_o);
      cover (freq_high_o);
    end
  end
`else
  `BHR_ASSERT(AdvanceWithin_A, advance_within)
  `BHR_ASSERT(StepWithin_A, step_within)
  `BHR_ASSERT(FreqWithin_A, freq_within)
  `BHR_ASSERT(EndWithin_A, end_within)
  `BHR_ASSERT(StateWithin_A, state_within)
`endif

endmodule
