// Equalizer timing loop and placement

`include "bhr_assert.svh"

module bhr_jeq_timing
  import bhr_jeq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni, // verilator lint_off SYNCASYNCNET // also read by the assertions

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
    input logic [GROUP_W-1:0] mark_group_i
);

  localparam int unsigned KeyWidth = 5;
  localparam int unsigned ErrorWidth = PD_W;
  localparam int unsigned OffsetWidth = POS_INT_W + 4;
  localparam int unsigned SumWidth = POS_W + 2;
  localparam int unsigned IndexWidth = SumWidth - POS_FRAC;
  localparam int unsigned FreqRawWidth = ErrorWidth + 2;
  localparam int unsigned AdvanceRawWidth = ErrorWidth + 2;
  localparam int unsigned PhaseShift = POS_FRAC - PHASE_W;
  localparam int unsigned ZerosWidth = 4;

  localparam logic [GROUP_W-1:0] JumpGroup = GROUP_W'(ZPS_APPLY - 1);
  localparam logic [GROUP_W-1:0] AcqFirst = GROUP_W'(ZPS_APPLY + DELAY_ACQ);
  localparam logic [GROUP_W-1:0] AcqMin = GROUP_W'(ACQ_MIN);
  localparam logic [FREQ_W-1:0] FreqMax = FREQ_MAX;
  localparam logic [PERIOD_W-1:0] PeriodOne = PERIOD_W'(1 << POS_FRAC);
  localparam logic [ADVANCE_W-1:0] AdvanceMin = ADVANCE_MIN;
  localparam logic [ADVANCE_W-1:0] AdvanceMax = ADVANCE_MAX;
  localparam logic signed [FreqRawWidth-1:0] FreqRawMax = FreqRawWidth'(FREQ_MAX);
  localparam logic signed [AdvanceRawWidth-1:0] AdvanceRawMin = AdvanceRawWidth'(ADVANCE_MIN);
  localparam logic signed [AdvanceRawWidth-1:0] AdvanceRawMax = AdvanceRawWidth'(ADVANCE_MAX);
  localparam logic signed [IndexWidth-1:0] LastTap = IndexWidth'(INTERP_TAPS - 1);
  localparam logic signed [IndexWidth-1:0] TapsAll = IndexWidth'(INTERP_TAPS);
  // Lane 0 moves by the advance, at least four samples, less the drop of the period, at most
  // a quarter sample.
  localparam logic signed [IndexWidth-1:0] TapStep = IndexWidth'(LANES - 1);

  typedef logic signed [OffsetWidth-1:0] offset_t;
  typedef logic signed [SumWidth-1:0] position_t;
  typedef logic signed [IndexWidth-1:0] index_t;
  typedef offset_t [READERS-1:0][LANES-1:0] offsets_t;
  typedef offset_t [READERS-1:0] reaches_t;
  typedef logic signed [ErrorWidth-1:0] error_t;

  // Constants of the sector being placed
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [WINDOW_ADDR_W-1:0] base;
    logic [READERS-1:0][SKEW_W-1:0] delay;
    logic [PHASE_W-1:0] r2_frac;
    logic [SHIFT_W-1:0] kp_acq;
    logic [SHIFT_W-1:0] ki_acq;
    logic [SHIFT_W-1:0] kp_trk;
    logic [SHIFT_W-1:0] ki_trk;
    logic [GROUP_W-1:0] acq_end;
    jeq_ideal_t [3:0] preamble;
    jeq_ideal_t [1:0] target;
  } sector_t;

  // Frequency term of the group after the next, with its proportional step
  typedef struct packed {
    logic [FREQ_W-1:0] freq;
    error_t proportional;
    logic clamp;
  } lead_t;

  // NCO values of the next group to place
  typedef struct packed {
    logic [GROUP_W-1:0] index;
    logic [FREQ_W-1:0] freq;
    logic [PERIOD_W-1:0] period;
    logic [ADVANCE_W-1:0] advance;
    offsets_t offsets;
    reaches_t reaches;
    logic clamp;
  } step_t;

  `BHR_ASSERT_INIT(KeyCoversDelay_A, (1 << KeyWidth) >= DELAY_TRK)
  `BHR_ASSERT_INIT(AdvanceFits_A, ADVANCE_W > POS_FRAC + 2)

  // Each function reads only some fields of the records it takes.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sector_t capture(jeq_cfg_t cfg, jeq_sector_t sector);
    sector_t constants;
    jeq_ideal_t g0, g1, g2;
    g0 = IDEAL_W'(cfg.g0);
    g1 = IDEAL_W'(cfg.g1);
    g2 = IDEAL_W'(cfg.g2);
    constants.slot = sector.slot;
    constants.base = sector.base;
    constants.delay = {cfg.r2_delay, cfg.r1_delay};
    constants.r2_frac = cfg.r2_frac;
    constants.kp_acq = cfg.kp_acq;
    constants.ki_acq = cfg.ki_acq;
    constants.kp_trk = cfg.kp_trk;
    constants.ki_trk = cfg.ki_trk;
    constants.acq_end = (GROUP_W'(cfg.acq_groups) < AcqMin) ? AcqMin : GROUP_W'(cfg.acq_groups);
    // Preamble table, indexed by {y[k-1] >= 0, y[k] >= 0}
    constants.preamble[0] = g0 - g1 - g2;
    constants.preamble[1] = g0 + g1 - g2;
    constants.preamble[2] = -g0 - g1 + g2;
    constants.preamble[3] = -g0 + g1 + g2;
    constants.target[0] = g0 + g1 - g2;
    constants.target[1] = -g0 + g1 + g2;
    return constants;
  endfunction

  // Offsets from t to tap 0 of each instant, in raw samples of the reader
  function automatic offsets_t place_offsets(logic [PERIOD_W-1:0] period, sector_t constants);
    offsets_t offsets;
    for (int reader = 0; reader < READERS; reader++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        offsets[reader][lane] = offset_t'((lane + 1) * period) - offset_t'(
            {(SKEW_W + 1)'(constants.delay[reader]) + (SKEW_W + 1)'(INTERP_LEAD), POS_FRAC'(0)});
        if (reader == 1) begin
          offsets[reader][lane] = offsets[reader][lane]
              + offset_t'({constants.r2_frac, (POS_FRAC - PHASE_W)'(0)});
        end
      end
    end
    return offsets;
  endfunction

  // Offsets from t to the last tap of lane 3 in each delayed stream
  function automatic reaches_t place_reaches(logic [PERIOD_W-1:0] period, sector_t constants);
    reaches_t reaches;
    for (int reader = 0; reader < READERS; reader++) begin
      reaches[reader] = offset_t'(LANES * period) + offset_t'(
          {(SKEW_W + 1)'(INTERP_TAPS - 1 - INTERP_LEAD), POS_FRAC'(0)});
      if (reader == 1) begin
        reaches[reader] = reaches[reader] + offset_t'({constants.r2_frac, (POS_FRAC - PHASE_W)'(0)});
      end
    end
    return reaches;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [PERIOD_W-1:0] period_of(logic [FREQ_W-1:0] freq);
    return PeriodOne + PERIOD_W'(freq >> (FREQ_FRAC - POS_FRAC));
  endfunction

  // Frequency update of a group with an error, or coasting
  function automatic lead_t update(logic [FREQ_W-1:0] freq, logic apply, error_t error,
                                   logic [SHIFT_W-1:0] kp, logic [SHIFT_W-1:0] ki);
    lead_t lead;
    logic signed [FreqRawWidth-1:0] freq_raw;
    error_t integral;

    integral = '0;
    lead.proportional = '0;
    if (apply) begin
      integral = error >>> ki;
      lead.proportional = error >>> kp;
    end
    freq_raw   = FreqRawWidth'($signed({1'b0, freq})) - FreqRawWidth'(integral);
    lead.clamp = 1'b0;
    if (freq_raw < 0) begin
      lead.freq  = '0;
      lead.clamp = 1'b1;
    end else if (freq_raw > FreqRawMax) begin
      lead.freq  = FreqMax;
      lead.clamp = 1'b1;
    end else begin
      lead.freq = FREQ_W'(freq_raw);
    end
    return lead;
  endfunction

  // Period, advance and tap offsets of a group
  function automatic step_t derive(logic [GROUP_W-1:0] index, lead_t lead, logic jump,
                                   logic [ADVANCE_W-1:0] jump_size, sector_t constants);
    step_t step;
    logic signed [AdvanceRawWidth-1:0] advance_raw;

    step.index = index;
    step.freq = lead.freq;
    step.clamp = lead.clamp;
    step.period = period_of(lead.freq);
    advance_raw = AdvanceRawWidth'($signed({1'b0, step.period, 2'b00})) -
        AdvanceRawWidth'(lead.proportional);
    if (advance_raw < AdvanceRawMin) begin
      step.advance = AdvanceMin;
      step.clamp   = 1'b1;
    end else if (advance_raw > AdvanceRawMax) begin
      step.advance = AdvanceMax;
      step.clamp   = 1'b1;
    end else begin
      step.advance = ADVANCE_W'(advance_raw);
    end
    if (jump) begin
      step.advance = step.advance + jump_size;
    end
    step.offsets = place_offsets(step.period, constants);
    step.reaches = place_reaches(step.period, constants);
    return step;
  endfunction

  // Sector state
  logic active_q, active_d;
  sector_t cur_q;
  step_t step_q, step_d;
  lead_t lead_q, lead_d;
  logic [POS_W-1:0] t_q, t_d;
  logic clamp_q;
  logic [FREQ_W-1:0] freq_last_q;
  logic [POS_W-1:0] base_q;
  logic found_q;
  logic [GROUP_W-1:0] mark_group_q;
  logic carry_q;
  logic [FREQ_W-1:0] carry_freq_q;
  logic [PERIOD_W-1:0] period_first_q;
  logic start_q;
  logic [SLOT_W-1:0] prev_slot_q;
  logic [GROUP_W-1:0] prev_groups_q;

  // Place the next group when both delayed streams hold its last tap
  position_t [READERS-1:0][LANES-1:0] position;
  index_t [READERS-1:0][LANES-1:0] tap_index;
  position_t [READERS-1:0] reach;
  index_t [READERS-1:0] reach_index;
  logic [READERS-1:0] held;
  logic place, finish;
  logic signed [IndexWidth-1:0] count;

  assign count = IndexWidth'({1'b0, head_i.count});

  always_comb begin
    for (int reader = 0; reader < READERS; reader++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        position[reader][lane]  = SumWidth'({2'b00, t_q}) + SumWidth'(step_q.offsets[reader][lane]);
        tap_index[reader][lane] = IndexWidth'(position[reader][lane] >>> POS_FRAC);
      end
      reach[reader] = SumWidth'({2'b00, t_q}) + SumWidth'(step_q.reaches[reader]);
      reach_index[reader] = IndexWidth'(reach[reader] >>> POS_FRAC);
      held[reader] = reach_index[reader] < count;
    end
  end

  assign place  = active_q && &held;
  assign finish = active_q && !(&held) && head_i.ended;

  // Start the next sector in the cycle the current one ends
  logic start;
  jeq_sector_t new_sector;
  sector_t new_constants;
  logic mark_here;
  logic found;
  logic [GROUP_W-1:0] found_group;
  logic qualified;
  logic carry;
  logic [FREQ_W-1:0] carry_freq;
  logic [FREQ_W-1:0] ratio;
  logic [FREQ_W-1:0] freq_first;
  lead_t first_lead;
  step_t first_step;

  assign new_sector = active_q ? next_i : head_i;
  assign start = active_q ? finish && next_valid_i : head_valid_i;
  assign cfg_slot_o = new_sector.slot;
  assign new_constants = capture(cfg_i, new_sector);

  assign mark_here = mark_valid_i && active_q && mark_slot_i == cur_q.slot;
  assign found = found_q || mark_here;
  assign found_group = found_q ? mark_group_q : mark_group_i;
  assign qualified = found && {1'b0, found_group} + (GROUP_W + 1)'(DELAY_TRK) < {1'b0, step_q.index};

  assign carry = finish ? qualified && !clamp_q : carry_q;
  assign carry_freq = finish ? freq_last_q : carry_freq_q;
  assign ratio = (cfg_i.ratio > FreqMax) ? FreqMax : cfg_i.ratio;
  assign freq_first = (carry && !cfg_i.ratio_written) ? carry_freq : ratio;
  assign first_lead = '{freq: freq_first, proportional: '0, clamp: 1'b0};
  assign first_step = derive('0, first_lead, 1'b0, '0, new_constants);

  // Read the error of the group after the next, D_acq groups back in acquisition and D in
  // tracking, while the next group's step is derived from its registered frequency term
  logic [GROUP_W-1:0] index_next, index_lead;
  logic [GROUP_W-1:0] acq_source, trk_source;
  logic acq_apply, trk_apply;
  logic read;
  logic [KeyWidth-1:0] read_key;
  error_t read_error;
  logic read_ready;
  logic jump_valid;
  logic [ADVANCE_W-1:0] jump_size;
  lead_t advance_lead;
  step_t advance_step;

  assign index_next = step_q.index + GROUP_W'(1);
  assign index_lead = step_q.index + GROUP_W'(2);
  assign acq_source = index_lead - GROUP_W'(DELAY_ACQ);
  assign trk_source = index_lead - GROUP_W'(DELAY_TRK);
  assign acq_apply = index_lead >= AcqFirst && acq_source < cur_q.acq_end;
  assign trk_apply = index_lead >= GROUP_W'(DELAY_TRK) && trk_source >= cur_q.acq_end;
  assign read = place && (acq_apply || trk_apply);
  assign read_key = acq_apply ? acq_source[KeyWidth-1:0] : trk_source[KeyWidth-1:0];

  assign advance_lead = update(
      lead_q.freq,
      acq_apply || trk_apply,
      read_error,
      acq_apply ? cur_q.kp_acq : cur_q.kp_trk,
      acq_apply ? cur_q.ki_acq : cur_q.ki_trk
  );
  assign advance_step = derive(index_next, lead_q, index_next == JumpGroup, jump_size, cur_q);

  always_comb begin
    step_d = step_q;
    lead_d = lead_q;
    if (start) begin
      step_d = first_step;
      lead_d = first_lead;
    end else if (place) begin
      step_d = advance_step;
      lead_d = advance_lead;
    end
  end

  assign active_d = start || (active_q && !finish);
  assign t_d = start ? '0 : place ? t_q + POS_W'(step_q.advance) : t_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      cur_q <= '0;
      step_q <= '0;
      lead_q <= '0;
      t_q <= '0;
      clamp_q <= 1'b0;
      freq_last_q <= '0;
      found_q <= 1'b0;
      mark_group_q <= '0;
      carry_q <= 1'b0;
      carry_freq_q <= '0;
      period_first_q <= '0;
      start_q <= 1'b0;
      prev_slot_q <= '0;
      prev_groups_q <= '0;
    end else begin
      active_q <= active_d;
      step_q <= step_d;
      lead_q <= lead_d;
      t_q <= t_d;
      start_q <= start;
      if (start) begin
        cur_q <= new_constants;
        clamp_q <= 1'b0;
        found_q <= 1'b0;
        period_first_q <= first_step.period;
      end else begin
        if (place) begin
          clamp_q <= clamp_q || step_q.clamp;
          freq_last_q <= step_q.freq;
        end
        if (mark_here && !found_q) begin
          found_q <= 1'b1;
          mark_group_q <= mark_group_i;
        end
      end
      if (finish) begin
        carry_q <= carry;
        carry_freq_q <= carry_freq;
        prev_slot_q <= cur_q.slot;
        prev_groups_q <= step_q.index;
      end
    end
  end

  // Register the placement record
  jeq_hdr_t hdr_q;
  jeq_instants_t [READERS-1:0] instants_q;
  jeq_end_t end_q;
  logic [READERS-1:0][WINDOW_ADDR_W-1:0] keep_q;
  index_t [READERS-1:0] tap_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_q <= '0;
      end_q <= '0;
      base_q <= '0;
      keep_q <= '0;
      tap_first_q <= '0;
    end else begin
      hdr_q <= '{
          valid: place || finish,
          last: finish,
          slot: cur_q.slot,
          index: step_q.index,
          acq: place && step_q.index < cur_q.acq_end
      };
      if (finish) begin
        if (step_q.index == '0) begin
          end_q <= '0;
        end else begin
          end_q <= '{clamp: clamp_q, freq: freq_last_q, phase: base_q[POS_FRAC-1:0]};
        end
      end
      if (place) begin
        base_q <= t_q;
        tap_first_q <= {tap_index[1][0], tap_index[0][0]};
      end
      for (int reader = 0; reader < READERS; reader++) begin
        if (start) begin
          keep_q[reader] <= new_sector.base;
        end else if (place) begin
          keep_q[reader] <= cur_q.base + (tap_index[reader][0] < 0 ? '0 :
              WINDOW_ADDR_W'(tap_index[reader][0]));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (place) begin
      for (int reader = 0; reader < READERS; reader++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          instants_q[reader][lane].addr  <= cur_q.base + WINDOW_ADDR_W'(tap_index[reader][lane]);
          instants_q[reader][lane].phase <= position[reader][lane][PhaseShift+:PHASE_W];
          if (tap_index[reader][lane] >= 0) begin
            instants_q[reader][lane].zeros <= '0;
          end else if (tap_index[reader][lane] <= -TapsAll) begin
            instants_q[reader][lane].zeros <= ZerosWidth'(INTERP_TAPS);
          end else begin
            instants_q[reader][lane].zeros <= ZerosWidth'(-tap_index[reader][lane]);
          end
        end
      end
    end
  end

  assign pop_o = finish;
  assign keep_o = keep_q;
  assign place_hdr_o = hdr_q;
  assign place_instants_o = instants_q;
  assign place_end_o = end_q;

  // Phase detectors and their error queue
  bhr_jeq_pd #(
      .QueueDepth(1 << KeyWidth)
  ) u_pd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .active_i    (active_q),
      .clear_i     (start),
      .slot_i      (cur_q.slot),
      .acq_end_i   (cur_q.acq_end),
      .table_i     (cur_q.preamble),
      .fir_hdr_i   (fir_hdr_i),
      .fir_y_i     (fir_y_i),
      .dec_i       (dec_i),
      .read_i      (read),
      .read_key_i  (read_key),
      .read_error_o(read_error),
      .read_ready_o(read_ready)
  );

  // Zero-phase start
  bhr_jeq_zps u_zps (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_q),
      .slot_i      (cur_q.slot),
      .target_i    (cur_q.target),
      .period_i    (period_first_q),
      .fir_hdr_i   (fir_hdr_i),
      .fir_y_i     (fir_y_i),
      .jump_valid_o(jump_valid),
      .jump_o      (jump_size)
  );

  // The integer part of base_q is kept for measurements only.
  logic unused_base;
  assign unused_base = ^base_q[POS_W-1:POS_FRAC];

  // Check the loop's invariants
  `BHR_ASSERT_KNOWN(HeadValidKnown_A, head_valid_i)
  `BHR_ASSERT_KNOWN(MarkValidKnown_A, mark_valid_i)
  `BHR_ASSERT(HeadKnown_A, head_valid_i |-> !$isunknown(head_i))
  `BHR_ASSERT(NextKnown_A, start && active_q |-> !$isunknown(next_i))
  `BHR_ASSERT(CfgKnown_A, start |-> !$isunknown(cfg_i))
  `BHR_ASSERT(ActiveHasHead_A, active_q |-> head_valid_i && head_i.slot == cur_q.slot)
  `BHR_ASSERT(NextBehindHead_A, next_valid_i |-> head_valid_i)
  `BHR_ASSERT(FreqBound_A, active_q |-> step_q.freq <= FreqMax && lead_q.freq <= FreqMax)
  `BHR_ASSERT(
      AdvanceBound_A,
      active_q && step_q.index != JumpGroup |-> step_q.advance >= AdvanceMin && step_q.advance <= AdvanceMax)
  `BHR_ASSERT(JumpReady_A, place && index_next == JumpGroup |-> jump_valid)
  `BHR_ASSERT(
      JumpPeriod_A,
      place && index_next == JumpGroup |-> lead_q.freq == step_q.freq && step_q.period == period_first_q)
  `BHR_ASSERT(ErrorReady_A, read |-> read_ready)
  `BHR_ASSERT(GroupRoom_A, place |-> step_q.index != '1)
  `BHR_ASSERT(ModesApart_A, !(acq_apply && trk_apply))
  for (genvar reader = 0; reader < READERS; reader++) begin : gen_read_check
    // Reads stay between the oldest held sample and the newest written one
    `BHR_ASSERT(LastTapHeld_A, place |-> tap_index[reader][LANES-1] + LastTap < count)
    `BHR_ASSERT(SpanInWindow_A,
                place |-> count - (tap_index[reader][0] < 0 ? index_t'(0) :
                tap_index[reader][0]) <= IndexWidth'(WINDOW_DEPTH))
    `BHR_ASSERT(
        InstantsForward_A,
        place && step_q.index != '0 |-> tap_index[reader][0] >= tap_first_q[reader] + TapStep)
  end
  // A mark counts for the frequency carry only if it arrives before group g + D is placed.
  logic [GROUP_W:0] mark_due;

  assign mark_due = {1'b0, mark_group_i} + (GROUP_W + 1)'(DELAY_TRK);

  `BHR_ASSERT(MarkInTime_A, mark_here |-> mark_due >= {1'b0, step_q.index})
  `BHR_ASSERT(
      LateMarkIdle_A,
      mark_valid_i && !mark_here && mark_slot_i == prev_slot_q |-> mark_due >= {1'b0, prev_groups_q})

`ifndef SYNTHESIS
  // Count the cycles from the placement of the zero-phase start's last group
  // The jump must be ready by the earliest cycle in which group G_zps - 2 can be placed,
  // because that placement derives the advance of group G_zps - 1.
  localparam int unsigned JumpBudget = ZPS_APPLY - ZPS_FIRST - ZPS_GROUPS - 1;
  localparam int unsigned WaitWidth = $clog2(JumpBudget + 1);
  localparam logic [GROUP_W-1:0] ZpsLast = GROUP_W'(ZPS_FIRST + ZPS_GROUPS - 1);

  logic jump_wait_q;
  logic [WaitWidth-1:0] jump_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jump_wait_q   <= 1'b0;
      jump_cycles_q <= '0;
    end else if (start) begin
      jump_wait_q <= 1'b0;
    end else if (place && step_q.index == ZpsLast) begin
      jump_wait_q   <= 1'b1;
      jump_cycles_q <= WaitWidth'(1);
    end else if (jump_wait_q && jump_cycles_q != WaitWidth'(JumpBudget)) begin
      jump_cycles_q <= jump_cycles_q + 1'b1;
    end
  end

  `BHR_ASSERT(JumpBudget_A, jump_wait_q && jump_cycles_q == WaitWidth'(JumpBudget) |-> jump_valid)
`endif

  `BHR_COVER(SectorSwitch_C, finish && next_valid_i)
  `BHR_COVER(EmptySector_C, finish && step_q.index == '0)
  `BHR_COVER(Clamp_C, place && step_q.clamp)
  `BHR_COVER(Carry_C, start && carry && !cfg_i.ratio_written)

endmodule
