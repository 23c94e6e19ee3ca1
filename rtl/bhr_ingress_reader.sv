// Ingress lane store and record streams

`include "bhr_assert.svh"

module bhr_ingress_reader
  import bhr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                               slot_start_i,
    input logic [NSTREAM-1:0]                 job_valid_i,
    input logic [NSTREAM-1:0]                 job_context_i,
    input logic [NSTREAM-1:0][RING_POS_W-1:0] job_entry_i,
    input logic [NSTREAM-1:0][ WIN_LEN_W-1:0] job_len_i,
    input logic                               job_seeded_i,

    input logic                    wr_en_i,
    input logic [STORE_ADDR_W-1:0] wr_addr_i,
    input logic [STORE_WORD_W-1:0] wr_data_i,

    output bhr_rec_t [NSTREAM-1:0] rec_o,

    output logic                    rd_en_o,
    output logic [STORE_ADDR_W-1:0] rd_addr_o
);

  // Stream pipelines start this many cycles early and realign at the output
  localparam int unsigned AdvanceFa = 0;
  localparam int unsigned AdvanceF = 1;
  localparam int unsigned AdvanceB = 2;
  localparam int unsigned AdvanceBa = 3;
  localparam int unsigned CycleWidth = $clog2(REC_LAT + 1);
  localparam logic [CycleWidth-1:0] CycleMax = '1;

  // The B scan takes its seed from this lane's previous BA scan, which must end first.
  `BHR_ASSERT_INIT(SeedBeforeUse_A, AdvanceBa >= AdvanceB)

  // Count cycles since the slot start
  logic [CycleWidth-1:0] slot_cycle_q, slot_cycle_d;

  always_comb begin
    slot_cycle_d = slot_cycle_q;
    if (slot_start_i) begin
      slot_cycle_d = CycleWidth'(1);
    end else if (slot_cycle_q != CycleMax) begin
      slot_cycle_d = slot_cycle_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_cycle_q <= CycleMax;
    end else begin
      slot_cycle_q <= slot_cycle_d;
    end
  end

  // Streams
  logic [NSTREAM-1:0] req;
  logic [NSTREAM-1:0][STORE_ADDR_W-1:0] req_addr;
  logic [NSTREAM-1:0] feed_start;
  logic [NSTREAM-1:0] scan_done;
  logic [NSTREAM-1:0][DIST_W-1:0] scan_gap;
  logic [STORE_WORD_W-1:0] rdata;
  logic [DIST_W-1:0] seed_q;

  for (genvar s = 0; s < NSTREAM; s++) begin : g_stream
    localparam bit Reverse = s == STR_BA || s == STR_B;
    localparam int unsigned Advance = (s == STR_FA) ? AdvanceFa :
                                      (s == STR_F) ? AdvanceF :
                                      (s == STR_B) ? AdvanceB : AdvanceBa;

    bhr_ingress_stream #(
        .Reverse   (Reverse),
        .ScanGap   (Reverse),
        .Advance   (Advance),
        .CycleWidth(CycleWidth)
    ) u_stream (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .slot_cycle_i (slot_cycle_q),
        .job_valid_i  (job_valid_i[s]),
        .job_context_i(job_context_i[s]),
        .job_entry_i  (job_entry_i[s]),
        .job_len_i    (job_len_i[s]),
        .job_seeded_i (s == STR_B && job_seeded_i),
        .seed_i       (seed_q),
        .req_o        (req[s]),
        .req_addr_o   (req_addr[s]),
        .rdata_i      (rdata),
        .rec_o        (rec_o[s]),
        .feed_start_o (feed_start[s]),
        .scan_done_o  (scan_done[s]),
        .scan_gap_o   (scan_gap[s])
    );
  end

  // Merge the requests onto the read port
  logic rd_en_q, rd_en_d;
  logic [STORE_ADDR_W-1:0] rd_addr_q, rd_addr_d;

  always_comb begin
    rd_en_d   = |req;
    rd_addr_d = '0;
    for (int s = 0; s < NSTREAM; s++) begin
      rd_addr_d |= req[s] ? req_addr[s] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_q <= 1'b0;
    end else begin
      rd_en_q <= rd_en_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_d) begin
      rd_addr_q <= rd_addr_d;
    end
  end

  assign rd_en_o   = rd_en_q;
  assign rd_addr_o = rd_addr_q;

  // Store copy of this lane
  bhr_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(STORE_WORD_W)
  ) u_store (
      .clk_i  (clk_i),
      .we_i   (wr_en_i),
      .waddr_i(wr_addr_i),
      .wdata_i(wr_data_i),
      .re_i   (rd_en_q),
      .raddr_i(rd_addr_q),
      .rdata_o(rdata)
  );

  // Latch the BA scan result as the next B seed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_q <= DIST_W'(DIST_SAT);
    end else if (scan_done[STR_BA]) begin
      seed_q <= scan_gap[STR_BA];
    end
  end

  // Check the seed handoff
  // Every B scan must see the BA result of the slot before it, and no later one.
  logic seed_fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_fresh_q <= 1'b0;
    end else if (scan_done[STR_BA]) begin
      seed_fresh_q <= 1'b1;
    end else if (feed_start[STR_B]) begin
      seed_fresh_q <= 1'b0;
    end
  end

  logic unused_scan;
  assign unused_scan = ^{scan_done[STR_FA], scan_done[STR_F], scan_done[STR_B],
                         scan_gap[STR_FA], scan_gap[STR_F], scan_gap[STR_B],
                         feed_start[STR_FA], feed_start[STR_F], feed_start[STR_BA]};

  `BHR_ASSERT(OneRequest_A, $onehot0(req))
  `BHR_ASSERT(SeedFresh_A, feed_start[STR_B] && job_seeded_i |-> seed_fresh_q)
  `BHR_ASSERT(SeedConsumed_A, scan_done[STR_BA] |-> !seed_fresh_q)
  `BHR_ASSERT(SeedNoRace_A, !(scan_done[STR_BA] && feed_start[STR_B]))
  `BHR_ASSERT_KNOWN(SlotStartKnown_A, slot_start_i)
  `BHR_ASSERT_KNOWN(ReadKnown_A, rd_en_q)

endmodule
