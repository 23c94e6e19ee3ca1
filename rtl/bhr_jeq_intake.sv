// Equalizer sample intake

`include "bhr_assert.svh"

module bhr_jeq_intake
  import bhr_jeq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni, // verilator lint_off SYNCASYNCNET // also read by the assertions

    input  logic                 s_valid_i,
    output logic                 s_ready_o,
    input  logic [S_TDATA_W-1:0] s_data_i,
    input  logic [    TAG_W-1:0] s_user_i,
    input  logic                 s_last_i,

    input logic              slot_free_i,
    input logic [SLOT_W-1:0] slot_next_i,

    output logic              take_o,
    output logic [SLOT_W-1:0] take_slot_o,
    output logic [ TAG_W-1:0] take_tag_o,
    output logic              lost_o,

    output jeq_sector_t head_o,
    output logic        head_valid_o,
    output jeq_sector_t next_o,
    output logic        next_valid_o,
    input  logic        pop_i,

    input logic [READERS-1:0][WINDOW_ADDR_W-1:0] keep_i,

    output jeq_out_t [READERS-1:0][WINDOW_DEPTH-1:0] window_o
);

  localparam int unsigned Depth = SECTOR_QUEUE_DEPTH;
  localparam int unsigned FillWidth = $clog2(Depth + 1);
  localparam int unsigned EntryWidth = $clog2(Depth);
  localparam int unsigned RowWidth = WINDOW_ADDR_W - $clog2(LANES);
  localparam int unsigned Rows = WINDOW_DEPTH / LANES;
  localparam logic [COUNT_W-1:0] BeatSamples = COUNT_W'(LANES);
  localparam logic [WINDOW_ADDR_W-1:0] HeldLimit = WINDOW_ADDR_W'(WINDOW_DEPTH - LANES);

  `BHR_ASSERT_INIT(RowsWhole_A, Rows * LANES == WINDOW_DEPTH)
  `BHR_ASSERT_INIT(DepthPower_A, Depth == (1 << EntryWidth))
  `BHR_ASSERT_INIT(DataWidth_A, S_TDATA_W == READERS * LANES * SAMPLE_W)

  // Beat acceptance and framing
  logic accept;
  logic first_q, first_d;
  logic drop_q, drop_d;
  logic first_beat;
  logic take;
  logic keep_beat;

  // The input waits only while the synchronized reset holds the block.
  assign s_ready_o = rst_ni;
  assign accept = s_valid_i && s_ready_o;
  assign first_beat = accept && first_q;
  assign take = first_beat && slot_free_i;
  assign keep_beat = accept && (first_q ? slot_free_i : !drop_q);

  assign take_o = take;
  assign take_slot_o = slot_next_i;
  assign take_tag_o = s_user_i;
  assign lost_o = first_beat && !slot_free_i;

  always_comb begin
    first_d = first_q;
    drop_d  = drop_q;
    if (accept) begin
      first_d = s_last_i;
      if (first_q) begin
        drop_d = !slot_free_i && !s_last_i;
      end else if (s_last_i) begin
        drop_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      drop_q  <= 1'b0;
    end else begin
      first_q <= first_d;
      drop_q  <= drop_d;
    end
  end

  // Window write pointer
  logic [WINDOW_ADDR_W-1:0] wptr_q, wptr_d;

  assign wptr_d = keep_beat ? wptr_q + WINDOW_ADDR_W'(LANES) : wptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q <= '0;
    end else begin
      wptr_q <= wptr_d;
    end
  end

  // Raw windows, four samples a row
  jeq_out_t [READERS-1:0][Rows-1:0][LANES-1:0] rows_q;
  logic [RowWidth-1:0] write_row;

  assign write_row = wptr_q[WINDOW_ADDR_W-1-:RowWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q <= '0;
    end else if (keep_beat) begin
      for (int reader = 0; reader < READERS; reader++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          rows_q[reader][write_row][lane] <= s_data_i[(reader*LANES+lane)*SAMPLE_W+:SAMPLE_W];
        end
      end
    end
  end

  for (genvar reader = 0; reader < READERS; reader++) begin : gen_window
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
        assign window_o[reader][row*LANES+lane] = rows_q[reader][row][lane];
      end
    end
  end

  // Queue of sectors in the windows, entry 0 the oldest
  jeq_sector_t [Depth-1:0] queue_q, queue_d;
  logic [FillWidth-1:0] fill_q, fill_d;
  logic receiving;
  logic [EntryWidth-1:0] tail;

  // The newest entry is still receiving beats until its closing beat.
  assign receiving = (fill_q != '0) && !queue_q[tail].ended;
  assign tail = EntryWidth'(fill_q - 1'b1);

  always_comb begin
    jeq_sector_t [Depth-1:0] updated;
    logic [FillWidth-1:0] count;
    logic [EntryWidth-1:0] newest;

    updated = queue_q;
    count   = fill_q;
    newest  = tail;

    // Drop the closed sector first, so that a first beat in the same cycle can take its entry
    if (pop_i) begin
      for (int entry = 0; entry < Depth - 1; entry++) begin
        updated[entry] = updated[entry+1];
      end
      updated[Depth-1] = '0;
      count = count - 1'b1;
      newest = newest - 1'b1;
    end

    // Add a beat to the sector being received
    if (keep_beat && !first_q) begin
      updated[newest].count = queue_q[tail].count + BeatSamples;
      updated[newest].ended = s_last_i;
    end

    // Open a sector at its first beat
    if (take) begin
      updated[EntryWidth'(count)] = '{
          slot: slot_next_i,
          base: wptr_q,
          count: BeatSamples,
          ended: s_last_i
      };
      count = count + 1'b1;
    end

    queue_d = updated;
    fill_d  = count;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
      fill_q  <= '0;
    end else begin
      queue_q <= queue_d;
      fill_q  <= fill_d;
    end
  end

  assign head_o = queue_q[0];
  assign head_valid_o = fill_q != '0;
  assign next_o = queue_q[1];
  assign next_valid_o = fill_q > FillWidth'(1);

  // Check framing and the sector queue
  `BHR_ASSERT_KNOWN(ValidKnown_A, s_valid_i)
  `BHR_ASSERT(BeatKnown_A, s_valid_i |-> !$isunknown({s_last_i, s_data_i}))
  `BHR_ASSERT(FirstKnown_A, first_beat |-> !$isunknown({s_user_i, slot_free_i}))
  `BHR_ASSERT(SlotKnown_A, take |-> !$isunknown(slot_next_i))
  `BHR_ASSERT_KNOWN(PopKnown_A, pop_i)
  `BHR_ASSERT(QueueRoom_A, take |-> fill_q < FillWidth'(Depth) || pop_i)
  `BHR_ASSERT(PopHeld_A, pop_i |-> head_valid_o && head_o.ended)
  `BHR_ASSERT(ReceivingBeat_A, keep_beat && !first_q |-> receiving)
  `BHR_ASSERT(OneReceiving_A, take |-> !receiving)
  `BHR_ASSERT(DroppedNotQueued_A, drop_q |-> !receiving)
  `BHR_ASSERT(CountBound_A, keep_beat && !first_q |-> queue_q[tail].count <= ~BeatSamples)
  `BHR_COVER(Lost_C, lost_o)
  `BHR_COVER(QueueFull_C, fill_q == FillWidth'(Depth))
  `BHR_COVER(OneBeatSectors_C, take && s_last_i ##1 take && s_last_i ##1 take && s_last_i)

  // Check that no held sample is overwritten
  // keep_i is the oldest sample of the head sector that the timing unit or an interpolator may
  // still read, so the four entries written must lie outside the span from it to wptr_q.
  for (genvar reader = 0; reader < READERS; reader++) begin : gen_held_check
    logic [WINDOW_ADDR_W-1:0] held;

    assign held = wptr_q - keep_i[reader];

    `BHR_ASSERT(KeepKnown_A, head_valid_o |-> !$isunknown(keep_i[reader]))
    `BHR_ASSERT(NoOverwrite_A, keep_beat && head_valid_o |-> held <= HeldLimit)
  end

endmodule
