// Equalizer squared error sums and reports

`include "bhr_assert.svh"

module bhr_jeq_frame_sse
  import bhr_jeq_pkg::*;
  import bhr_jeq_frame_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,  // verilator lint_off SYNCASYNCNET // disable iff of the assertions samples the reset

    input frame_rec_t rec_i,

    output logic                     report_valid_o,
    output logic        [SLOT_W-1:0] report_slot_o,
    output jeq_report_t              report_o
);

  localparam int unsigned MagnitudeWidth = ERR_W;
  localparam int unsigned PartWidth = MagnitudeWidth / 2;
  localparam int unsigned SquareWidth = 2 * (ERR_W - 1) + 1;
  localparam int unsigned PairWidth = SquareWidth + 1;
  localparam int unsigned GroupWidth = SquareWidth + 2;
  localparam int unsigned HalfWidth = SSE_W / 2;
  localparam int unsigned Stages = 6;

  // Record fields that travel beside the sums
  typedef struct packed {
    logic valid;
    logic last;
    logic first;
    logic [SLOT_W-1:0] slot;
    jeq_report_t report;
  } carry_t;

  typedef logic [2*PartWidth-1:0] part_t;

  carry_t carry_q[Stages];
  carry_t carry_in;

  // Unused fields of the record
  logic unused_fields;
  assign unused_fields = ^{
      rec_i.hdr.acq,
      rec_i.hdr.index,
      rec_i.out,
      rec_i.start,
      rec_i.count,
      rec_i.close
  };

  always_comb begin
    carry_in = '0;
    carry_in.valid = rec_i.hdr.valid;
    carry_in.last = rec_i.hdr.last;
    carry_in.first = rec_i.first;
    carry_in.slot = rec_i.hdr.slot;
    carry_in.report.tag = rec_i.tag;
    carry_in.report.flags = rec_i.flags;
    carry_in.report.found = rec_i.found;
    carry_in.report.sync_pos = rec_i.sync_pos;
    carry_in.report.end_state = rec_i.end_state;
  end

  // Move the record fields along the sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < Stages; stage++) begin
        carry_q[stage] <= '0;
      end
    end else begin
      carry_q[0] <= carry_in;
      for (int unsigned stage = 1; stage < Stages; stage++) begin
        carry_q[stage] <= carry_q[stage-1];
      end
    end
  end

  // Stage 1: partial products of each magnitude
  // The magnitude of a 12-bit error is split into two 6-bit halves, so that each product fits
  // the period and the square is their shifted sum.
  logic [LANES-1:0][MagnitudeWidth-1:0] magnitude;
  part_t [LANES-1:0] high_high_q;
  part_t [LANES-1:0] high_low_q;
  part_t [LANES-1:0] low_low_q;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      magnitude[lane] = '0;
      if (rec_i.error_lanes[lane]) begin
        magnitude[lane] = rec_i.err[lane][ERR_W-1] ? MagnitudeWidth'(-rec_i.err[lane]) :
            MagnitudeWidth'(rec_i.err[lane]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      high_high_q[lane] <= magnitude[lane][MagnitudeWidth-1:PartWidth] *
          magnitude[lane][MagnitudeWidth-1:PartWidth];
      high_low_q[lane] <= magnitude[lane][MagnitudeWidth-1:PartWidth] *
          magnitude[lane][PartWidth-1:0];
      low_low_q[lane] <= magnitude[lane][PartWidth-1:0] * magnitude[lane][PartWidth-1:0];
    end
  end

  // Stage 2: squares
  logic [LANES-1:0][SquareWidth-1:0] square_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      square_q[lane] <= (SquareWidth'(high_high_q[lane]) << (2 * PartWidth)) +
          (SquareWidth'(high_low_q[lane]) << (PartWidth + 1)) + SquareWidth'(low_low_q[lane]);
    end
  end

  // Stage 3: pairs of lanes
  logic [1:0][PairWidth-1:0] pair_q;

  always_ff @(posedge clk_i) begin
    pair_q[0] <= PairWidth'(square_q[0]) + PairWidth'(square_q[1]);
    pair_q[1] <= PairWidth'(square_q[2]) + PairWidth'(square_q[3]);
  end

  // Stage 4: the group's sum
  logic [GroupWidth-1:0] group_sum_q;

  always_ff @(posedge clk_i) begin
    group_sum_q <= GroupWidth'(pair_q[0]) + GroupWidth'(pair_q[1]);
  end

  // Stage 5: low half of the sector's sum
  // The sum is kept in two halves a stage apart, so that no carry runs past 17 bits in a cycle.
  logic [HalfWidth-1:0] low_q;
  logic [HalfWidth-1:0] low_start;
  logic [HalfWidth:0] low_sum;
  logic [HalfWidth-1:0] low_part_q;
  logic low_carry_q;
  logic [GroupWidth-HalfWidth-1:0] high_addend_q;

  assign low_start = carry_q[3].first ? '0 : low_q;
  assign low_sum   = (HalfWidth + 1)'(low_start) + (HalfWidth + 1)'(group_sum_q[HalfWidth-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q <= '0;
    end else if (carry_q[3].valid) begin
      low_q <= low_sum[HalfWidth-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    low_part_q <= low_sum[HalfWidth-1:0];
    low_carry_q <= low_sum[HalfWidth];
    high_addend_q <= group_sum_q[GroupWidth-1:HalfWidth];
  end

  // Stage 6: high half, saturation and the report
  logic [HalfWidth-1:0] high_q;
  logic [HalfWidth-1:0] high_start;
  logic [HalfWidth:0] high_sum;
  logic saturated_q;
  logic saturated;
  logic report_valid_q;
  logic [SLOT_W-1:0] report_slot_q;
  jeq_report_t report_q;

  assign high_start = carry_q[4].first ? '0 : high_q;
  assign high_sum = (HalfWidth + 1)'(high_start) + (HalfWidth + 1)'(high_addend_q) +
      (HalfWidth + 1)'(low_carry_q);
  assign saturated = (carry_q[4].first ? 1'b0 : saturated_q) || high_sum[HalfWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_q <= '0;
      saturated_q <= 1'b0;
      report_valid_q <= 1'b0;
      report_slot_q <= '0;
    end else begin
      if (carry_q[4].valid) begin
        high_q <= high_sum[HalfWidth-1:0];
        saturated_q <= saturated;
      end
      report_valid_q <= carry_q[4].valid && carry_q[4].last;
      report_slot_q  <= carry_q[4].slot;
    end
  end

  always_ff @(posedge clk_i) begin
    report_q <= carry_q[4].report;
    report_q.sse <= saturated ? '1 : {high_sum[HalfWidth-1:0], low_part_q};
  end

  assign report_valid_o = report_valid_q;
  assign report_slot_o = report_slot_q;
  assign report_o = report_q;

  // Check the sums
  `BHR_ASSERT_INIT(HalvesCover_A, GroupWidth <= SSE_W)
  `BHR_ASSERT_KNOWN(RecordValidKnown_A, rec_i.hdr.valid)
  `BHR_ASSERT(ErrorsKnown_A, rec_i.hdr.valid |-> !$isunknown(rec_i.error_lanes) && !$isunknown
                             (rec_i.err))
  `BHR_ASSERT(EndRecordsCarryNoErrors_A,
              rec_i.hdr.valid && rec_i.hdr.last |-> rec_i.error_lanes == '0)
  `BHR_ASSERT(SaturatedStays_A, carry_q[4].valid && !carry_q[4].first && saturated_q |-> saturated)
  `BHR_ASSERT(ReportKnown_A, report_valid_o |-> !$isunknown(report_o))
  `BHR_COVER(Saturated_C, report_valid_o && report_o.sse == '1)

endmodule
