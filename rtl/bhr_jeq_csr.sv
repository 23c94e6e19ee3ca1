// Equalizer registers

`include "bhr_assert.svh"

module bhr_jeq_csr
  import bhr_jeq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,  // verilator lint_off SYNCASYNCNET // disable iff of the assertions samples the reset

    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    input logic take_i,
    input logic lost_i,

    output jeq_cfg_t live_o,

    input logic        report_valid_i,
    input jeq_report_t report_i,

    output logic                               tap_write_o,
    output logic      [$clog2(TAPS_TOTAL)-1:0] tap_index_o,
    output jeq_tap_t                           tap_value_o,
    input  logic                               tap_wait_i,
    input  jeq_taps_t                          taps_i
);

  localparam int unsigned WordLsb = 2;
  localparam int unsigned WordWidth = APB_ADDR_W - WordLsb;
  localparam int unsigned StrobeWidth = APB_DATA_W / 8;
  localparam int unsigned TapIndexWidth = $clog2(TAPS_TOTAL);
  localparam int unsigned Counters = 6;

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [APB_DATA_W-1:0] data_t;

  // Word addresses
  localparam word_t WordId = word_t'('h000 >> WordLsb);
  localparam word_t WordCtrl = word_t'('h004 >> WordLsb);
  localparam word_t WordRatio = word_t'('h00C >> WordLsb);
  localparam word_t WordDataLen = word_t'('h028 >> WordLsb);
  localparam word_t WordStatus = word_t'('h02C >> WordLsb);
  localparam word_t WordCmd = word_t'('h030 >> WordLsb);
  localparam word_t WordSectorCount = word_t'('h040 >> WordLsb);
  localparam word_t WordLastTag = word_t'('h060 >> WordLsb);
  localparam word_t WordSyncPos = word_t'('h064 >> WordLsb);
  localparam word_t WordSse = word_t'('h068 >> WordLsb);
  localparam word_t WordFinalFreq = word_t'('h06C >> WordLsb);
  localparam word_t WordFinalPhase = word_t'('h070 >> WordLsb);
  localparam word_t WordTap = word_t'('h100 >> WordLsb);

  // Read-write registers from CTRL to DATA_LEN, in address order
  localparam int unsigned RwWords = int'(WordDataLen) - int'(WordCtrl) + 1;
  localparam data_t RwMask[RwWords] = '{
      32'h0000_0001,  // CTRL
      32'h00FF_FFFF,  // TARGET
      32'h007F_FFFF,  // RATIO
      32'h003F_3F3F,  // SKEW
      32'h1F1F_1F1F,  // LOOP_GAIN
      32'h0000_00FF,  // LOOP_LEN
      32'h0000_0F1F,  // LMS
      32'hFFFF_FFFF,  // SYNC_PATTERN
      32'h03FF_033F,  // SYNC_CTRL
      32'h0000_FFFF  // DATA_LEN
  };
  localparam data_t RwReset[RwWords] = '{
      32'h0000_0000,
      32'h0010_2010,
      32'h0011_26E9,
      32'h0000_0000,
      32'h0605_0404,
      32'h0000_0040,
      32'h0000_0408,
      32'h0000_0000,
      32'h0040_0010,
      32'h0000_A000
  };
  localparam int unsigned RwCtrl = 0;
  localparam int unsigned RwTarget = 1;
  localparam int unsigned RwRatio = 2;
  localparam int unsigned RwSkew = 3;
  localparam int unsigned RwLoopGain = 4;
  localparam int unsigned RwLoopLen = 5;
  localparam int unsigned RwLms = 6;
  localparam int unsigned RwSyncPattern = 7;
  localparam int unsigned RwSyncCtrl = 8;
  localparam int unsigned RwDataLen = 9;

  localparam data_t IdValue = 32'h4A45_0100;

  // Counters in address order from SECTOR_COUNT
  localparam int unsigned CountSector = 0;
  localparam int unsigned CountSyncMiss = 1;
  localparam int unsigned CountTruncated = 2;
  localparam int unsigned CountOverflow = 3;
  localparam int unsigned CountLost = 4;
  localparam int unsigned CountClamp = 5;

  // Sticky flags of STATUS
  typedef struct packed {
    logic overflow;
    logic truncated;
    logic sync_miss;
    logic lost;
    logic clamp;
  } status_t;

  typedef enum logic [2:0] {
    KIND_NONE,
    KIND_ID,
    KIND_RW,
    KIND_STATUS,
    KIND_CMD,
    KIND_COUNT,
    KIND_READOUT,
    KIND_TAP
  } kind_e;

  // Capture the setup phase
  // APB holds the address, write flag, data and strobes from the setup phase to completion, so
  // the access phase works from these copies. They have no reset and load during reset too, so
  // that an access whose setup phase fell in reset still decodes its own word.
  logic [APB_ADDR_W-1:0] addr_q;
  logic write_q;
  data_t wdata_q;
  logic [StrobeWidth-1:0] strb_q;

  always_ff @(posedge clk_i) begin
    addr_q  <= paddr_i;
    write_q <= pwrite_i;
    wdata_q <= pwdata_i;
    strb_q  <= pstrb_i;
  end

  // Ignore APB protection and the byte address
  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, addr_q[WordLsb-1:0]};

  // Decode the word
  word_t word;
  kind_e kind;
  logic [TapIndexWidth-1:0] tap_index;
  logic [$clog2(RwWords)-1:0] rw_index;
  logic [$clog2(Counters)-1:0] count_index;

  assign word = addr_q[APB_ADDR_W-1:WordLsb];
  assign rw_index = $bits(rw_index)'(word - WordCtrl);
  assign count_index = $bits(count_index)'(word - WordSectorCount);
  assign tap_index = TapIndexWidth'(word - WordTap);

  always_comb begin
    kind = KIND_NONE;
    if (word == WordId) begin
      kind = KIND_ID;
    end else if (word >= WordCtrl && word <= WordDataLen) begin
      kind = KIND_RW;
    end else if (word == WordStatus) begin
      kind = KIND_STATUS;
    end else if (word == WordCmd) begin
      kind = KIND_CMD;
    end else if (word >= WordSectorCount && word < WordSectorCount + word_t'(Counters)) begin
      kind = KIND_COUNT;
    end else if (word >= WordLastTag && word <= WordFinalPhase) begin
      kind = KIND_READOUT;
    end else if (word >= WordTap && word < WordTap + word_t'(TAPS_TOTAL)) begin
      kind = KIND_TAP;
    end
  end

  // Complete the access
  // The access phase is gated by the synchronized reset itself, so that an access whose setup
  // phase fell in reset completes in the first cycle out of it. A TAP write waits while the LMS
  // holds four captured tap sets.
  logic  access;
  logic  complete;
  logic  read_only;
  logic  refused;
  logic  writes;
  data_t strobe_mask;
  data_t read_word;

  assign access = psel_i && penable_i && rst_ni;
  assign complete = access && !(write_q && kind == KIND_TAP && tap_wait_i);
  assign read_only = kind == KIND_ID || kind == KIND_COUNT || kind == KIND_READOUT;
  assign refused = kind == KIND_NONE || (write_q && read_only);
  assign writes = complete && write_q && !refused;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < StrobeWidth; byte_index++) begin
      strobe_mask[8*byte_index+:8] = {8{strb_q[byte_index]}};
    end
  end

  // Write the read-write registers
  // The live configuration is taken from the next values, so that a first beat in the cycle of
  // a write captures the written value.
  data_t rw_q[RwWords];
  data_t rw_d[RwWords];

  always_comb begin
    for (int unsigned index = 0; index < RwWords; index++) begin
      rw_d[index] = rw_q[index];
      if (writes && kind == KIND_RW && rw_index == $bits(rw_index)'(index)) begin
        rw_d[index] = ((rw_q[index] & ~strobe_mask) | (wdata_q & strobe_mask)) & RwMask[index];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < RwWords; index++) begin
        rw_q[index] <= RwReset[index];
      end
    end else begin
      for (int unsigned index = 0; index < RwWords; index++) begin
        rw_q[index] <= rw_d[index];
      end
    end
  end

  // Track RATIO writes between first beats
  logic ratio_write;
  logic ratio_written_q;

  assign ratio_write = writes && word == WordRatio;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_written_q <= 1'b0;
    end else begin
      ratio_written_q <= (ratio_written_q || ratio_write) && !take_i;
    end
  end

  // Drive the live configuration
  always_comb begin
    live_o = '0;
    live_o.ratio_written = ratio_written_q || ratio_write;
    live_o.freeze = rw_d[RwCtrl][0];
    live_o.g0 = rw_d[RwTarget][7:0];
    live_o.g1 = rw_d[RwTarget][15:8];
    live_o.g2 = rw_d[RwTarget][23:16];
    live_o.ratio = rw_d[RwRatio][FREQ_W-1:0];
    live_o.r1_delay = rw_d[RwSkew][SKEW_W-1:0];
    live_o.r2_delay = rw_d[RwSkew][8+:SKEW_W];
    live_o.r2_frac = rw_d[RwSkew][16+:PHASE_W];
    live_o.kp_acq = rw_d[RwLoopGain][SHIFT_W-1:0];
    live_o.ki_acq = rw_d[RwLoopGain][8+:SHIFT_W];
    live_o.kp_trk = rw_d[RwLoopGain][16+:SHIFT_W];
    live_o.ki_trk = rw_d[RwLoopGain][24+:SHIFT_W];
    live_o.acq_groups = rw_d[RwLoopLen][7:0];
    live_o.mu = rw_d[RwLms][MU_W-1:0];
    live_o.main_tap = rw_d[RwLms][8+:FIR_TAP_IDX_W];
    live_o.sync_pattern = rw_d[RwSyncPattern];
    live_o.sync_len = rw_d[RwSyncCtrl][SYNC_LEN_W-1:0];
    live_o.sync_tol = rw_d[RwSyncCtrl][8+:SYNC_TOL_W];
    live_o.sync_window = rw_d[RwSyncCtrl][16+:SYNC_WINDOW_W];
    live_o.data_len = rw_d[RwDataLen][DATA_LEN_W-1:0];
  end

  // Hold the sticky flags
  // A set in the cycle of its clear wins, so that no event is lost.
  status_t status_q;
  status_t status_set;
  status_t status_clear;

  always_comb begin
    status_set = '0;
    status_set.lost = lost_i;
    if (report_valid_i) begin
      status_set.clamp = report_i.end_state.clamp;
      status_set.sync_miss = report_i.flags.sync_miss;
      status_set.truncated = report_i.flags.truncated;
      status_set.overflow = report_i.flags.overflow;
    end
    status_clear = '0;
    if (writes && kind == KIND_STATUS) begin
      status_clear = status_t'(wdata_q[$bits(status_t)-1:0] & strobe_mask[$bits(status_t)-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~status_clear) | status_set;
    end
  end

  // Count events
  logic clear_counts;
  logic [Counters-1:0] count_step;
  data_t counts[Counters];

  assign clear_counts = writes && kind == KIND_CMD && wdata_q[0] && strb_q[0];

  always_comb begin
    count_step = '0;
    count_step[CountSector] = take_i || lost_i;
    count_step[CountLost] = lost_i;
    if (report_valid_i) begin
      count_step[CountSyncMiss] = report_i.flags.sync_miss;
      count_step[CountTruncated] = report_i.flags.truncated;
      count_step[CountOverflow] = report_i.flags.overflow;
      count_step[CountClamp] = report_i.end_state.clamp;
    end
  end

  for (genvar counter = 0; counter < Counters; counter++) begin : g_counter
    bhr_jeq_csr_counter #(
        .WIDTH(APB_DATA_W)
    ) u_counter (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .step_i (count_step[counter]),
        .clear_i(clear_counts),
        .count_o(counts[counter])
    );
  end

  // Record the report of the last sector
  logic reported_q;
  logic [TAG_W-1:0] last_tag_q;
  logic found_q;
  logic [SYMBOL_W-1:0] sync_pos_q;
  logic [SSE_W-1:0] sse_q;
  logic [FREQ_W-1:0] final_freq_q;
  logic [POS_FRAC-1:0] final_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_q <= 1'b0;
      last_tag_q <= '0;
      found_q <= 1'b0;
      sync_pos_q <= '0;
      sse_q <= '0;
      final_freq_q <= '0;
      final_phase_q <= '0;
    end else if (report_valid_i) begin
      reported_q <= 1'b1;
      last_tag_q <= report_i.tag;
      found_q <= report_i.found;
      sync_pos_q <= report_i.sync_pos;
      sse_q <= report_i.sse;
      final_freq_q <= report_i.end_state.freq;
      final_phase_q <= report_i.end_state.phase;
    end
  end

  // Forward TAP writes
  // Bytes that the strobes leave out keep the value a read would return.
  data_t tap_read;

  always_comb begin
    tap_read = '0;
    for (int unsigned index = 0; index < TAPS_TOTAL; index++) begin
      if (kind == KIND_TAP && tap_index == TapIndexWidth'(index)) begin
        tap_read = data_t'(unsigned'(taps_i[index]));
      end
    end
  end

  assign tap_write_o = writes && kind == KIND_TAP;
  assign tap_index_o = tap_index;
  assign tap_value_o = TAP_W'((tap_read & ~strobe_mask) | (wdata_q & strobe_mask));

  // Read the word
  always_comb begin
    read_word = '0;
    unique case (kind)
      KIND_ID: read_word = IdValue;
      KIND_RW: begin
        for (int unsigned index = 0; index < RwWords; index++) begin
          if (rw_index == $bits(rw_index)'(index)) read_word = rw_q[index];
        end
      end
      KIND_STATUS: read_word = data_t'(status_q);
      KIND_COUNT: begin
        for (int unsigned index = 0; index < Counters; index++) begin
          if (count_index == $bits(count_index)'(index)) read_word = counts[index];
        end
      end
      KIND_READOUT: begin
        unique case (word)
          WordLastTag: read_word = data_t'({reported_q, 4'b0, last_tag_q});
          WordSyncPos: read_word = {found_q, 13'b0, sync_pos_q};
          WordSse: read_word = sse_q;
          WordFinalFreq: read_word = data_t'(final_freq_q);
          WordFinalPhase: read_word = data_t'(final_phase_q);
          default: ;
        endcase
      end
      KIND_TAP: read_word = tap_read;
      default: ;
    endcase
  end

  // Drive the completion
  always_comb begin
    pready_o  = complete;
    pslverr_o = complete && refused;
    prdata_o  = (complete && !write_q && !refused) ? read_word : '0;
  end

  // Check the map
  `BHR_ASSERT_INIT(RwWordsInOrder_A, RwWords == 10 && WordTap == word_t'(64))
  `BHR_ASSERT_INIT(TagBitsFit_A, TAG_W == 4 && SYMBOL_W == 18)
  `BHR_ASSERT_INIT(ReadoutWords_A, WordFinalPhase - WordLastTag == 4)

  // Check the APB protocol
  `BHR_ASSERT_KNOWN(SelectKnown_A, psel_i)
  `BHR_ASSERT(ControlKnown_A, psel_i |-> !$isunknown({paddr_i, pwrite_i, penable_i}))
  `BHR_ASSERT(WriteDataKnown_A, psel_i && pwrite_i |-> !$isunknown({pwdata_i, pstrb_i}))
  `BHR_ASSERT(EnableSelected_A, penable_i |-> psel_i)
  `BHR_ASSERT(EnableAfterSetup_A, $rose(penable_i) |-> $past(psel_i && !penable_i))
  `BHR_ASSERT(SetupThenAccess_A, psel_i && !penable_i |=> psel_i && penable_i && $stable(paddr_i)
                                 && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i))
  `BHR_ASSERT(WaitHolds_A, psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable
                           (paddr_i) && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i))
  `BHR_ASSERT(EnableDropsAfterReady_A, penable_i && pready_o |=> !penable_i)

  // Check completion
  `BHR_ASSERT(OnlyTapWritesWait_A, access && !pready_o |-> write_q && kind == KIND_TAP)
  `BHR_ASSERT(SetupCopyHeld_A, access |-> addr_q == paddr_i && write_q == pwrite_i)
  `BHR_ASSERT(WriteCopyHeld_A, access && pwrite_i |-> wdata_q == pwdata_i && strb_q == pstrb_i)
  `BHR_ASSERT(ErrorOnlyOnCompletion_A, pslverr_o |-> pready_o)
  `BHR_ASSERT(TapWriteNotWaiting_A, tap_write_o |-> !tap_wait_i)
  `BHR_ASSERT(TapIndexInRange_A, tap_write_o |-> int'(tap_index_o) < TAPS_TOTAL)
  `BHR_ASSERT_KNOWN(TakeKnown_A, take_i)
  `BHR_ASSERT_KNOWN(LostKnown_A, lost_i)
  `BHR_ASSERT(OneFirstBeat_A, !(take_i && lost_i))
  `BHR_ASSERT_KNOWN(ReportKnown_A, report_valid_i)

  // Cover the meetings of requests
  `BHR_COVER(TapWriteWaits_C, access && write_q && kind == KIND_TAP && tap_wait_i)
  `BHR_COVER(WriteWithFirstBeat_C, writes && kind == KIND_RW && take_i)
  `BHR_COVER(RatioWriteWithFirstBeat_C, ratio_write && take_i)
  `BHR_COVER(ClearWithEvent_C, clear_counts && |count_step)
  `BHR_COVER(StatusClearWithSet_C, |(status_clear & status_set))
  `BHR_COVER(ReadoutReadWithReport_C,
             complete && !write_q && kind == KIND_READOUT && report_valid_i)

endmodule
