// Ingress record stream

`include "bhr_assert.svh"

module bhr_ingress_stream
  import bhr_pkg::*;
#(
    parameter bit Reverse = 1'b0,
    parameter bit ScanGap = 1'b0,
    parameter int unsigned Advance = 0,
    parameter int unsigned CycleWidth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [CycleWidth-1:0] slot_cycle_i,
    input logic                  job_valid_i,
    input logic                  job_context_i,
    input logic [RING_POS_W-1:0] job_entry_i,
    input logic [ WIN_LEN_W-1:0] job_len_i,
    input logic                  job_seeded_i,
    input logic [    DIST_W-1:0] seed_i,

    output logic                    req_o,
    output logic [STORE_ADDR_W-1:0] req_addr_o,
    input  logic [STORE_WORD_W-1:0] rdata_i,

    output bhr_rec_t              rec_o,
    output logic                  feed_start_o,
    output logic                  scan_done_o,
    output logic     [DIST_W-1:0] scan_gap_o
);

  localparam int unsigned WordsPerWindow = WIN_BITS / REC_PER_WORD;
  localparam int unsigned WordWidth = $clog2(WordsPerWindow);
  localparam int unsigned RecWidth = $clog2(REC_PER_WORD);
  localparam int unsigned StepWidth = $clog2(WIN_BITS);
  localparam int unsigned ContextRecs = 4;
  localparam int unsigned History = ContextRecs + 1;

  // Fetch schedule: one request at step 0, then one every word period from step FirstGap
  localparam int unsigned ReadDelay = 2;
  localparam int unsigned FirstGap = 4;
  localparam int unsigned LastRequest = FirstGap + (WordsPerWindow - 1) * REC_PER_WORD;
  localparam int unsigned FetchLast = LastRequest + ReadDelay;
  localparam int unsigned FeedLead = Reverse ? ReadDelay + 1 : FirstGap + ReadDelay + 1;

  // Pipeline after the feed: history, record register, then Advance alignment stages
  localparam int unsigned RecordStages = 2;
  localparam int unsigned FeedStart = REC_LAT - RecordStages - Advance;
  localparam int unsigned FetchStart = FeedStart - FeedLead;

  localparam logic [DIST_W-1:0] DistSat = DIST_W'(DIST_SAT);

  `BHR_ASSERT_INIT(FetchAfterSlotStart_A, FetchStart >= 2)
  `BHR_ASSERT_INIT(CycleCounterWide_A, FeedStart < (1 << CycleWidth) - 1)
  `BHR_ASSERT_INIT(FetchFitsSlot_A, FetchLast < SLOT_CYCLES)

  typedef struct packed {
    logic pad;
    logic in_sector;
    bhr_store_rec_t rec;
  } entry_t;

  typedef struct packed {
    logic valid;
    logic context_ok;
    logic seeded;
    logic [RING_POS_W-1:0] entry;
    logic [WIN_LEN_W-1:0] len;
  } job_t;

  // Fetch sequencer
  logic fetch_start;
  logic fetch_on_q, fetch_on_d;
  logic [StepWidth-1:0] fetch_step_q, fetch_step_d;
  job_t fetch_job_q, fetch_job_d;

  assign fetch_start = slot_cycle_i == CycleWidth'(FetchStart - 1);

  always_comb begin
    fetch_on_d   = fetch_on_q;
    fetch_step_d = fetch_step_q;
    fetch_job_d  = fetch_job_q;
    if (fetch_start) begin
      fetch_on_d = 1'b1;
      fetch_step_d = '0;
      fetch_job_d = '{
          valid: job_valid_i,
          context_ok: job_valid_i && job_context_i,
          seeded: job_seeded_i,
          entry: job_entry_i,
          len: job_valid_i ? job_len_i : '0
      };
    end else if (fetch_on_q) begin
      fetch_step_d = fetch_step_q + 1'b1;
      if (fetch_step_q == StepWidth'(FetchLast)) begin
        fetch_on_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_on_q   <= 1'b0;
      fetch_step_q <= '0;
      fetch_job_q  <= '0;
    end else begin
      fetch_on_q   <= fetch_on_d;
      fetch_step_q <= fetch_step_d;
      fetch_job_q  <= fetch_job_d;
    end
  end

  // Decode the request of this step
  // Request 0 is the first word, request i > 0 sits at step FirstGap + 8 (i - 1).
  logic request_step;
  logic [WordWidth:0] request_index;
  logic request_context;
  logic [WordWidth-1:0] request_word;
  logic [RING_POS_W-1:0] request_entry;
  logic request_needed;

  always_comb begin
    request_step  = 1'b0;
    request_index = '0;
    if (fetch_on_q) begin
      if (fetch_step_q == '0) begin
        request_step = 1'b1;
      end else if (fetch_step_q[RecWidth-1:0] == RecWidth'(FirstGap)) begin
        request_step  = 1'b1;
        request_index = (WordWidth + 1)'(fetch_step_q[StepWidth-1:RecWidth]) + 1'b1;
      end
    end

    if (Reverse) begin
      request_context = request_index == (WordWidth + 1)'(WordsPerWindow);
      request_word = WordWidth'(WordsPerWindow - 1) - request_index[WordWidth-1:0];
    end else begin
      request_context = request_index == '0;
      request_word = request_index[WordWidth-1:0] - 1'b1;
    end

    // The context is the last word of the window before
    if (request_context) begin
      request_entry  = fetch_job_q.entry - 1'b1;
      request_word   = WordWidth'(WordsPerWindow - 1);
      request_needed = fetch_job_q.context_ok;
    end else begin
      request_entry  = fetch_job_q.entry;
      request_needed = {1'b0, request_word, RecWidth'(0)} < fetch_job_q.len;
    end
  end

  assign req_o = request_step && request_needed;
  assign req_addr_o = {request_entry, request_word};

  // Track reads in flight
  logic [ReadDelay-1:0] pending_q, pending_d;
  logic [ReadDelay-1:0] pending_context_q, pending_context_d;

  assign pending_d = {pending_q[ReadDelay-2:0], req_o};
  assign pending_context_d = {pending_context_q[ReadDelay-2:0], request_context && !Reverse};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q         <= '0;
      pending_context_q <= '0;
    end else begin
      pending_q         <= pending_d;
      pending_context_q <= pending_context_d;
    end
  end

  // Capture returning words
  bhr_store_rec_t [REC_PER_WORD-1:0] word_q;
  bhr_store_rec_t [ContextRecs-1:0] context_q;
  bhr_store_rec_t [REC_PER_WORD-1:0] rdata;
  logic load_word;
  logic load_context;

  assign rdata = rdata_i;
  assign load_word = pending_q[ReadDelay-1] && !pending_context_q[ReadDelay-1];
  assign load_context = pending_q[ReadDelay-1] && pending_context_q[ReadDelay-1];

  always_ff @(posedge clk_i) begin
    if (load_word) begin
      word_q <= rdata;
    end
  end

  if (Reverse) begin : g_no_context_reg
    // The reverse scan needs its context last, so it arrives through the word register.
    assign context_q = '0;
    logic unused_load_context;
    assign unused_load_context = load_context;
  end else begin : g_context_reg
    always_ff @(posedge clk_i) begin
      if (load_context) begin
        context_q <= rdata[REC_PER_WORD-1-:ContextRecs];
      end
    end
  end

  // Feed sequencer
  logic feed_start;
  logic feed_on_q, feed_on_d;
  logic [StepWidth-1:0] feed_step_q, feed_step_d;
  logic [WIN_LEN_W-1:0] feed_len_q;
  logic feed_context_q;

  assign feed_start   = fetch_on_q && fetch_step_q == StepWidth'(FeedLead - 1);
  assign feed_start_o = feed_on_q && feed_step_q == '0;

  always_comb begin
    feed_on_d   = feed_on_q;
    feed_step_d = feed_step_q;
    if (feed_start) begin
      feed_on_d   = 1'b1;
      feed_step_d = '0;
    end else if (feed_on_q) begin
      feed_step_d = feed_step_q + 1'b1;
      if (feed_step_q == StepWidth'(WIN_BITS - 1)) begin
        feed_on_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_on_q      <= 1'b0;
      feed_step_q    <= '0;
      feed_len_q     <= '0;
      feed_context_q <= 1'b0;
    end else begin
      feed_on_q   <= feed_on_d;
      feed_step_q <= feed_step_d;
      if (feed_start) begin
        feed_len_q     <= fetch_job_q.len;
        feed_context_q <= fetch_job_q.context_ok;
      end
    end
  end

  // Build history entries
  function automatic entry_t data_entry(bhr_store_rec_t rec, logic [StepWidth-1:0] bit_index,
                                        logic [WIN_LEN_W-1:0] len);
    entry_t entry;
    entry.pad = {1'b0, bit_index} >= len;
    entry.in_sector = 1'b1;
    entry.rec = entry.pad ? '0 : rec;
    return entry;
  endfunction

  function automatic entry_t context_entry(bhr_store_rec_t rec, logic context_ok);
    entry_t entry;
    entry.pad = 1'b0;
    entry.in_sector = context_ok;
    entry.rec = context_ok ? rec : '0;
    return entry;
  endfunction

  // Shift one bit into the history
  // history[i] holds bit k - i of the record being formed, in both directions.
  entry_t [History-1:0] history_q, history_d;
  logic [StepWidth-1:0] low_bit;
  logic low_context;

  always_comb begin
    history_d = history_q;
    low_bit = '0;
    low_context = 1'b0;
    if (!Reverse) begin
      if (feed_step_q == '0) begin
        history_d[0] = data_entry(word_q[0], '0, feed_len_q);
        for (int i = 1; i < History; i++) begin
          history_d[i] = context_entry(context_q[ContextRecs-i], feed_context_q);
        end
      end else begin
        history_d[0] = data_entry(word_q[feed_step_q[RecWidth-1:0]], feed_step_q, feed_len_q);
        for (int i = 1; i < History; i++) begin
          history_d[i] = history_q[i-1];
        end
      end
    end else begin
      if (feed_step_q == '0) begin
        for (int i = 0; i < History; i++) begin
          history_d[i] =
              data_entry(word_q[REC_PER_WORD-1-i], StepWidth'(WIN_BITS - 1 - i), feed_len_q);
        end
      end else begin
        for (int i = 0; i < History - 1; i++) begin
          history_d[i] = history_q[i+1];
        end
        // The newest entry is bit 59 - step, or the context once that goes negative
        low_bit = StepWidth'(WIN_BITS - History) - feed_step_q;
        low_context = feed_step_q > StepWidth'(WIN_BITS - History);
        if (low_context) begin
          history_d[History-1] = context_entry(word_q[low_bit[RecWidth-1:0]], feed_context_q);
        end else begin
          history_d[History-1] = data_entry(word_q[low_bit[RecWidth-1:0]], low_bit, feed_len_q);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (feed_on_q) begin
      history_q <= history_d;
    end
  end

  // Form the record
  logic record_on_q;
  logic record_last_q;
  logic flat;
  bhr_rec_t record;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_on_q   <= 1'b0;
      record_last_q <= 1'b0;
    end else begin
      record_on_q   <= feed_on_q;
      record_last_q <= feed_on_q && feed_step_q == StepWidth'(WIN_BITS - 1);
    end
  end

  always_comb begin
    flat = history_q[0].pad;
    for (int i = 0; i < History; i++) begin
      flat |= history_q[i].rec.erase;
    end
  end

  logic [DIST_W-1:0] gap;

  always_comb begin
    record.y0 = history_q[0].rec.y;
    record.y1 = history_q[1].rec.y;
    record.y2 = history_q[2].rec.y;
    record.ctx1 = history_q[1].in_sector;
    record.ctx2 = history_q[2].in_sector;
    record.flat = flat;
    record.apri = history_q[0].rec.apri;
    record.erase = history_q[0].rec.erase;
    record.known = history_q[0].rec.known;
    record.gap = gap;
  end

  // Scan for the next erased bit ahead
  if (ScanGap) begin : g_gap
    logic [DIST_W-1:0] gap_q, gap_d;
    logic [DIST_W-1:0] gap_next;

    assign gap_next = history_q[0].rec.erase ? DIST_W'(1) :
                      (gap_q >= DistSat) ? DistSat : gap_q + 1'b1;

    // A new scan takes over from the last step of the previous one
    always_comb begin
      gap_d = gap_q;
      if (feed_on_q && feed_step_q == '0) begin
        gap_d = fetch_job_q.seeded ? seed_i : DistSat;
      end else if (record_on_q) begin
        gap_d = gap_next;
      end
    end

    always_ff @(posedge clk_i) begin
      gap_q <= gap_d;
    end

    assign gap = gap_q;
    assign scan_done_o = record_last_q;
    assign scan_gap_o = gap_next;
  end else begin : g_no_gap
    assign gap = '0;
    assign scan_done_o = 1'b0;
    assign scan_gap_o = '0;
    logic unused_scan;
    assign unused_scan = ^{seed_i, fetch_job_q.seeded, record_last_q, record_on_q};
  end

  // Register and align the record
  bhr_rec_t [Advance:0] record_q;

  always_ff @(posedge clk_i) begin
    record_q[0] <= record;
    for (int i = 1; i <= Advance; i++) begin
      record_q[i] <= record_q[i-1];
    end
  end

  assign rec_o = record_q[Advance];

  // Check sequencing
  `BHR_ASSERT(FetchNoOverlap_A,
              fetch_start |-> !fetch_on_q || fetch_step_q == StepWidth'(FetchLast))
  `BHR_ASSERT(FeedNoOverlap_A, feed_start |-> !feed_on_q || feed_step_q == StepWidth'(WIN_BITS - 1))
  `BHR_ASSERT(RequestInFetch_A, req_o |-> fetch_on_q && fetch_job_q.valid)
  `BHR_ASSERT(LoadInFetch_A, pending_q[ReadDelay-1] |-> fetch_on_q)
  `BHR_ASSERT_KNOWN(RequestKnown_A, req_o)
  `BHR_ASSERT_KNOWN(FeedKnown_A, feed_on_q)

endmodule
