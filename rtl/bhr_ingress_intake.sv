// Ingress sample intake and framing

`include "bhr_assert.svh"

module bhr_ingress_intake
  import bhr_pkg::*;
#(
    parameter int unsigned PosWidth = 8,
    parameter int unsigned TableDepth = 16,
    parameter int unsigned FreeAhead = 2 * (PAD_POSITIONS + 1) + 1,
    parameter logic [PosWidth-1:0] FreeLimitReset = PosWidth'(2)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         s_valid_i,
    output logic         s_ready_o,
    input  bhr_in_data_t s_data_i,
    input  bhr_in_user_t s_user_i,
    input  logic         s_last_i,

    input logic hold_i,
    input logic clip_erase_i,

    output logic       snap_load_o,
    output logic       snap_parity_o,
    output bhr_in_ev_t ev_o,

    input logic [ PosWidth-1:0] free_limit_i,
    input logic [FreeAhead-1:0] free_ahead_i,
    input logic [          1:0] holdoff_i,

    output logic     [  PosWidth-1:0] wpos_o,
    output bhr_win_t [TableDepth-1:0] win_o,
    output logic     [TableDepth-1:0] win_parity_o,
    output logic                      sector_end_o,
    output logic     [  PosWidth-1:0] end_pos_o,
    output logic                      end_parity_o,

    output logic                    wr_en_o,
    output logic [STORE_ADDR_W-1:0] wr_addr_o,
    output logic [STORE_WORD_W-1:0] wr_data_o
);

  localparam int unsigned BeatWidth = $clog2(WIN_BEATS);
  localparam int unsigned WordBeats = REC_PER_WORD / 2;
  localparam int unsigned WordBeatWidth = $clog2(WordBeats);
  localparam int unsigned TableIndexWidth = $clog2(TableDepth);
  localparam int unsigned OverBeat = MAX_SECTOR_BITS / 2;
  localparam int unsigned BeatCountWidth = $clog2(OverBeat + 2);
  localparam logic [BeatWidth-1:0] LastBeat = BeatWidth'(WIN_BEATS - 1);
  localparam logic signed [SAMPLE_W-1:0] SampleMin = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  localparam logic signed [SAMPLE_W-1:0] SampleMax = {1'b0, {(SAMPLE_W - 1) {1'b1}}};

  localparam bhr_win_t EmptyWindow = '{empty: 1'b1, default: '0};
  localparam logic [PosWidth-1:0] FirstPosition = '0;
  // Positions a sector end moves the writer on by
  localparam int unsigned PadStep = PAD_POSITIONS + 1;

  `BHR_ASSERT_INIT(FreeAheadSpan_A, FreeAhead > 2 * PadStep)

  // Position a is at or before position b
  function automatic logic pos_le(logic [PosWidth-1:0] a, logic [PosWidth-1:0] b);
    logic [PosWidth-1:0] diff;
    diff = b - a;
    return !diff[PosWidth-1];
  endfunction

  // Handshake
  logic ready_q, ready_d;
  logic accept;

  assign s_ready_o = ready_q && !hold_i;
  assign accept = s_valid_i && s_ready_o;

  // Sector and window state
  logic in_sector_q, in_sector_d;
  logic [PosWidth-1:0] wpos_q, wpos_d;
  logic [BeatWidth-1:0] beat_q, beat_d;
  logic first_window_q, first_window_d;
  logic next_parity_q, next_parity_d;
  logic parity_q, parity_d;
  logic [TAG_W-1:0] tag_q, tag_d;
  logic training_q, training_d;
  logic clip_erase_q, clip_erase_d;
  logic [BeatCountWidth-1:0] beat_count_q, beat_count_d;

  // Fields of this beat's sector
  logic first_beat;
  logic window_end;
  logic parity;
  logic [TAG_W-1:0] tag;
  logic training;
  logic clip_erase;

  assign first_beat = !in_sector_q;
  assign window_end = beat_q == LastBeat;
  assign parity = first_beat ? next_parity_q : parity_q;
  assign tag = first_beat ? s_user_i.tag : tag_q;
  assign training = first_beat ? s_user_i.training : training_q;
  assign clip_erase = first_beat ? clip_erase_i : clip_erase_q;

  always_comb begin
    in_sector_d = in_sector_q;
    wpos_d = wpos_q;
    beat_d = beat_q;
    first_window_d = first_window_q;
    next_parity_d = next_parity_q;
    parity_d = parity_q;
    tag_d = tag_q;
    training_d = training_q;
    clip_erase_d = clip_erase_q;
    beat_count_d = beat_count_q;
    if (accept) begin
      if (s_last_i) begin
        in_sector_d = 1'b0;
        wpos_d = wpos_q + PosWidth'(PadStep);
        beat_d = '0;
      end else begin
        in_sector_d = 1'b1;
        if (window_end) begin
          wpos_d = wpos_q + 1'b1;
          beat_d = '0;
        end else begin
          beat_d = beat_q + 1'b1;
        end
      end
      first_window_d = (first_beat || first_window_q) && !window_end;
      parity_d = parity;
      tag_d = tag;
      training_d = training;
      clip_erase_d = clip_erase;
      if (first_beat) begin
        next_parity_d = !next_parity_q;
        beat_count_d  = BeatCountWidth'(1);
      end else if (beat_count_q <= BeatCountWidth'(OverBeat)) begin
        beat_count_d = beat_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_sector_q <= 1'b0;
      wpos_q <= FirstPosition;
      beat_q <= '0;
      first_window_q <= 1'b0;
      next_parity_q <= 1'b0;
      parity_q <= 1'b0;
      tag_q <= '0;
      training_q <= 1'b0;
      clip_erase_q <= 1'b0;
      beat_count_q <= '0;
    end else begin
      in_sector_q <= in_sector_d;
      wpos_q <= wpos_d;
      beat_q <= beat_d;
      first_window_q <= first_window_d;
      next_parity_q <= next_parity_d;
      parity_q <= parity_d;
      tag_q <= tag_d;
      training_q <= training_d;
      clip_erase_q <= clip_erase_d;
      beat_count_q <= beat_count_d;
    end
  end

  assign wpos_o = wpos_q;

  // Flow control for the next beat
  // The ring entry is claimed by the first beat of a window, and a first beat of a sector
  // also waits for the sector two before it to leave the lanes.
  typedef struct packed {
    logic here;
    logic next;
    logic after_pad;
  } free_t;

  // Entries free at a position, the one after it and the first past a sector's padding
  function automatic free_t free_from(logic [PosWidth-1:0] pos, logic [PosWidth-1:0] limit);
    free_t free;
    free.here = pos_le(pos, limit);
    free.next = pos_le(pos + 1'b1, limit);
    free.after_pad = pos_le(pos + PosWidth'(PadStep), limit);
    return free;
  endfunction

  // Register the entry checks a cycle ahead
  // The scheduler compares every position the next cycle can start from with the next free
  // limit, and the beat only selects among the results. This keeps the late accept off the
  // comparators.
  free_t free_q, free_d;
  free_t free_stay;
  free_t free_window;
  free_t free_sector;

  assign free_stay = '{
          here: free_ahead_i[0],
          next: free_ahead_i[1],
          after_pad: free_ahead_i[PadStep]
      };
  assign free_window = '{
          here: free_ahead_i[1],
          next: free_ahead_i[2],
          after_pad: free_ahead_i[PadStep+1]
      };
  assign free_sector = '{
          here: free_ahead_i[PadStep],
          next: free_ahead_i[PadStep+1],
          after_pad: free_ahead_i[2*PadStep]
      };

  always_comb begin
    free_d = free_stay;
    if (accept) begin
      if (s_last_i) begin
        free_d = free_sector;
      end else if (window_end) begin
        free_d = free_window;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= free_from(FirstPosition, FreeLimitReset);
    end else begin
      free_q <= free_d;
    end
  end

  // Decide the next ready
  logic ready_idle;
  logic ready_after;

  assign ready_idle = beat_q != '0 || (free_q.here && (in_sector_q || !holdoff_i[next_parity_q]));

  always_comb begin
    if (s_last_i) begin
      ready_after = free_q.after_pad && !holdoff_i[next_parity_q^first_beat];
    end else if (window_end) begin
      ready_after = free_q.next;
    end else begin
      ready_after = 1'b1;
    end
  end

  assign ready_d = accept ? ready_after : ready_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_d;
    end
  end

  // Clip and erase flags
  logic [1:0] clipped;
  logic [1:0] erased;
  bhr_store_rec_t [1:0] beat_rec;

  assign clipped[0] = s_data_i.y0 == SampleMin || s_data_i.y0 == SampleMax;
  assign clipped[1] = s_data_i.y1 == SampleMin || s_data_i.y1 == SampleMax;
  assign erased = s_user_i.erase | (clipped & {2{clip_erase}});

  assign beat_rec[0] = '{
          y: s_data_i.y0,
          apri: s_data_i.apri0,
          erase: erased[0],
          known: s_user_i.known[0]
      };
  assign beat_rec[1] = '{
          y: s_data_i.y1,
          apri: s_data_i.apri1,
          erase: erased[1],
          known: s_user_i.known[1]
      };

  logic unused_pad;
  assign unused_pad = ^{s_data_i.pad0, s_data_i.pad1};

  // Assemble store words
  bhr_store_rec_t [REC_PER_WORD-1:0] word_q, word_d;
  logic [WordBeatWidth-1:0] word_beat;
  logic wr_en_q, wr_en_d;
  logic [STORE_ADDR_W-1:0] wr_addr_q, wr_addr_d;

  assign word_beat = beat_q[WordBeatWidth-1:0];

  always_comb begin
    word_d = word_q;
    word_d[2*word_beat+:2] = beat_rec;
  end

  assign wr_en_d   = accept && (word_beat == WordBeatWidth'(WordBeats - 1) || s_last_i);
  assign wr_addr_d = {wpos_q[RING_POS_W-1:0], beat_q[BeatWidth-1:WordBeatWidth]};

  // Take the beat's slot whenever ready, valid or not
  // The slot is rewritten every cycle until its beat is accepted and the beat count moves on,
  // so the word holds exactly what an accept enable would give, without the late accept on
  // the enables of all its bits.
  always_ff @(posedge clk_i) begin
    if (ready_q) begin
      word_q <= word_d;
      wr_addr_q <= wr_addr_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q <= 1'b0;
    end else begin
      wr_en_q <= wr_en_d;
    end
  end

  assign wr_en_o   = wr_en_q;
  assign wr_addr_o = wr_addr_q;
  assign wr_data_o = word_q;

  // Describe every window for the schedule
  // A window's entry follows its beats, and the last beat also marks the three padding positions.
  bhr_win_t [TableDepth-1:0] win_q, win_d;
  logic [TableDepth-1:0] win_parity_q, win_parity_d;
  bhr_win_t beat_win;

  assign beat_win = '{
          empty: 1'b0,
          tag: tag,
          training: training,
          first: first_beat || first_window_q,
          last: s_last_i,
          len: {(BeatWidth + 1)'(beat_q) + 1'b1, 1'b0}
      };

  logic [TableIndexWidth-1:0] pad_index[PAD_POSITIONS];

  for (genvar pad = 0; pad < PAD_POSITIONS; pad++) begin : g_pad_index
    assign pad_index[pad] = wpos_q[TableIndexWidth-1:0] + TableIndexWidth'(pad + 1);
  end

  always_comb begin
    win_d = win_q;
    win_parity_d = win_parity_q;
    if (accept) begin
      win_d[wpos_q[TableIndexWidth-1:0]] = beat_win;
      win_parity_d[wpos_q[TableIndexWidth-1:0]] = parity;
      if (s_last_i) begin
        for (int pad = 0; pad < PAD_POSITIONS; pad++) begin
          win_d[pad_index[pad]] = EmptyWindow;
          win_parity_d[pad_index[pad]] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q <= {TableDepth{EmptyWindow}};
      win_parity_q <= '0;
    end else begin
      win_q <= win_d;
      win_parity_q <= win_parity_d;
    end
  end

  assign win_o = win_q;
  assign win_parity_o = win_parity_q;

  // Snapshot load with the first beat
  assign snap_load_o = accept && first_beat;
  assign snap_parity_o = next_parity_q;

  // Register events
  bhr_in_ev_t ev_q, ev_d;

  always_comb begin
    ev_d = '0;
    if (accept) begin
      ev_d.tag = first_beat ? s_user_i.tag : tag_q;
      ev_d.sector_start = first_beat;
      ev_d.sector_end = s_last_i;
      ev_d.tag_change = !first_beat && s_user_i.tag != tag_q;
      ev_d.training_change = !first_beat && s_user_i.training != training_q;
      ev_d.overlength = !first_beat && beat_count_q == BeatCountWidth'(OverBeat);
      ev_d.clipped = clipped;
      ev_d.erased = erased;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else begin
      ev_q <= ev_d;
    end
  end

  assign ev_o = ev_q;

  // Report the sector end at once, so that the next first beat of its parity sees it
  assign sector_end_o = accept && s_last_i;
  assign end_pos_o = wpos_q;
  assign end_parity_o = parity;

  // Check the handshake and the flow-control rules
  `BHR_ASSERT_KNOWN(ValidKnown_A, s_valid_i)
  `BHR_ASSERT_KNOWN(HoldKnown_A, hold_i)
  `BHR_ASSERT(PayloadStable_A, $past(s_valid_i && !s_ready_o) |-> s_valid_i && $stable(s_data_i)
                               && $stable(s_user_i) && $stable(s_last_i))
  `BHR_ASSERT(SnapLoadWithFirstBeat_A, snap_load_o |-> s_valid_i && s_ready_o && !in_sector_q)
  `BHR_ASSERT(FreeChecksExact_A, free_q == free_from(wpos_q, free_limit_i))
  `BHR_ASSERT(ClaimFreeEntry_A, accept && beat_q == '0 |-> pos_le(wpos_q, free_limit_i))
  `BHR_ASSERT(FirstBeatAfterRetire_A, accept && first_beat |-> !holdoff_i[next_parity_q])
  `BHR_ASSERT(WordWriteBoundary_A,
              wr_en_d |-> s_last_i || word_beat == WordBeatWidth'(WordBeats - 1))

endmodule
