// Window reorder and LLR output

`include "bhr_assert.svh"

module bhr_merge
  import bhr_pkg::*;
#(
    // Cycles between two descriptors of a lane, shorter only in the proof harness
    parameter int unsigned DescSpacing = WIN_BITS
) (
    input logic clk_i,
    input logic rst_ni,  // verilator lint_off SYNCASYNCNET // disable iff of the assertions samples the reset

    input logic                     win_valid_i[2],
    input bhr_win_t                 win_i      [2],
    input logic                     llr_valid_i[2],
    input logic     [WIN_IDX_W-1:0] llr_idx_i  [2],
    input bhr_llr_t                 llr_i      [2],

    output logic [1:0] buf_release_o,

    output logic                 m_valid_o,
    input  logic                 m_ready_i,
    output logic [M_TDATA_W-1:0] m_data_o,
    output logic [M_TUSER_W-1:0] m_user_o,
    output logic                 m_last_o,

    output logic      cand_valid_o,
    output bhr_cand_t cand_o
);

  localparam int unsigned NumLanes = 2;
  localparam int unsigned BeatWidth = WIN_IDX_W - 1;
  localparam int unsigned BufferWidth = (MERGE_BUFS > 1) ? $clog2(MERGE_BUFS) : 1;
  // While the merge waits for the descriptor of slot s, the other lane can hand at most three,
  // because slots s and s+2 hold the ring entries of positions s+3 to s+6.
  localparam int unsigned DescDepth = 4;
  localparam int unsigned OrderDepth = NumLanes * MERGE_BUFS;
  localparam int unsigned OrderWidth = 1 + BufferWidth;

  // Window held in a buffer
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic training;
    logic first;
    logic last;
    logic [BeatWidth-1:0] last_beat;
  } meta_t;

  // Drain order entry
  typedef struct packed {
    logic lane;
    logic [BufferWidth-1:0] buffer;
  } order_t;

  // Step a buffer pointer round robin
  function automatic logic [BufferWidth-1:0] next_buffer(logic [BufferWidth-1:0] buffer);
    return (buffer == BufferWidth'(MERGE_BUFS - 1)) ? '0 : buffer + 1'b1;
  endfunction

  // Window buffers, read at the head window's beat
  bhr_llr_t even_out[NumLanes];
  bhr_llr_t odd_out[NumLanes];
  meta_t meta_q[NumLanes][MERGE_BUFS];

  // Buffer state
  logic [NumLanes-1:0][MERGE_BUFS-1:0] alloc_q;
  logic [NumLanes-1:0][MERGE_BUFS-1:0] alloc_d;
  logic [NumLanes-1:0][MERGE_BUFS-1:0] complete_q;
  logic [NumLanes-1:0][MERGE_BUFS-1:0] complete_d;
  logic [BufferWidth-1:0] alloc_ptr_q[NumLanes];
  logic [BufferWidth-1:0] alloc_ptr_d[NumLanes];
  logic [BufferWidth-1:0] write_ptr_q[NumLanes];
  logic [BufferWidth-1:0] write_ptr_d[NumLanes];
  logic [BufferWidth-1:0] order_ptr_q[NumLanes];
  logic [BufferWidth-1:0] order_ptr_d[NumLanes];

  // Lane writes
  logic win_full[NumLanes];
  logic store[NumLanes];
  logic store_last[NumLanes];

  // Descriptor order
  logic desc_valid[NumLanes];
  logic desc_empty[NumLanes];
  logic desc_pop[NumLanes];
  logic desc_full[NumLanes];
  logic turn_q;
  logic turn_d;
  logic order_push;
  order_t order_in;
  logic order_valid;
  order_t head;
  logic order_full;

  // Drain
  meta_t head_meta;
  logic head_complete;
  logic head_bypass;
  logic issue;
  logic issue_last;
  logic [BeatWidth-1:0] beat_q;
  logic [BeatWidth-1:0] beat_d;
  bhr_cand_t beat;
  logic [NumLanes-1:0] release_q;
  logic [NumLanes-1:0] release_d;

  // Output skid buffer
  logic main_valid_q;
  logic main_valid_d;
  bhr_cand_t main_q;
  bhr_cand_t main_d;
  logic skid_valid_q;
  logic skid_valid_d;
  bhr_cand_t skid_q;
  logic main_load;
  logic skid_load;
  bhr_out_data_t out_data;

  // Decode lane writes
  // Bits at or past the window length are padding and are not stored.
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_write
    assign win_full[lane] = win_valid_i[lane] && !win_i[lane].empty;
    assign store[lane] = llr_valid_i[lane] &&
        (llr_idx_i[lane][WIN_IDX_W-1:1] <= meta_q[lane][write_ptr_q[lane]].last_beat);
    assign store_last[lane] = llr_valid_i[lane] && (llr_idx_i[lane] == '0);
  end

  // Hold the even and odd bits of each beat, one array pair per lane
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_buffer
    bhr_llr_t even_q[MERGE_BUFS][WIN_BEATS];
    bhr_llr_t odd_q [MERGE_BUFS][WIN_BEATS];

    always_ff @(posedge clk_i) begin
      if (store[lane]) begin
        if (llr_idx_i[lane][0]) begin
          odd_q[write_ptr_q[lane]][llr_idx_i[lane][WIN_IDX_W-1:1]] <= llr_i[lane];
        end else begin
          even_q[write_ptr_q[lane]][llr_idx_i[lane][WIN_IDX_W-1:1]] <= llr_i[lane];
        end
      end
    end

    assign even_out[lane] = even_q[head.buffer][beat_q];
    assign odd_out[lane]  = odd_q[head.buffer][beat_q];
  end

  // Record window on allocation
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (win_full[lane]) begin
        meta_q[lane][alloc_ptr_q[lane]] <= '{
            tag: win_i[lane].tag,
            training: win_i[lane].training,
            first: win_i[lane].first,
            last: win_i[lane].last,
            last_beat: BeatWidth'(win_i[lane].len[WIN_LEN_W-1:1] - 1'b1)
        };
      end
    end
  end

  // Queue descriptors per lane
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_desc
    bhr_merge_fifo #(
        .WIDTH(1),
        .DEPTH(DescDepth)
    ) u_desc_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .push_i (win_valid_i[lane]),
        .data_i (win_i[lane].empty),
        .pop_i  (desc_pop[lane]),
        .valid_o(desc_valid[lane]),
        .data_o (desc_empty[lane]),
        .full_o (desc_full[lane])
    );
  end

  // Take descriptors in position order
  // Every non-empty descriptor already holds a buffer, so the order queue never fills here.
  always_comb begin
    turn_d = turn_q;
    order_ptr_d = order_ptr_q;
    desc_pop = '{default: 1'b0};
    order_push = 1'b0;
    order_in = '{lane: turn_q, buffer: order_ptr_q[turn_q]};
    if (desc_valid[turn_q]) begin
      desc_pop[turn_q] = 1'b1;
      turn_d = !turn_q;
      if (!desc_empty[turn_q]) begin
        order_push = 1'b1;
        order_ptr_d[turn_q] = next_buffer(order_ptr_q[turn_q]);
      end
    end
  end

  bhr_merge_fifo #(
      .WIDTH(OrderWidth),
      .DEPTH(OrderDepth)
  ) u_order_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (order_push),
      .data_i (order_in),
      .pop_i  (issue_last),
      .valid_o(order_valid),
      .data_o (head),
      .full_o (order_full)
  );

  // Pick the head window
  // The head may drain in the cycle its bit 0 arrives, with bit 0 taken from the lane port,
  // to take one cycle out of the buffer credit loop.
  assign head_meta = meta_q[head.lane][head.buffer];
  assign head_complete = complete_q[head.lane][head.buffer];
  assign head_bypass = store_last[head.lane] && (write_ptr_q[head.lane] == head.buffer);
  assign issue = order_valid && (head_complete || head_bypass) && !skid_valid_q;
  assign issue_last = issue && (beat_q == head_meta.last_beat);

  // Form the beat
  always_comb begin
    beat.tag = head_meta.tag;
    beat.training = head_meta.training;
    beat.first = head_meta.first && (beat_q == '0);
    beat.last = head_meta.last && (beat_q == head_meta.last_beat);
    beat.bit1 = odd_out[head.lane];
    beat.bit0 = head_complete ? even_out[head.lane] : llr_i[head.lane];
  end

  // Step beat and free buffers
  always_comb begin
    beat_d = beat_q;
    if (issue_last) begin
      beat_d = '0;
    end else if (issue) begin
      beat_d = beat_q + 1'b1;
    end
  end

  always_comb begin
    alloc_d = alloc_q;
    complete_d = complete_q;
    alloc_ptr_d = alloc_ptr_q;
    write_ptr_d = write_ptr_q;
    release_d = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (win_full[lane]) begin
        alloc_d[lane][alloc_ptr_q[lane]] = 1'b1;
        alloc_ptr_d[lane] = next_buffer(alloc_ptr_q[lane]);
      end
      if (store_last[lane]) begin
        complete_d[lane][write_ptr_q[lane]] = 1'b1;
        write_ptr_d[lane] = next_buffer(write_ptr_q[lane]);
      end
    end
    if (issue_last) begin
      alloc_d[head.lane][head.buffer] = 1'b0;
      complete_d[head.lane][head.buffer] = 1'b0;
      release_d[head.lane] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= '0;
      complete_q <= '0;
      alloc_ptr_q <= '{default: '0};
      write_ptr_q <= '{default: '0};
      order_ptr_q <= '{default: '0};
      turn_q <= 1'b0;
      beat_q <= '0;
      release_q <= '0;
    end else begin
      alloc_q <= alloc_d;
      complete_q <= complete_d;
      alloc_ptr_q <= alloc_ptr_d;
      write_ptr_q <= write_ptr_d;
      order_ptr_q <= order_ptr_d;
      turn_q <= turn_d;
      beat_q <= beat_d;
      release_q <= release_d;
    end
  end

  assign buf_release_o = release_q;

  // Skid buffer
  // The merge sees only skid_valid_q, so the output ready never reaches the buffers.
  assign main_load = !main_valid_q || m_ready_i;
  assign skid_load = issue && !main_load;

  always_comb begin
    main_valid_d = main_valid_q;
    main_d = main_q;
    skid_valid_d = skid_valid_q;
    if (main_load) begin
      main_valid_d = skid_valid_q || issue;
      skid_valid_d = 1'b0;
      if (skid_valid_q) begin
        main_d = skid_q;
      end else if (issue) begin
        main_d = beat;
      end
    end else if (skid_load) begin
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      main_q <= '0;
      skid_valid_q <= 1'b0;
    end else begin
      main_valid_q <= main_valid_d;
      main_q <= main_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_load) begin
      skid_q <= beat;
    end
  end

  // Drive the stream and candidates
  always_comb begin
    out_data = '0;
    out_data.llr0 = main_q.bit0.ext;
    out_data.llr1 = main_q.bit1.ext;
  end

  assign m_valid_o = main_valid_q;
  assign m_data_o = out_data;
  assign m_user_o = main_q.tag;
  assign m_last_o = main_q.last;
  assign cand_valid_o = main_valid_q && m_ready_i;
  assign cand_o = main_q;

  // Check widths
  `BHR_ASSERT_INIT(OutDataWidth_A, $bits(bhr_out_data_t) == M_TDATA_W)
  `BHR_ASSERT_INIT(TagWidth_A, TAG_W == M_TUSER_W)
  `BHR_ASSERT_INIT(BeatsPerWindow_A, WIN_BEATS == (1 << BeatWidth))

  // Check the buffer credit loop has its margin at full rate
  // A lane's slot that reuses a buffer starts MERGE_BUFS slots after the one that filled it. The
  // buffer comes free WIN_BEATS cycles after bit 0, and the ingress can start a slot CREDIT_LAT
  // cycles after that.
  localparam int CreditSlack = int'(MERGE_BUFS * SLOT_CYCLES) -
      int'(WIN_LEAD + WIN_BITS + WIN_BEATS + CREDIT_LAT);

  `BHR_ASSERT_INIT(CreditSlack_A, CreditSlack >= int'(CREDIT_MARGIN))

`ifndef SYNTHESIS
  // Check lane inputs
  // Packed copies of the lane ports, because not every simulator takes $past of an unpacked
  // array element.
  logic [NumLanes-1:0] check_valid;
  logic [NumLanes-1:0][WIN_IDX_W-1:0] check_idx;

  // Descriptor spacing, and the cycle each buffer was last freed
  // A lane hands one descriptor a slot, which is what keeps its descriptor FIFO from overflowing.
  int unsigned desc_since_q[NumLanes];
  longint cycle_q;
  longint freed_q[NumLanes][MERGE_BUFS];
  logic full_rate_q;
  logic credit_reuse[NumLanes];
  longint credit_slack[NumLanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_since_q <= '{default: DescSpacing};
      cycle_q <= 0;
      freed_q <= '{default: '{default: -1}};
      full_rate_q <= 1'b1;
    end else begin
      cycle_q <= cycle_q + 1;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (win_valid_i[lane]) begin
          desc_since_q[lane] <= 1;
        end else if (desc_since_q[lane] < DescSpacing) begin
          desc_since_q[lane] <= desc_since_q[lane] + 1;
        end
      end
      if (issue_last) begin
        freed_q[head.lane][head.buffer] <= cycle_q + 1;
      end
      if (m_valid_o && !m_ready_i) begin
        full_rate_q <= 1'b0;
      end
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_check
    assign check_valid[lane] = llr_valid_i[lane];
    assign check_idx[lane]   = llr_idx_i[lane];

    `BHR_ASSERT_KNOWN(WinValidKnown_A, win_valid_i[lane])
    `BHR_ASSERT_KNOWN(LlrValidKnown_A, llr_valid_i[lane])
    `BHR_ASSERT(WinKnown_A, win_valid_i[lane] |-> !$isunknown(win_i[lane]))
    `BHR_ASSERT(LlrKnown_A, llr_valid_i[lane] |-> !$isunknown({llr_idx_i[lane], llr_i[lane]}))
    `BHR_ASSERT(WinLength_A,
                win_full[lane] |-> !win_i[lane].len[0] && win_i[lane].len != '0 &&
                    win_i[lane].len <= WIN_LEN_W'(WIN_BITS))
    `BHR_ASSERT(BufferFreeOnStart_A, win_full[lane] |-> !alloc_q[lane][alloc_ptr_q[lane]])
    `BHR_ASSERT(WriteAllocated_A,
                llr_valid_i[lane] |->
                    alloc_q[lane][write_ptr_q[lane]] && !complete_q[lane][write_ptr_q[lane]])
    `BHR_ASSERT(IndexStep_A,
                check_valid[lane] && check_idx[lane] != '0 |=>
                    check_valid[lane] && check_idx[lane] == $past(
                    check_idx[lane]
                ) - 1'b1)
    `BHR_ASSERT(IndexStart_A,
                check_valid[lane] && check_idx[lane] != '1 |-> $past(
                    check_valid[lane]
                ) && $past(
                    check_idx[lane]
                ) == check_idx[lane] + 1'b1)
    `BHR_ASSERT(DescRoom_A, win_valid_i[lane] |-> !desc_full[lane] || desc_pop[lane])
    `BHR_ASSERT(DescSpacing_A, win_valid_i[lane] |-> desc_since_q[lane] >= DescSpacing)

    // Check a reused buffer was free long enough, until the output first stalls
    assign credit_reuse[lane] = win_full[lane] && freed_q[lane][alloc_ptr_q[lane]] >= 0;
    assign credit_slack[lane] = cycle_q - freed_q[lane][alloc_ptr_q[lane]] -
        longint'(CREDIT_LAT) - longint'(WIN_LEAD);

    `BHR_ASSERT(CreditMargin_A,
                full_rate_q && credit_reuse[lane] |-> credit_slack[lane] >= longint'(CREDIT_MARGIN))
    `BHR_COVER(CreditMargin_C,
               full_rate_q && credit_reuse[lane] && credit_slack[lane] == longint'(CreditSlack))
  end

  // Check buffer pointers stay below MERGE_BUFS, since a pointer of three buffers has a fourth code
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_pointer_check
    `BHR_ASSERT(PointerRange_A,
                alloc_ptr_q[lane] < BufferWidth'(MERGE_BUFS) &&
                    write_ptr_q[lane] < BufferWidth'(MERGE_BUFS) &&
                    order_ptr_q[lane] < BufferWidth'(MERGE_BUFS))
  end
  `BHR_ASSERT(HeadRange_A, order_valid |-> head.buffer < BufferWidth'(MERGE_BUFS))

  // Check order and drain
  `BHR_ASSERT(OrderHoldsBuffer_A, order_push |-> alloc_q[order_in.lane][order_in.buffer])
  `BHR_ASSERT(OrderNotFull_A, order_push |-> !order_full)
  `BHR_ASSERT(DrainAllocated_A, issue |-> alloc_q[head.lane][head.buffer])
  `BHR_ASSERT(BypassFirstBeat_A, order_valid && head_bypass |-> beat_q == '0)
  `BHR_ASSERT(CompleteAllocated_A, (complete_q & ~alloc_q) == '0)
  `BHR_ASSERT(SkidBehindMain_A, skid_valid_q |-> main_valid_q)

  // Check output stream rules
  `BHR_ASSERT_KNOWN(ValidKnown_A, m_valid_o)
  `BHR_ASSERT(ReadyKnown_A, m_valid_o |-> !$isunknown(m_ready_i))
  `BHR_ASSERT(PayloadKnown_A, m_valid_o |-> !$isunknown({m_data_o, m_user_o, m_last_o, cand_o}))
  `BHR_ASSERT(ValidHeld_A, m_valid_o && !m_ready_i |=> m_valid_o)
  `BHR_ASSERT(PayloadHeld_A, m_valid_o && !m_ready_i |=> $stable(m_data_o) && $stable(m_user_o)
                             && $stable(m_last_o) && $stable(cand_o))

  // Cover drain cases
  `BHR_COVER(Bypass_C, issue && head_bypass)
  `BHR_COVER(SkidUsed_C, skid_load)
  `BHR_COVER(BackToBack_C, issue_last ##1 issue)
`endif

endmodule
