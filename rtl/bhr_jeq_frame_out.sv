// Equalizer output beats

`include "bhr_assert.svh"

module bhr_jeq_frame_out
  import bhr_jeq_pkg::*;
  import bhr_jeq_frame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,  // verilator lint_off SYNCASYNCNET // disable iff of the assertions samples the reset

    input frame_rec_t rec_i,

    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
    output logic [M_TDATA_W-1:0] m_axis_tdata_o,
    output logic [    LANES-1:0] m_axis_tkeep_o,
    output logic [M_TUSER_W-1:0] m_axis_tuser_o,
    output logic                 m_axis_tlast_o,

    output logic              close_taken_o,
    output logic [SLOT_W-1:0] close_slot_o,

    output frame_rec_t rec_o
);

  localparam int unsigned HeldLanes = LANES - 1;
  localparam int unsigned JoinedLanes = HeldLanes + LANES;
  localparam int unsigned HeldCountWidth = $clog2(LANES);

  // Assembly state of the open sector
  jeq_out_t [HeldLanes-1:0] held_q;
  jeq_out_t [HeldLanes-1:0] held_d;
  logic [HeldCountWidth-1:0] held_count_q;
  logic [HeldCountWidth-1:0] held_count_d;
  logic [HeldCountWidth-1:0] held_count;
  jeq_out_lanes_t pending_q;
  jeq_out_lanes_t pending_d;
  logic pending_valid_q;
  logic pending_valid_d;
  logic pending_valid;
  logic overflow_q;
  logic overflow_d;
  logic overflow;

  // Joined symbols of a record
  jeq_out_lanes_t shifted;
  jeq_out_t [JoinedLanes-1:0] joined;
  logic [LANE_IDX_W+1:0] total;
  logic beat_ready;
  logic [HeldCountWidth-1:0] left_count;
  logic push_wanted;
  logic data_push;
  logic data_full;
  logic close_push;
  logic close_full;
  frame_beat_t data_entry;
  frame_close_t close_entry;
  logic rec_valid;

  assign rec_valid = rec_i.hdr.valid;

  // Restart at a sector's first record
  assign held_count = rec_i.first ? '0 : held_count_q;
  assign pending_valid = rec_i.first ? 1'b0 : pending_valid_q;
  assign overflow = rec_i.first ? 1'b0 : overflow_q;

  // Join the held symbols and the record's data symbols
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      shifted[lane] = '0;
      if (LANE_IDX_W'(lane) < rec_i.count) begin
        shifted[lane] = rec_i.out[2'(LANE_IDX_W'(lane)+rec_i.start)];
      end
    end
    for (int lane = 0; lane < JoinedLanes; lane++) begin
      if (lane < int'(held_count)) begin
        joined[lane] = held_q[lane];
      end else begin
        joined[lane] = (lane - int'(held_count) < LANES) ? shifted[lane-int'(held_count)] : '0;
      end
    end
  end

  assign total = (LANE_IDX_W + 2)'(held_count) + (LANE_IDX_W + 2)'(rec_i.count);
  assign beat_ready = total >= (LANE_IDX_W + 2)'(LANES);
  assign left_count = beat_ready ? HeldCountWidth'(total - (LANE_IDX_W + 2)'(LANES)) :
      HeldCountWidth'(total);

  // Hold back the newest full beat
  // A full beat leaves for the queue only when a later symbol of its sector exists, so that the
  // last beat can still take tlast, tkeep and the flags when the sector closes.
  assign push_wanted = rec_valid && pending_valid && (beat_ready ||
                                                      (rec_i.close && left_count != '0));
  assign data_push = push_wanted && !overflow && !data_full;
  assign overflow_d = overflow || (push_wanted && data_full);
  assign data_entry = '{slot: rec_i.hdr.slot, tag: rec_i.tag, data: pending_q};

  always_comb begin
    held_d = beat_ready ? joined[JoinedLanes-1:LANES] : joined[HeldLanes-1:0];
    held_count_d = left_count;
    pending_d = beat_ready ? joined[LANES-1:0] : pending_q;
    pending_valid_d = pending_valid || beat_ready;
    if (rec_i.close) begin
      held_count_d = '0;
      pending_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_count_q <= '0;
      pending_valid_q <= 1'b0;
      overflow_q <= 1'b0;
    end else if (rec_valid) begin
      held_count_q <= held_count_d;
      pending_valid_q <= pending_valid_d;
      overflow_q <= overflow_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_valid) begin
      held_q <= held_d;
      pending_q <= pending_d;
    end
  end

  // Form the closing beat
  // After an overflow the closing beat carries no symbol, also when the last beat would fit.
  always_comb begin
    close_entry = '0;
    close_entry.slot = rec_i.hdr.slot;
    close_entry.tag = rec_i.tag;
    close_entry.flags = rec_i.flags;
    close_entry.flags.overflow = overflow_d;
    if (!overflow_d) begin
      if (left_count != '0) begin
        close_entry.keep = LANES'((1 << left_count) - 1);
        for (int unsigned lane = 0; lane < HeldLanes; lane++) begin
          if (HeldCountWidth'(lane) < left_count) begin
            close_entry.data[lane] = joined[lane];
          end
        end
      end else if (pending_valid) begin
        close_entry.keep = '1;
        close_entry.data = pending_q;
      end
    end
  end

  assign close_push = rec_valid && rec_i.close;

  // Queue the data beats and the closing beats
  // A sector holds a slot until its closing beat is taken, so the closing queue of one entry a
  // slot never fills.
  frame_beat_t data_head;
  frame_close_t close_head;
  logic data_valid;
  logic close_valid;
  logic data_pop;
  logic close_pop;

  bhr_jeq_frame_fifo #(
      .WIDTH($bits(frame_beat_t)),
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_data_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (data_push),
      .data_i (data_entry),
      .pop_i  (data_pop),
      .valid_o(data_valid),
      .data_o (data_head),
      .full_o (data_full)
  );

  bhr_jeq_frame_fifo #(
      .WIDTH($bits(frame_close_t)),
      .DEPTH(SLOTS)
  ) u_close_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (close_push),
      .data_i (close_entry),
      .pop_i  (close_pop),
      .valid_o(close_valid),
      .data_o (close_head),
      .full_o (close_full)
  );

  // Choose the next beat
  // The data queue's head belongs to the sector of the oldest closing beat or to a later one,
  // so a closing beat goes first only when its sector has no data beat left.
  logic out_load;
  logic pick_data;
  logic pick_close;
  logic out_valid_q;
  logic out_last_q;
  logic [SLOT_W-1:0] out_slot_q;
  logic [M_TDATA_W-1:0] out_data_q;
  logic [LANES-1:0] out_keep_q;
  logic [M_TUSER_W-1:0] out_user_q;

  assign pick_data  = data_valid && (!close_valid || data_head.slot == close_head.slot);
  assign pick_close = close_valid && !pick_data;
  assign out_load   = !out_valid_q || m_axis_tready_i;
  assign data_pop   = out_load && pick_data;
  assign close_pop  = out_load && pick_close;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= pick_data || pick_close;
      out_last_q  <= pick_close;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      if (pick_close) begin
        out_slot_q <= close_head.slot;
        out_data_q <= close_head.data;
        out_keep_q <= close_head.keep;
        out_user_q <= {close_head.flags, close_head.tag};
      end else begin
        out_slot_q <= data_head.slot;
        out_data_q <= data_head.data;
        out_keep_q <= '1;
        out_user_q <= {FLAG_W'(0), data_head.tag};
      end
    end
  end

  assign m_axis_tvalid_o = out_valid_q;
  assign m_axis_tdata_o = out_data_q;
  assign m_axis_tkeep_o = out_keep_q;
  assign m_axis_tuser_o = out_user_q;
  assign m_axis_tlast_o = out_last_q;

  assign close_taken_o = out_valid_q && m_axis_tready_i && out_last_q;
  assign close_slot_o = out_slot_q;

  // Pass the record on with the sector's overflow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_o <= '0;
    end else begin
      rec_o <= rec_i;
      rec_o.flags.overflow <= overflow_d;
    end
  end

  // Check the output stream
  `BHR_ASSERT_KNOWN(ReadyKnown_A, m_axis_tready_i)
  `BHR_ASSERT_KNOWN(ValidKnown_A, m_axis_tvalid_o)
  `BHR_ASSERT(OutputHeld_A, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                            ({m_axis_tdata_o, m_axis_tkeep_o, m_axis_tuser_o, m_axis_tlast_o}))
  `BHR_ASSERT(OutputKnown_A, m_axis_tvalid_o |-> !$isunknown({m_axis_tdata_o, m_axis_tkeep_o,
                                                              m_axis_tuser_o, m_axis_tlast_o}))
  `BHR_ASSERT(
      FullBeatsBeforeLast_A,
      m_axis_tvalid_o && !m_axis_tlast_o |-> &m_axis_tkeep_o && m_axis_tuser_o[M_TUSER_W-1:TAG_W] == '0)
  `BHR_ASSERT(KeepFromLaneZero_A,
              m_axis_tvalid_o |-> ((m_axis_tkeep_o + 1'b1) & m_axis_tkeep_o) == '0)
  `BHR_ASSERT(
      MissWithoutData_A,
      m_axis_tvalid_o && m_axis_tuser_o[TAG_W] |-> m_axis_tkeep_o == '0 && !m_axis_tuser_o[TAG_W+1])
  `BHR_ASSERT(OverflowWithoutData_A,
              m_axis_tvalid_o && m_axis_tuser_o[TAG_W+2] |-> m_axis_tkeep_o == '0)

  // Check the assembly
  `BHR_ASSERT(CloseQueueRoom_A, close_push |-> !close_full)
  `BHR_ASSERT(CloseWithoutData_A, rec_valid && rec_i.close |-> rec_i.count == '0)
  `BHR_ASSERT(DataLanesInGroup_A, rec_valid |-> rec_i.start + rec_i.count <= LANE_IDX_W'(LANES))
  `BHR_ASSERT(OneBeatARecord_A, rec_valid |-> total < (LANE_IDX_W + 2)'(2 * LANES))
  `BHR_ASSERT(RecordKnown_A, rec_valid |-> !$isunknown({rec_i.first, rec_i.close, rec_i.start,
                                                        rec_i.count, rec_i.hdr}))
  `BHR_COVER(Overflow_C, push_wanted && data_full)
  `BHR_COVER(CloseWithPartial_C, close_push && !overflow_d && left_count != '0 && pending_valid)
  `BHR_COVER(CloseWaitsBehindData_C, close_valid && data_valid && data_head.slot == close_head.slot)
  `BHR_COVER(OutputStall_C, m_axis_tvalid_o && !m_axis_tready_i)

`ifndef SYNTHESIS
  // Check the data queue in steady flow
  // While the output has been ready in every cycle since it was last empty, at most one data
  // beat waits in the queue, so that a stall that starts then has the rest of the queue to fill.
  localparam int unsigned LevelWidth = $clog2(OUT_FIFO_DEPTH + 1);

  logic [LevelWidth-1:0] queued_q;
  logic ready_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      ready_run_q <= 1'b1;
    end else begin
      queued_q <= queued_q + LevelWidth'(data_push) - LevelWidth'(data_pop);
      ready_run_q <= !m_axis_tvalid_o || ready_run_q && m_axis_tready_i;
    end
  end

  `BHR_ASSERT(QueueLevelTracked_A, data_valid == (queued_q != '0))
  `BHR_ASSERT(SteadyFlowQueue_A, ready_run_q || !m_axis_tvalid_o |-> queued_q <= LevelWidth'(1))
  `BHR_COVER(SteadyFlowOneQueued_C, ready_run_q && queued_q == LevelWidth'(1) && !m_axis_tready_i)
`endif

endmodule
