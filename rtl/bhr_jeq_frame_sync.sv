// Equalizer sync search and data range

`include "bhr_assert.svh"

module bhr_jeq_frame_sync
  import bhr_jeq_pkg::*;
  import bhr_jeq_frame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,  // verilator lint_off SYNCASYNCNET // disable iff of the assertions samples the reset

    input jeq_decision_t decision_i,

    output logic     [SLOT_W-1:0] cfg_slot_o,
    input  jeq_cfg_t              cfg_i,

    output logic               mark_valid_o,
    output logic [ SLOT_W-1:0] mark_slot_o,
    output logic [GROUP_W-1:0] mark_group_o,

    output jeq_lms_err_t lms_err_o,

    output frame_rec_t rec_o
);

  localparam int unsigned CountWidth = $clog2(SYNC_MAX + 1);
  localparam int unsigned RecentWidth = SYNC_MAX + LANES;

  typedef enum logic [1:0] {
    SEARCH,
    FOUND,
    MISSED,
    UNDECIDED
  } search_e;

  // Record with its sector's search range
  typedef struct packed {
    jeq_hdr_t hdr;
    logic decided;
    logic [LANES-1:0] bits;
    jeq_out_lanes_t out;
    jeq_err_lanes_t err;
    jeq_end_t end_state;
    logic [TAG_W-1:0] tag;
    logic [SYMBOL_W-1:0] first_end;
    logic [SYMBOL_W-1:0] last_end;
    logic [SYNC_MAX-1:0] pattern;
    logic [SYNC_MAX-1:0] len_mask;
    logic [SYNC_TOL_W-1:0] tol;
    logic [DATA_LEN_W-1:0] data_len;
  } ranged_t;

  // Record with the mark ends it holds
  typedef struct packed {
    jeq_hdr_t hdr;
    logic decided;
    jeq_out_lanes_t out;
    jeq_err_lanes_t err;
    jeq_end_t end_state;
    logic [TAG_W-1:0] tag;
    logic [LANES-1:0] match;
    logic range_done;
    logic [DATA_LEN_W-1:0] data_len;
  } matched_t;

  localparam logic signed [Y_W:0] ErrorMax = (Y_W + 1)'(2 ** (ERR_W - 1) - 1);
  localparam logic signed [Y_W:0] ErrorMin = -(Y_W + 1)'(2 ** (ERR_W - 1));

  function automatic jeq_err_t saturate_error(logic signed [Y_W:0] value);
    if (value > ErrorMax) begin
      return ErrorMax[ERR_W-1:0];
    end else if (value < ErrorMin) begin
      return ErrorMin[ERR_W-1:0];
    end
    return value[ERR_W-1:0];
  endfunction

  function automatic logic [CountWidth-1:0] count_ones(logic [SYNC_MAX-1:0] value);
    logic [CountWidth-1:0] total;
    total = '0;
    for (int unsigned bit_index = 0; bit_index < SYNC_MAX; bit_index++) begin
      total = total + CountWidth'(value[bit_index]);
    end
    return total;
  endfunction

  // Unused fields of the shared records
  logic unused_fields;
  assign unused_fields = ^{
      decision_i.hdr.acq,
      decision_i.ideal,
      decision_i.y,
      cfg_i.tag,
      cfg_i.ratio_written,
      cfg_i.freeze,
      cfg_i.g0,
      cfg_i.g1,
      cfg_i.g2,
      cfg_i.ratio,
      cfg_i.r1_delay,
      cfg_i.r2_delay,
      cfg_i.r2_frac,
      cfg_i.kp_acq,
      cfg_i.ki_acq,
      cfg_i.kp_trk,
      cfg_i.ki_trk,
      cfg_i.mu,
      cfg_i.main_tap
  };

  // Stage 1: errors and the sector's search range
  logic [7:0] acq_groups;
  logic [SYNC_LEN_W-1:0] sync_len;
  logic [SYNC_WINDOW_W-1:0] sync_window;
  logic [DATA_LEN_W-1:0] data_len;
  logic [SYNC_MAX-1:0] len_mask;
  ranged_t ranged_d;
  ranged_t ranged_q;

  assign cfg_slot_o = decision_i.hdr.slot;

  // Clamp the captured settings
  assign acq_groups = (cfg_i.acq_groups < 8'(ACQ_MIN)) ? 8'(ACQ_MIN) : cfg_i.acq_groups;
  assign sync_len = (cfg_i.sync_len < SYNC_LEN_W'(SYNC_MIN)) ? SYNC_LEN_W'(SYNC_MIN) :
      (cfg_i.sync_len > SYNC_LEN_W'(SYNC_MAX)) ? SYNC_LEN_W'(SYNC_MAX) : cfg_i.sync_len;
  assign sync_window = (cfg_i.sync_window == '0) ? SYNC_WINDOW_W'(1) : cfg_i.sync_window;
  assign data_len = (cfg_i.data_len == '0) ? DATA_LEN_W'(1) :
      (cfg_i.data_len > DATA_LEN_W'(DATA_LEN_MAX)) ? DATA_LEN_W'(DATA_LEN_MAX) : cfg_i.data_len;
  assign len_mask = {SYNC_MAX{1'b1}} >> (SYNC_LEN_W'(SYNC_MAX) - sync_len);

  always_comb begin
    ranged_d = '0;
    ranged_d.hdr = decision_i.hdr;
    ranged_d.decided = decision_i.decided;
    ranged_d.bits = decision_i.bits;
    ranged_d.out = decision_i.out;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      ranged_d.err[lane] = saturate_error((Y_W + 1)'(signed'(decision_i.y[lane])) -
                                          ((Y_W + 1)'(signed'(decision_i.ideal[lane])) <<< 4));
    end

    // A sector without groups reports no timing state
    if (decision_i.hdr.index != '0) begin
      ranged_d.end_state = decision_i.end_state;
    end
    ranged_d.tag = cfg_i.tag;
    ranged_d.first_end = SYMBOL_W'({acq_groups, 2'b00}) + SYMBOL_W'(sync_len) - 1'b1;
    ranged_d.last_end = ranged_d.first_end + SYMBOL_W'(sync_window) - 1'b1;
    ranged_d.pattern = cfg_i.sync_pattern & len_mask;
    ranged_d.len_mask = len_mask;
    ranged_d.tol = cfg_i.sync_tol;
    ranged_d.data_len = data_len;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ranged_q <= '0;
    end else begin
      ranged_q <= ranged_d;
    end
  end

  // Stage 2: mark ends in the group
  logic ranged_group;
  logic [SYMBOL_W-1:0] ranged_base;
  logic [SYNC_MAX-1:0] history_q;
  logic [SYNC_MAX-1:0] history;
  logic [RecentWidth-1:0] recent;
  logic [LANES-1:0] close_enough;
  logic [LANES-1:0] in_range;
  matched_t matched_d;
  matched_t matched_q;

  assign ranged_group = ranged_q.hdr.valid && !ranged_q.hdr.last;
  assign ranged_base = {ranged_q.hdr.index, 2'b00};

  // Append the group's bits, newest in bit 0
  assign history = (ranged_q.hdr.index == '0) ? '0 : history_q;
  assign recent = {history, ranged_q.bits[0], ranged_q.bits[1], ranged_q.bits[2], ranged_q.bits[3]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (ranged_group && ranged_q.decided) begin
      history_q <= recent[SYNC_MAX-1:0];
    end
  end

  // Compare the mark ending at each lane
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      close_enough[lane] = count_ones((recent[LANES-1-lane+:SYNC_MAX] ^ ranged_q.pattern) &
                                      ranged_q.len_mask) <= CountWidth'(ranged_q.tol);
      in_range[lane] = (ranged_base + SYMBOL_W'(lane) >= ranged_q.first_end) &&
          (ranged_base + SYMBOL_W'(lane) <= ranged_q.last_end);
    end
  end

  always_comb begin
    matched_d.hdr = ranged_q.hdr;
    matched_d.decided = ranged_q.decided;
    matched_d.out = ranged_q.out;
    matched_d.err = ranged_q.err;
    matched_d.end_state = ranged_q.end_state;
    matched_d.tag = ranged_q.tag;
    matched_d.match = (ranged_group && ranged_q.decided) ? (close_enough & in_range) : '0;
    matched_d.range_done = ranged_base + SYMBOL_W'(LANES - 1) >= ranged_q.last_end;
    matched_d.data_len = ranged_q.data_len;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      matched_q <= '0;
    end else begin
      matched_q <= matched_d;
    end
  end

  // Stage 3: search state and data lanes
  search_e state_q;
  search_e state_d;
  search_e state;
  logic [DATA_LEN_W-1:0] remaining_q;
  logic [DATA_LEN_W-1:0] remaining_d;
  logic [DATA_LEN_W-1:0] remaining;
  logic [SYMBOL_W-1:0] sync_pos_q;
  logic [SYMBOL_W-1:0] sync_pos_d;
  logic [SYMBOL_W-1:0] sync_pos;
  logic closed_q;
  logic closed_d;
  logic closed;
  logic open_q;
  logic open_d;
  logic starting;
  logic matched_group;
  logic matched_end;
  logic found_now;
  logic [1:0] mark_lane;
  logic [LANE_IDX_W-1:0] start;
  logic [LANE_IDX_W-1:0] count;
  logic [LANE_IDX_W-1:0] available;
  logic [LANES-1:0] data_lanes;
  frame_rec_t rec_d;
  frame_rec_t rec_q;
  jeq_lms_err_t lms_err_d;
  jeq_lms_err_t lms_err_q;

  assign matched_group = matched_q.hdr.valid && !matched_q.hdr.last;
  assign matched_end = matched_q.hdr.valid && matched_q.hdr.last;

  // Start each sector afresh
  assign starting = !open_q;
  assign state = starting ? SEARCH : state_q;
  assign remaining = starting ? matched_q.data_len : remaining_q;
  assign sync_pos = starting ? '0 : sync_pos_q;
  assign closed = starting ? 1'b0 : closed_q;

  // Take the first mark end of the range
  always_comb begin
    mark_lane = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (matched_q.match[lane]) begin
        mark_lane = 2'(lane);
      end
    end
  end

  assign found_now = matched_group && state == SEARCH && |matched_q.match;

  // Count the data lanes of the group
  assign start = found_now ? LANE_IDX_W'(mark_lane) + 1'b1 : '0;
  assign available = LANE_IDX_W'(LANES) - start;
  always_comb begin
    count = '0;
    if (found_now || (matched_group && state == FOUND)) begin
      count = (remaining < DATA_LEN_W'(available)) ? LANE_IDX_W'(remaining) : available;
    end
  end
  assign data_lanes = LANES'((({LANES{1'b1}} << count) ^ {LANES{1'b1}}) << start);

  // Step the search
  always_comb begin
    state_d = state;
    if (matched_group && state == SEARCH) begin
      if (!matched_q.decided) begin
        state_d = UNDECIDED;
      end else if (|matched_q.match) begin
        state_d = FOUND;
      end else if (matched_q.range_done) begin
        state_d = MISSED;
      end
    end
  end

  assign remaining_d = remaining - DATA_LEN_W'(count);
  assign sync_pos_d  = found_now ? {matched_q.hdr.index, mark_lane} : sync_pos;

  // Close the output after the last data symbol, or at the end record
  // The close waits for the record after the last data symbol, which always comes, so that a
  // close never forms a beat of its own.
  always_comb begin
    rec_d = '0;
    rec_d.hdr = matched_q.hdr;
    rec_d.first = matched_q.hdr.valid && starting;
    rec_d.tag = matched_q.tag;
    rec_d.out = matched_q.out;
    rec_d.start = start;
    rec_d.count = count;
    rec_d.error_lanes = matched_q.decided ? data_lanes : '0;
    rec_d.err = matched_q.err;
    rec_d.close = matched_q.hdr.valid && !closed && (matched_end || (state == FOUND &&
                                                                     remaining == '0));
    rec_d.flags.sync_miss = state == MISSED;
    rec_d.flags.truncated = state == SEARCH || state == UNDECIDED ||
        (state == FOUND && remaining != '0);
    rec_d.flags.overflow = 1'b0;
    rec_d.found = state_d == FOUND;
    rec_d.sync_pos = sync_pos_d;
    rec_d.end_state = matched_q.end_state;
  end

  assign closed_d = closed || rec_d.close;
  assign open_d   = matched_q.hdr.valid ? !matched_end : open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEARCH;
      remaining_q <= '0;
      sync_pos_q <= '0;
      closed_q <= 1'b0;
      open_q <= 1'b0;
    end else if (matched_q.hdr.valid) begin
      state_q <= state_d;
      remaining_q <= remaining_d;
      sync_pos_q <= sync_pos_d;
      closed_q <= closed_d;
      open_q <= open_d;
    end
  end

  // Pass the records on
  // The LMS takes the error records of decided groups only.
  always_comb begin
    lms_err_d.hdr = matched_q.hdr;
    lms_err_d.hdr.valid = matched_group && matched_q.decided;
    lms_err_d.data = rec_d.error_lanes;
    lms_err_d.err = matched_q.err;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_q <= '0;
      lms_err_q <= '0;
      mark_valid_o <= 1'b0;
      mark_slot_o <= '0;
      mark_group_o <= '0;
    end else begin
      rec_q <= rec_d;
      lms_err_q <= lms_err_d;
      mark_valid_o <= found_now;
      mark_slot_o <= matched_q.hdr.slot;
      mark_group_o <= matched_q.hdr.index;
    end
  end

  assign rec_o = rec_q;
  assign lms_err_o = lms_err_q;

  // Check the record order and the data count
  logic order_open_q;
  logic [SLOT_W-1:0] order_slot_q;
  logic [GROUP_W-1:0] order_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_open_q <= 1'b0;
      order_slot_q <= '0;
      order_next_q <= '0;
    end else if (decision_i.hdr.valid) begin
      order_open_q <= !decision_i.hdr.last;
      order_slot_q <= decision_i.hdr.slot;
      order_next_q <= decision_i.hdr.index + 1'b1;
    end
  end

  `BHR_ASSERT_KNOWN(InputValidKnown_A, decision_i.hdr.valid)
  `BHR_ASSERT(InputKnown_A, decision_i.hdr.valid |-> !$isunknown
                            ({decision_i.hdr, decision_i.decided, decision_i.bits}))
  `BHR_ASSERT(
      InputInSector_A,
      decision_i.hdr.valid && order_open_q |-> decision_i.hdr.slot == order_slot_q && decision_i.hdr.index == order_next_q)
  `BHR_ASSERT(
      InputStartsSector_A,
      decision_i.hdr.valid && !order_open_q && !decision_i.hdr.last |-> decision_i.hdr.index == '0)
  `BHR_ASSERT(
      EndCountsGroups_A,
      decision_i.hdr.valid && decision_i.hdr.last && order_open_q |-> decision_i.hdr.index == order_next_q)
  `BHR_ASSERT(UndecidedOnlyAtEnd_A,
              matched_group && matched_q.decided && open_q |-> state_q != UNDECIDED)
  `BHR_ASSERT(DataWithinLength_A, matched_q.hdr.valid |-> remaining_d <= remaining)
  `BHR_ASSERT(DataOnlyAfterMark_A, count != '0 |-> state_d == FOUND)
  `BHR_ASSERT(CloseOnce_A, rec_d.close |-> !closed)
  `BHR_ASSERT(CloseWithoutData_A, rec_d.close |-> count == '0)
  `BHR_ASSERT(SectorCloses_A, matched_end |-> closed_d)
  `BHR_COVER(MarkFound_C, found_now)
  `BHR_COVER(MarkInLastLane_C, found_now && mark_lane == 2'd3)
  `BHR_COVER(SyncMissed_C, matched_end && state == MISSED)
  `BHR_COVER(Truncated_C, matched_end && rec_d.flags.truncated && state == FOUND)
  `BHR_COVER(ClosedEarly_C, rec_d.close && !matched_end)

endmodule
