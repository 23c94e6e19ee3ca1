// Merge proof harness

`include "bhr_assert.svh"

module bhr_merge_check
  import bhr_pkg::*;
#(
    // Positions a lane may hand past the oldest position the other lane has not handed
    parameter int unsigned PositionLead = 5,
    // Cycles from one descriptor of a lane to the next
    parameter int unsigned SlotSpacing = SLOT_CYCLES,
    // Cycles a written window may wait for the output once every earlier position is handed
    parameter int unsigned ProgressBound = 8,
    // Lanes hand on the schedule of a full-rate input and the output is always ready
    parameter bit Paced = 1'b0,
    // Cycles from the write of the watched LLR to its output beat, checked when Paced
    parameter int unsigned LatencyBound = 3 * WIN_BITS / 2,
    localparam int unsigned BeatWidth = WIN_IDX_W - 1
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic     [          1:0] hand_i,
    input logic     [          1:0] empty_i,
    input logic     [    TAG_W-1:0] tag_i        [2],
    input logic     [          1:0] training_i,
    input logic     [          1:0] first_i,
    input logic     [          1:0] last_i,
    input logic     [BeatWidth-1:0] beats_i      [2],
    input bhr_llr_t                 llr_i        [2],
    input logic                     watch_i,
    input logic     [WIN_IDX_W-1:0] watch_index_i,
    input logic                     watch_lane_i,
    input logic                     m_ready_i,

    output logic idle_o,
    output logic window_out_o,
    output logic watch_out_o
);

  localparam int unsigned NumLanes = 2;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned PointerWidth = $clog2(QueueDepth);
  localparam int unsigned CountWidth = 3;
  localparam int unsigned CreditWidth = $clog2(MERGE_BUFS + 1);
  localparam int unsigned LeadWidth = 4;
  localparam int unsigned SpacingWidth = $clog2(SlotSpacing + 1);
  localparam int unsigned ProgressWidth = $clog2(ProgressBound + 1);
  localparam logic signed [LeadWidth-1:0] LeadZero = LeadWidth'((PositionLead + 1) / 2);
  localparam logic signed [LeadWidth-1:0] LeadOne = LeadWidth'((PositionLead - 1) / 2);
  localparam logic [WIN_IDX_W-1:0] FirstIndex = WIN_IDX_W'(WIN_BITS - 1);

  // Descriptor as handed, with the window's count among its lane's windows
  typedef struct packed {
    logic empty;
    logic [TAG_W-1:0] tag;
    logic training;
    logic first;
    logic last;
    logic [BeatWidth-1:0] beats;
    logic watched;
    logic [CountWidth-1:0] count;
  } entry_t;

  // Lane state
  logic since_ok[NumLanes];
  logic [SpacingWidth-1:0] since_q[NumLanes];
  logic writing_q[NumLanes];
  logic write_watched_q[NumLanes];
  logic [WIN_IDX_W-1:0] index_q[NumLanes];
  logic [CreditWidth-1:0] outstanding_q[NumLanes];
  logic [CountWidth-1:0] handed_q[NumLanes];
  logic [CountWidth-1:0] finished_q[NumLanes];
  logic signed [LeadWidth-1:0] lead_q;
  logic hand[NumLanes];
  logic arm[NumLanes];
  logic can_arm[NumLanes];
  logic write_done[NumLanes];

  // Merge ports
  logic win_valid[NumLanes];
  bhr_win_t win[NumLanes];
  logic llr_valid[NumLanes];
  logic [WIN_IDX_W-1:0] llr_index[NumLanes];
  logic [1:0] buf_release;
  logic m_valid;
  logic [M_TDATA_W-1:0] m_data;
  logic [M_TUSER_W-1:0] m_user;
  logic m_last;
  logic cand_valid;
  bhr_cand_t cand;

  // Watched bit
  logic watching_q;
  logic captured_q;
  logic [WIN_IDX_W-1:0] watch_index_q;
  bhr_llr_t watch_value_q;

  // Hand descriptors and write LLRs 63 down to 0
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic lead_ok;
    logic credit_ok;
    logic free;

    assign since_ok[lane] = since_q[lane] >= SpacingWidth'(SlotSpacing - 1);
    assign write_done[lane] = writing_q[lane] && index_q[lane] == '0;
    assign free = (!writing_q[lane] || write_done[lane]) && since_ok[lane];
    assign credit_ok = empty_i[lane] || outstanding_q[lane] < CreditWidth'(MERGE_BUFS);
    if (lane == 0) begin : g_lead
      assign lead_ok = lead_q <= LeadZero;
    end else begin : g_lead
      assign lead_ok = -lead_q <= LeadOne;
    end
    assign hand[lane] = hand_i[lane] && free && credit_ok && lead_ok;
    // Two windows handed together are watched by the lane that watch_lane_i names
    assign can_arm[lane] = hand[lane] && !empty_i[lane] && watch_i && !watching_q;
    assign arm[lane] = can_arm[lane] && (!can_arm[1-lane] || watch_lane_i == lane[0]);

    assign win_valid[lane] = hand[lane];
    assign win[lane] = '{
            empty: empty_i[lane],
            tag: tag_i[lane],
            training: training_i[lane],
            first: first_i[lane],
            last: last_i[lane],
            len: WIN_LEN_W'(2 * (int'(beats_i[lane]) + 1))
        };
    assign llr_valid[lane] = writing_q[lane];
    assign llr_index[lane] = index_q[lane];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        since_q[lane] <= '1;
        writing_q[lane] <= 1'b0;
        write_watched_q[lane] <= 1'b0;
        index_q[lane] <= '0;
        outstanding_q[lane] <= '0;
        handed_q[lane] <= '0;
        finished_q[lane] <= '0;
      end else begin
        if (hand[lane]) begin
          since_q[lane] <= '0;
        end else if (!since_ok[lane]) begin
          since_q[lane] <= since_q[lane] + 1'b1;
        end
        if (hand[lane] && !empty_i[lane]) begin
          writing_q[lane] <= 1'b1;
          write_watched_q[lane] <= arm[lane];
          index_q[lane] <= FirstIndex;
          handed_q[lane] <= handed_q[lane] + 1'b1;
        end else if (write_done[lane]) begin
          writing_q[lane] <= 1'b0;
        end else if (writing_q[lane]) begin
          index_q[lane] <= index_q[lane] - 1'b1;
        end
        if (write_done[lane]) begin
          finished_q[lane] <= finished_q[lane] + 1'b1;
        end
        outstanding_q[lane] <= outstanding_q[lane] +
            CreditWidth'(hand[lane] && !empty_i[lane]) - CreditWidth'(buf_release[lane]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q <= '0;
    end else begin
      lead_q <= lead_q + LeadWidth'(hand[0]) - LeadWidth'(hand[1]);
    end
  end

  // Merge under test
  bhr_merge #(
      .DescSpacing(SlotSpacing)
  ) u_merge (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .win_valid_i  (win_valid),
      .win_i        (win),
      .llr_valid_i  (llr_valid),
      .llr_idx_i    (llr_index),
      .llr_i        (llr_i),
      .buf_release_o(buf_release),
      .m_valid_o    (m_valid),
      .m_ready_i    (m_ready_i),
      .m_data_o     (m_data),
      .m_user_o     (m_user),
      .m_last_o     (m_last),
      .cand_valid_o (cand_valid),
      .cand_o       (cand)
  );

  // Expected order: positions alternate between the lanes, and an empty position gives no window
  // Descriptors are taken in position order one a cycle as they are handed, and every non-empty
  // one joins the queue of windows expected at the output.
  entry_t descriptor_q[NumLanes][QueueDepth];
  logic [PointerWidth:0] descriptor_head_q[NumLanes];
  logic [PointerWidth:0] descriptor_tail_q[NumLanes];
  logic [NumLanes-1:0] descriptor_full;
  logic turn_q;
  logic take;
  entry_t taken;

  entry_t window_q[QueueDepth];
  logic window_lane_q[QueueDepth];
  logic [PointerWidth:0] window_head_q;
  logic [PointerWidth:0] window_tail_q;
  logic window_full;
  logic [BeatWidth-1:0] out_beat_q;
  entry_t current;
  logic current_lane;
  logic due;
  logic due_written;
  logic transfer;
  logic transfer_last;
  logic [NumLanes-1:0] drained;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_descriptor
    assign descriptor_full[lane] =
        (descriptor_tail_q[lane] - descriptor_head_q[lane]) == (PointerWidth + 1)'(QueueDepth);
    assign drained[lane] = transfer_last && current_lane == lane[0];

    always_ff @(posedge clk_i) begin
      if (hand[lane]) begin
        descriptor_q[lane][descriptor_tail_q[lane][PointerWidth-1:0]] <= '{
            empty: empty_i[lane],
            tag: tag_i[lane],
            training: training_i[lane],
            first: first_i[lane],
            last: last_i[lane],
            beats: beats_i[lane],
            watched: arm[lane],
            count: handed_q[lane]
        };
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        descriptor_head_q[lane] <= '0;
        descriptor_tail_q[lane] <= '0;
      end else begin
        if (hand[lane]) begin
          descriptor_tail_q[lane] <= descriptor_tail_q[lane] + 1'b1;
        end
        if (take && turn_q == lane[0]) begin
          descriptor_head_q[lane] <= descriptor_head_q[lane] + 1'b1;
        end
      end
    end
  end

  assign take = descriptor_head_q[turn_q] != descriptor_tail_q[turn_q];
  assign taken = descriptor_q[turn_q][descriptor_head_q[turn_q][PointerWidth-1:0]];
  assign window_full = (window_tail_q - window_head_q) == (PointerWidth + 1)'(QueueDepth);

  always_ff @(posedge clk_i) begin
    if (take && !taken.empty) begin
      window_q[window_tail_q[PointerWidth-1:0]] <= taken;
      window_lane_q[window_tail_q[PointerWidth-1:0]] <= turn_q;
    end
  end

  // Follow the output through the head window
  assign due = window_head_q != window_tail_q;
  assign current = window_q[window_head_q[PointerWidth-1:0]];
  assign current_lane = window_lane_q[window_head_q[PointerWidth-1:0]];
  assign due_written = due && (finished_q[current_lane] - current.count - 1'b1) < CountWidth'(4);
  assign transfer = m_valid && m_ready_i;
  assign transfer_last = transfer && out_beat_q == current.beats;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
      window_head_q <= '0;
      window_tail_q <= '0;
      out_beat_q <= '0;
    end else begin
      if (take) begin
        turn_q <= !turn_q;
      end
      if (take && !taken.empty) begin
        window_tail_q <= window_tail_q + 1'b1;
      end
      if (transfer_last) begin
        window_head_q <= window_head_q + 1'b1;
        out_beat_q <= '0;
      end else if (transfer) begin
        out_beat_q <= out_beat_q + 1'b1;
      end
    end
  end

  // Watch one bit of one window from the lane port to the output
  // A window is chosen as it is handed, and the bit by its index, so every bit can be watched.
  logic [NumLanes-1:0] capture;
  logic watch_out;
  logic watch_done;
  bhr_llr_t watch_seen;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_capture
    assign capture[lane] = write_watched_q[lane] && writing_q[lane] &&
        index_q[lane] == watch_index_q;
  end

  assign watch_out  = transfer && current.watched && out_beat_q == watch_index_q[WIN_IDX_W-1:1];
  assign watch_done = transfer_last && current.watched;
  assign watch_seen = watch_index_q[0] ? cand.bit1 : cand.bit0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      captured_q <= 1'b0;
    end else if (arm[0] || arm[1]) begin
      watching_q <= 1'b1;
      captured_q <= 1'b0;
    end else begin
      if (capture != '0) begin
        captured_q <= 1'b1;
      end
      if (watch_done) begin
        watching_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (arm[0] || arm[1]) begin
      watch_index_q <= watch_index_i;
    end
    if (capture != '0) begin
      watch_value_q <= capture[0] ? llr_i[0] : llr_i[1];
    end
  end

  // Count the cycles from the write of the watched LLR until it leaves
  localparam int unsigned AgeWidth = 10;
  logic [AgeWidth-1:0] watch_age_q;
  logic watch_left_q;
  logic watch_waiting;

  assign watch_waiting = watching_q && captured_q && !watch_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_age_q  <= '0;
      watch_left_q <= 1'b0;
    end else if (arm[0] || arm[1]) begin
      watch_age_q  <= '0;
      watch_left_q <= 1'b0;
    end else begin
      if ((capture != '0 || watch_waiting) && watch_age_q != '1) begin
        watch_age_q <= watch_age_q + 1'b1;
      end
      if (watch_out) begin
        watch_left_q <= 1'b1;
      end
    end
  end

  // Count releases ahead of the windows that left, and cycles a ready window waits
  logic [1:0] released_ahead_q[NumLanes];
  logic [1:0] released_ahead_d[NumLanes];
  logic [ProgressWidth-1:0] starved_q;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_release
    assign released_ahead_d[lane] = released_ahead_q[lane] + 2'(buf_release[lane]) -
        2'(drained[lane]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        released_ahead_q[lane] <= '0;
      end else begin
        released_ahead_q[lane] <= released_ahead_d[lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starved_q <= '0;
    end else if (due_written && !m_valid) begin
      starved_q <= starved_q + 1'b1;
    end else begin
      starved_q <= '0;
    end
  end

  // Report progress to a testbench
  assign idle_o = !due && !take && !m_valid;
  assign window_out_o = transfer_last;
  assign watch_out_o = watch_out;

  // Properties as plain expressions
  bhr_out_data_t m_fields;
  logic last_expected;
  logic beat_due;
  logic beat_exact;
  logic beat_framed;
  logic data_padded;
  logic candidate_exact;
  logic progress;
  logic release_in_step;
  logic queue_room;
  logic watch_in_time;
  logic paced;

  assign m_fields = m_data;
  assign last_expected = current.last && out_beat_q == current.beats;
  assign beat_due = due_written;
  assign beat_exact = !watch_out || (captured_q && watch_seen == watch_value_q);
  assign beat_framed = m_user == current.tag && m_last == last_expected &&
      cand.tag == current.tag && cand.training == current.training &&
      cand.first == (current.first && out_beat_q == '0) && cand.last == last_expected;
  assign data_padded = m_fields.pad0 == '0 && m_fields.pad1 == '0 &&
      m_fields.llr0 == cand.bit0.ext && m_fields.llr1 == cand.bit1.ext;
  assign candidate_exact = cand_valid == transfer;
  assign progress = starved_q < ProgressWidth'(ProgressBound);
  assign release_in_step = released_ahead_d[0] != 2'd3 && released_ahead_d[1] != 2'd3;
  // Pace the lanes as a full-rate input does. Lane 0 asks to hand in every cycle, and lane 1
  // asks half a slot after lane 0 has handed. The paced check times the watched bit only, so it
  // also fixes the values the order checks leave free, to keep the search short.
  logic half_slot;

  assign half_slot = since_q[0] >= SpacingWidth'(SlotSpacing / 2 - 1) &&
      since_q[0] < SpacingWidth'(SlotSpacing - 1);
  assign paced = hand_i[0] && hand_i[1] == half_slot && m_ready_i && tag_i[0] == '0 &&
      tag_i[1] == '0 && training_i == '0 && first_i == '0 && last_i == '0 && llr_i[0] == '0 &&
      llr_i[1] == '0;
  assign watch_in_time = !Paced || !watch_waiting || watch_age_q <= AgeWidth'(LatencyBound);
  assign queue_room = !(hand[0] && descriptor_full[0]) && !(hand[1] && descriptor_full[1]) &&
      !(take && !taken.empty && window_full);

`ifdef FORMAL
  // Previous output, for the stream rules
  logic held_q;
  logic [M_TDATA_W-1:0] data_q;
  logic [M_TUSER_W-1:0] user_q;
  logic last_q;
  bhr_cand_t cand_q;
  logic stream_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= m_valid && !m_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= m_data;
    user_q <= m_user;
    last_q <= m_last;
    cand_q <= cand;
  end

  assign stream_held = !held_q ||
      (m_valid && m_data == data_q && m_user == user_q && m_last == last_q && cand == cand_q);

  // Start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
    if (Paced) begin
      assume (paced);
    end
  end

  // Check order, framing, progress and buffer release
  always_comb begin
    if (rst_ni) begin
      if (transfer) begin
        assert (beat_due);
        assert (beat_exact);
        assert (beat_framed);
        assert (data_padded);
      end
      assert (candidate_exact);
      assert (stream_held);
      assert (progress);
      assert (release_in_step);
      assert (queue_room);
      assert (watch_in_time);
    end
  end

  // Reach full lanes, a window that ends a sector and a watched bit
  always_comb begin
    if (rst_ni) begin
      cover (outstanding_q[0] == CreditWidth'(MERGE_BUFS) &&
             outstanding_q[1] == CreditWidth'(MERGE_BUFS));
      cover (transfer_last && m_last);
      cover (watch_out);
    end
  end
`else
  // Check order, framing, progress and buffer release
  `BHR_ASSERT(BeatDue_A, transfer |-> beat_due)
  `BHR_ASSERT(BeatExact_A, transfer |-> beat_exact)
  `BHR_ASSERT(BeatFramed_A, transfer |-> beat_framed)
  `BHR_ASSERT(DataPadded_A, transfer |-> data_padded)
  `BHR_ASSERT(CandidateValid_A, candidate_exact)
  `BHR_ASSERT(StreamHeld_A, m_valid && !m_ready_i |=> m_valid && $stable(m_data) && $stable(m_user)
                            && $stable(m_last) && $stable(cand))
  `BHR_ASSERT(Progress_A, progress)
  `BHR_ASSERT(ReleaseInStep_A, release_in_step)
  `BHR_ASSERT(QueueRoom_A, queue_room)
  `BHR_ASSERT(WatchInTime_A, watch_in_time)
  if (Paced) begin : g_paced
    `BHR_ASSUME(Paced_M, paced)
  end

  `BHR_COVER(
      LanesFull_C,
      outstanding_q[0] == CreditWidth'(MERGE_BUFS) && outstanding_q[1] == CreditWidth'(MERGE_BUFS))
  `BHR_COVER(SectorEnd_C, transfer_last && m_last)
  `BHR_COVER(WatchOut_C, watch_out)
`endif

endmodule
