// Equalizer framing proof harness

`include "bhr_assert.svh"

module bhr_jeq_frame_check
  import bhr_jeq_pkg::*;
#(
    // Largest programmed data length the sectors draw
    parameter int unsigned MaxData = 8,
    // The output is always ready
    parameter bit HeldReady = 1'b0,
    // The symbols, soft values and end state of the records are passed on, or else held at 0
    parameter bit PassValues = 1'b1,
    // Every sector searches the same 8-bit mark with no tolerance right after the shortest
    // acquisition, or else takes its own captured settings
    parameter bit FixedSearch = 1'b0,
    parameter logic [SYNC_MAX-1:0] FixedPattern = 32'h0000_00b4,
    localparam int unsigned SymbolCountWidth = DATA_LEN_W + 1
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input jeq_decision_t decision_i,

    input logic     take_i,
    input jeq_cfg_t take_cfg_i,

    input logic m_axis_tready_i,

    output logic                 slot_free_o,
    output logic [   SLOT_W-1:0] slot_next_o,
    output logic [   SLOT_W-1:0] cfg_slot_o,
    output logic                 m_axis_tvalid_o,
    output logic [M_TDATA_W-1:0] m_axis_tdata_o,
    output logic [    LANES-1:0] m_axis_tkeep_o,
    output logic [M_TUSER_W-1:0] m_axis_tuser_o,
    output logic                 m_axis_tlast_o,

    output logic full_sector_o,
    output logic truncated_o,
    output logic sync_miss_o,
    output logic overflow_o
);

  localparam int unsigned HeldWidth = SLOT_W + 1;

  // Hold each slot's configuration from its first beat, as the configuration store does
  jeq_cfg_t cfg_q[SLOTS];
  jeq_cfg_t cfg;

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      cfg_q[slot_next_o] <= take_cfg_i;
    end
  end

  always_comb begin
    cfg = cfg_q[cfg_slot_o];
    if (FixedSearch) begin
      cfg.acq_groups = '0;
      cfg.sync_len = SYNC_LEN_W'(SYNC_MIN);
      cfg.sync_tol = '0;
      cfg.sync_pattern = FixedPattern;
    end
  end

  // Hold the values at 0 where only the counts are proved
  jeq_decision_t decision;

  always_comb begin
    decision = decision_i;
    if (!PassValues) begin
      decision.ideal = '0;
      decision.y = '0;
      decision.out = '0;
      decision.end_state = '0;
    end
  end

  // Unit under proof
  logic mark_valid;
  logic [SLOT_W-1:0] mark_slot;
  logic [GROUP_W-1:0] mark_group;
  jeq_lms_err_t lms_err;
  logic report_valid;
  jeq_report_t report;

  bhr_jeq_frame u_frame (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .decision_i     (decision),
      .cfg_slot_o     (cfg_slot_o),
      .cfg_i          (cfg),
      .take_i         (take_i),
      .take_slot_i    (slot_next_o),
      .slot_free_o    (slot_free_o),
      .slot_next_o    (slot_next_o),
      .mark_valid_o   (mark_valid),
      .mark_slot_o    (mark_slot),
      .mark_group_o   (mark_group),
      .lms_err_o      (lms_err),
      .report_valid_o (report_valid),
      .report_o       (report),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tlast_o (m_axis_tlast_o)
  );

  logic unused_outputs;
  assign unused_outputs = ^{mark_valid, mark_slot, mark_group, lms_err, report_valid, report};

  // Follow the sectors on the record side
  // A sector's records are its groups in order, then its end record, and the sectors come in
  // the order their first beats took slots. Groups without decisions come only at the end.
  logic [HeldWidth-1:0] waiting_q;
  logic [SLOT_W-1:0] record_slot_q;
  logic record_open_q;
  logic [GROUP_W-1:0] record_next_q;
  logic record_undecided_q;
  logic record_end;

  assign record_end = decision_i.hdr.valid && decision_i.hdr.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      record_slot_q <= '0;
      record_open_q <= 1'b0;
      record_next_q <= '0;
      record_undecided_q <= 1'b0;
    end else begin
      waiting_q <= waiting_q + HeldWidth'(take_i) - HeldWidth'(record_end);
      if (decision_i.hdr.valid) begin
        record_open_q <= !decision_i.hdr.last;
        record_next_q <= decision_i.hdr.index + 1'b1;
        record_undecided_q <= !decision_i.hdr.last &&
            (record_undecided_q && record_open_q || !decision_i.decided);
      end
      if (record_end) begin
        record_slot_q <= record_slot_q + 1'b1;
      end
    end
  end

  logic record_in_order;

  always_comb begin
    record_in_order = waiting_q != '0 && decision_i.hdr.slot == record_slot_q;
    if (record_open_q) begin
      record_in_order &= decision_i.hdr.index == record_next_q;
      record_in_order &= !(record_undecided_q && decision_i.decided && !decision_i.hdr.last);
    end else if (!decision_i.hdr.last) begin
      record_in_order &= decision_i.hdr.index == '0;
    end
  end

  // Follow the sectors on the output
  // Every symbol beat taken belongs to the oldest sector without its last beat.
  logic taken;
  logic [HeldWidth-1:0] owed_q;
  logic [SLOT_W-1:0] out_slot_q;
  logic [SymbolCountWidth-1:0] out_symbols_q;
  logic [SymbolCountWidth-1:0] out_symbols;
  logic [SymbolCountWidth-1:0] programmed;
  jeq_flags_t flags;

  assign taken = m_axis_tvalid_o && m_axis_tready_i;
  assign flags = m_axis_tuser_o[M_TUSER_W-1:TAG_W];
  assign out_symbols = out_symbols_q + SymbolCountWidth'($countones(m_axis_tkeep_o));
  always_comb begin
    programmed = SymbolCountWidth'(cfg_q[out_slot_q].data_len);
    if (programmed == '0) begin
      programmed = SymbolCountWidth'(1);
    end else if (programmed > SymbolCountWidth'(DATA_LEN_MAX)) begin
      programmed = SymbolCountWidth'(DATA_LEN_MAX);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      out_slot_q <= '0;
      out_symbols_q <= '0;
    end else begin
      owed_q <= owed_q + HeldWidth'(take_i) - HeldWidth'(taken && m_axis_tlast_o);
      if (taken) begin
        out_symbols_q <= m_axis_tlast_o ? '0 : out_symbols;
        if (m_axis_tlast_o) begin
          out_slot_q <= out_slot_q + 1'b1;
        end
      end
    end
  end

  // Keep the output of the last cycle
  logic stalled_q;
  logic [M_TDATA_W-1:0] data_q;
  logic [LANES-1:0] keep_q;
  logic [M_TUSER_W-1:0] user_q;
  logic last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= m_axis_tvalid_o && !m_axis_tready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= m_axis_tdata_o;
    keep_q <= m_axis_tkeep_o;
    user_q <= m_axis_tuser_o;
    last_q <= m_axis_tlast_o;
  end

  // Follow the output's run of ready cycles since it was last empty
  localparam int unsigned QueueLevelWidth = $clog2(OUT_FIFO_DEPTH + 1);

  logic ready_run_q;
  logic [QueueLevelWidth-1:0] queue_level;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_run_q <= 1'b1;
    end else begin
      ready_run_q <= !m_axis_tvalid_o || ready_run_q && m_axis_tready_i;
    end
  end

  // Read the data queue's level through the hierarchy, because the unit has no port for it
  assign queue_level = u_frame.u_out.u_data_fifo.count_q;

  // Name the checks
  logic beat_held;
  logic beat_owed;
  logic beat_tagged;
  logic beat_whole;
  logic sector_count;
  logic no_overflow;
  logic steady_queue;

  assign beat_held = !stalled_q || m_axis_tvalid_o && m_axis_tdata_o == data_q &&
      m_axis_tkeep_o == keep_q && m_axis_tuser_o == user_q && m_axis_tlast_o == last_q;
  assign beat_owed = !m_axis_tvalid_o || owed_q != '0;
  assign beat_tagged = !m_axis_tvalid_o || m_axis_tuser_o[TAG_W-1:0] == TAG_W'(out_slot_q);
  assign beat_whole = !m_axis_tvalid_o || m_axis_tlast_o || m_axis_tkeep_o == '1 && flags == '0;
  assign sector_count = !(m_axis_tvalid_o && m_axis_tlast_o) ||
      (flags == '0 ? out_symbols == programmed : out_symbols <= programmed);
  assign no_overflow = !HeldReady || !m_axis_tvalid_o || !flags.overflow;
  assign steady_queue = !ready_run_q && m_axis_tvalid_o || queue_level <= QueueLevelWidth'(1);

  // Report the kinds of sector to a testbench
  assign full_sector_o = taken && m_axis_tlast_o && flags == '0;
  assign truncated_o = taken && m_axis_tlast_o && flags.truncated && !flags.overflow;
  assign sync_miss_o = taken && m_axis_tlast_o && flags.sync_miss;
  assign overflow_o = taken && m_axis_tlast_o && flags.overflow;

`ifdef FORMAL
  // Start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // Contract of the intake, the Viterbi and the configuration store
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!take_i || slot_free_o);
      assume (take_cfg_i.tag == TAG_W'(slot_next_o));
      assume (int'(take_cfg_i.data_len) <= MaxData);
      assume (int'(take_cfg_i.sync_window) <= MaxData);
      assume (!decision_i.hdr.valid || record_in_order);
      if (HeldReady) begin
        assume (m_axis_tready_i);
      end
    end
  end

  // Check the sectors on the output
  always_comb begin
    if (rst_ni) begin
      assert (beat_held);
      assert (beat_owed);
      assert (beat_tagged);
      assert (beat_whole);
      assert (sector_count);
      assert (no_overflow);
      assert (steady_queue);
    end
  end

  // Reach each kind of sector
  always_comb begin
    if (rst_ni) begin
      cover (full_sector_o);
      cover (truncated_o);
      cover (sync_miss_o);
      cover (overflow_o);
    end
  end
`else
  `BHR_ASSERT(BeatHeld_A, beat_held)
  `BHR_ASSERT(BeatOwed_A, beat_owed)
  `BHR_ASSERT(BeatTagged_A, beat_tagged)
  `BHR_ASSERT(BeatWhole_A, beat_whole)
  `BHR_ASSERT(SectorCount_A, sector_count)
  `BHR_ASSERT(NoOverflow_A, no_overflow)
  `BHR_ASSERT(SteadyQueue_A, steady_queue)
`endif

endmodule
