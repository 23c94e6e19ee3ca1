// Sector quality figures

`include "bhr_assert.svh"

module bhr_csr_quality
  import bhr_pkg::*;
  import bhr_csr_pkg::*;
#(
    parameter int unsigned COUNT_W = QUALITY_COUNT_W
) (
    input logic clk_i,
    input logic rst_ni,  // verilator lint_off SYNCASYNCNET // disable iff of the assertions samples the reset

    input logic                     cand_valid_i,
    input bhr_cand_t                cand_i,
    input logic      [APPMAG_W-1:0] low_thresh_i,

    output bhr_csr_quality_fig_t quality_o
);

  localparam int unsigned SumWidth = COUNT_W + APPMAG_W;
  localparam int unsigned DividendWidth = SumWidth + QUALITY_MEAN_FRAC;
  localparam int unsigned PairWidth = APPMAG_W + 1;
  localparam logic [COUNT_W-1:0] BitsMax = '1;
  localparam logic [COUNT_W-1:0] BitsNearMax = BitsMax - 1'b1;

  // Launch into the divider two cycles after the last transfer, then wait out the rest of
  // QUALITY_LAT, one cycle of which is the register that the reads see.
  localparam int unsigned LaunchLat = 2;
  localparam int unsigned DelayStages = QUALITY_LAT - LaunchLat - QUALITY_MEAN_W - 1;

  typedef struct packed {
    logic first;
    logic last;
    logic [TAG_W-1:0] tag;
    logic [APPMAG_W-1:0] appmag0;
    logic [APPMAG_W-1:0] appmag1;
    logic [APPMAG_W-1:0] low_thresh;
  } transfer_t;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [COUNT_W-1:0] low;
  } payload_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [QUALITY_MEAN_W-1:0] mean;
    logic [COUNT_W-1:0] low;
    logic [COUNT_W-1:0] bits;
  } figures_t;

  // Transfer register
  logic transfer_valid_q;
  transfer_t transfer_q;

  // Sector sums
  logic [APPMAG_W-1:0] low_thresh_q;
  logic [APPMAG_W-1:0] low_thresh;
  logic [COUNT_W-1:0] bits_q;
  logic [SumWidth-1:0] sum_q;
  logic [COUNT_W-1:0] low_q;
  logic full_q;
  logic near_q;
  logic [COUNT_W-1:0] bits_base;
  logic [SumWidth-1:0] sum_base;
  logic [COUNT_W-1:0] low_base;
  logic room0;
  logic room1;
  logic [1:0] bits_step;
  logic [PairWidth-1:0] sum_step;
  logic [1:0] low_step;
  logic [COUNT_W-1:0] bits_d;
  logic [SumWidth-1:0] sum_d;
  logic [COUNT_W-1:0] low_d;

  // Divider and delay
  logic launch_valid_q;
  logic [COUNT_W-1:0] launch_bits_q;
  logic [SumWidth-1:0] launch_sum_q;
  payload_t launch_payload_q;
  logic result_valid;
  logic [QUALITY_MEAN_W-1:0] result_mean;
  logic [COUNT_W-1:0] result_bits;
  payload_t result_payload;
  logic delay_valid[DelayStages+1];
  figures_t delay_figures[DelayStages+1];
  bhr_csr_quality_fig_t quality_q;

  // Ignore the fields that adaptation alone uses
  logic unused_fields;
  logic [2:0] unused_carry;
  assign unused_fields = ^{
      cand_i.training,
      cand_i.bit0.ext,
      cand_i.bit0.dec,
      cand_i.bit0.y,
      cand_i.bit0.erase,
      cand_i.bit0.known,
      cand_i.bit0.gap,
      cand_i.bit1.ext,
      cand_i.bit1.dec,
      cand_i.bit1.y,
      cand_i.bit1.erase,
      cand_i.bit1.known,
      cand_i.bit1.gap,
      unused_carry
  };

  // Register the transfer
  // The threshold is taken with every transfer and kept from the first one of a sector.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transfer_valid_q <= 1'b0;
    end else begin
      transfer_valid_q <= cand_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    transfer_q <= '{
        first: cand_i.first,
        last: cand_i.last,
        tag: cand_i.tag,
        appmag0: cand_i.bit0.appmag,
        appmag1: cand_i.bit1.appmag,
        low_thresh: low_thresh_i
    };
  end

  // Start a sector from zero at its first transfer
  assign low_thresh = transfer_q.first ? transfer_q.low_thresh : low_thresh_q;
  assign bits_base = transfer_q.first ? '0 : bits_q;
  assign sum_base = transfer_q.first ? '0 : sum_q;
  assign low_base = transfer_q.first ? '0 : low_q;

  // Count the bits that fit under the cap
  // The cap is odd and the count moves in steps of two, so bit 1 is dropped one transfer before
  // bit 0.
  assign room0 = transfer_q.first || !full_q;
  assign room1 = transfer_q.first || !(full_q || near_q);

  assign bits_step = 2'(room0) + 2'(room1);
  assign sum_step = (room0 ? PairWidth'(transfer_q.appmag0) : '0) +
      (room1 ? PairWidth'(transfer_q.appmag1) : '0);
  assign low_step = 2'(room0 && transfer_q.appmag0 < low_thresh) +
      2'(room1 && transfer_q.appmag1 < low_thresh);

  // Add the transfer
  bhr_csr_adder #(
      .WIDTH(COUNT_W),
      .LOW_W(COUNT_W / 2)
  ) u_bits_add (
      .a_i    (bits_base),
      .b_i    (COUNT_W'(bits_step)),
      .carry_i(1'b0),
      .sum_o  (bits_d),
      .carry_o(unused_carry[0])
  );

  bhr_csr_adder #(
      .WIDTH(SumWidth),
      .LOW_W(SumWidth / 2)
  ) u_sum_add (
      .a_i    (sum_base),
      .b_i    (SumWidth'(sum_step)),
      .carry_i(1'b0),
      .sum_o  (sum_d),
      .carry_o(unused_carry[1])
  );

  bhr_csr_adder #(
      .WIDTH(COUNT_W),
      .LOW_W(COUNT_W / 2)
  ) u_low_add (
      .a_i    (low_base),
      .b_i    (COUNT_W'(low_step)),
      .carry_i(1'b0),
      .sum_o  (low_d),
      .carry_o(unused_carry[2])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_thresh_q <= LOW_THRESH_RESET;
      bits_q <= '0;
      sum_q <= '0;
      low_q <= '0;
      full_q <= 1'b0;
      near_q <= 1'b0;
    end else if (transfer_valid_q) begin
      low_thresh_q <= low_thresh;
      bits_q <= bits_d;
      sum_q <= sum_d;
      low_q <= low_d;
      full_q <= bits_d == BitsMax;
      near_q <= bits_d == BitsNearMax;
    end
  end

  // Launch the sector at its last transfer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_valid_q <= 1'b0;
    end else begin
      launch_valid_q <= transfer_valid_q && transfer_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    launch_bits_q <= bits_d;
    launch_sum_q <= sum_d;
    launch_payload_q <= '{tag: transfer_q.tag, low: low_d};
  end

  // Divide the sum by the bit count
  bhr_csr_divider #(
      .DIVIDEND_W(DividendWidth),
      .DIVISOR_W (COUNT_W),
      .QUOTIENT_W(QUALITY_MEAN_W),
      .PAYLOAD_W ($bits(payload_t))
  ) u_mean_divide (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (launch_valid_q),
      .dividend_i({launch_sum_q, QUALITY_MEAN_FRAC'(0)}),
      .divisor_i (launch_bits_q),
      .payload_i (launch_payload_q),
      .valid_o   (result_valid),
      .quotient_o(result_mean),
      .divisor_o (result_bits),
      .payload_o (result_payload)
  );

  // Delay the figures to their read cycle
  assign delay_valid[0] = result_valid;
  assign delay_figures[0] = '{
          tag: result_payload.tag,
          mean: result_mean,
          low: result_payload.low,
          bits: result_bits
      };

  for (genvar stage = 0; stage < DelayStages; stage++) begin : g_delay
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        delay_valid[stage+1] <= 1'b0;
      end else begin
        delay_valid[stage+1] <= delay_valid[stage];
      end
    end

    always_ff @(posedge clk_i) begin
      delay_figures[stage+1] <= delay_figures[stage];
    end
  end

  // Show the three registers at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quality_q <= '0;
    end else if (delay_valid[DelayStages]) begin
      quality_q <= '{
          valid: 1'b1,
          tag: delay_figures[DelayStages].tag,
          mean: delay_figures[DelayStages].mean,
          low: QUALITY_COUNT_W'(delay_figures[DelayStages].low),
          bits: QUALITY_COUNT_W'(delay_figures[DelayStages].bits)
      };
    end
  end

  assign quality_o = quality_q;

  // Check the sums, the latency and the update
`ifndef SYNTHESIS
  int unsigned cycles_since_reset;
  logic [QUALITY_LAT-1:0] end_history_q;
  logic [TAG_W-1:0] tag_history_q[QUALITY_LAT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_since_reset <= 0;
    end else if (cycles_since_reset < QUALITY_LAT) begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end

  always_ff @(posedge clk_i) begin
    end_history_q <= {end_history_q[QUALITY_LAT-2:0], cand_valid_i && cand_i.last};
    tag_history_q[0] <= cand_i.tag;
    for (int unsigned age = 1; age < QUALITY_LAT; age++) begin
      tag_history_q[age] <= tag_history_q[age-1];
    end
  end

  // The figures of a last transfer in cycle t are loaded at the end of cycle t + QUALITY_LAT - 1
  logic settled;
  logic end_due;
  logic [TAG_W-1:0] tag_due;
  assign settled = cycles_since_reset >= QUALITY_LAT;
  assign end_due = end_history_q[QUALITY_LAT-2];
  assign tag_due = tag_history_q[QUALITY_LAT-2];
`endif

  `BHR_ASSERT_INIT(DelayFits_A, QUALITY_LAT > LaunchLat + QUALITY_MEAN_W)
  `BHR_ASSERT_INIT(WidthsFit_A,
                   COUNT_W >= 2 && COUNT_W <= QUALITY_COUNT_W && SumWidth <= QUALITY_SUM_W)
  `BHR_ASSERT_KNOWN(TransferKnown_A, cand_valid_i)
  `BHR_ASSERT(TransferFieldsKnown_A, cand_valid_i |-> !$isunknown({cand_i.first, cand_i.last,
                                                                   cand_i.tag, cand_i.bit0.appmag,
                                                                   cand_i.bit1.appmag}))
  `BHR_ASSERT(BitsCapped_A, transfer_valid_q |-> bits_d >= bits_base)
  `BHR_ASSERT(SumCapped_A, transfer_valid_q |-> 32'(sum_d) <= 32'(bits_d) * APPMAG_MAX)
  `BHR_ASSERT(LowCapped_A, transfer_valid_q |-> low_d <= bits_d)
  `BHR_ASSERT(QualityLatency_A, settled |-> delay_valid[DelayStages] == end_due)
  `BHR_ASSERT(QualityTag_A,
              settled && delay_valid[DelayStages] |-> delay_figures[DelayStages].tag == tag_due)
  `BHR_ASSERT(QualityTogether_A, !delay_valid[DelayStages] |=> $stable(quality_q))
  `BHR_COVER(BackToBackSectors_C, launch_valid_q ##1 launch_valid_q)
  `BHR_COVER(BitsAtCap_C, transfer_valid_q && full_q && !transfer_q.first)

endmodule
