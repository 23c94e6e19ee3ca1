// Equalizer interpolator of one reader

`include "bhr_assert.svh"

module bhr_jeq_interp
  import bhr_jeq_pkg::*;
  import bhr_jeq_interp_pkg::*;
#(
    parameter int unsigned Reader = 0
) (
    input logic clk_i,
    input logic rst_ni, // verilator lint_off SYNCASYNCNET // also read by the assertions

    input jeq_hdr_t                    hdr_i,
    input jeq_instants_t [READERS-1:0] instants_i,
    input jeq_end_t                    end_i,

    input jeq_out_t [READERS-1:0][WINDOW_DEPTH-1:0] window_i,

    output jeq_hdr_t     hdr_o,
    output jeq_u_lanes_t u_o,
    output jeq_end_t     end_o
);

  // Lane 3 lies at most four samples past lane 0, because the period is below 1.25 samples.
  localparam int unsigned LaneSpread = 4;
  localparam int unsigned Span = LaneSpread + INTERP_TAPS;
  localparam int unsigned SpanIndexWidth = $clog2(Span);
  localparam int unsigned SpanEntries = 1 << SpanIndexWidth;
  localparam int unsigned ProductWidth = SAMPLE_W + COEF_W;
  localparam int unsigned SumWidth = ProductWidth + $clog2(INTERP_TAPS);
  localparam int unsigned RoundShift = COEF_FRAC - U_FRAC;
  localparam logic signed [SumWidth-1:0] RoundHalf = SumWidth'(1 << (RoundShift - 1));

  typedef jeq_out_t [INTERP_TAPS-1:0] taps_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef coef_t [INTERP_TAPS-1:0] coefs_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  `BHR_ASSERT_INIT(ReaderInRange_A, Reader < READERS)
  `BHR_ASSERT_INIT(SumFitsU_A, SumWidth - RoundShift >= U_W)

  jeq_instants_t instants;
  jeq_out_t [WINDOW_DEPTH-1:0] window;

  assign instants = instants_i[Reader];
  assign window   = window_i[Reader];

  // Read the span of the four lanes and the phases' coefficients
  logic read;
  jeq_out_t [SpanEntries-1:0] span;
  logic [LANES-1:0][WINDOW_ADDR_W-1:0] offset;
  taps_t [LANES-1:0] taps_d;
  coefs_t [LANES-1:0] coefs_d;

  assign read = hdr_i.valid && !hdr_i.last;

  always_comb begin
    // Pad the span to a power of two so that every lane's index stays inside it
    for (int index = 0; index < SpanEntries; index++) begin
      if (index < Span) begin
        span[index] = window[instants[0].addr+WINDOW_ADDR_W'(index)];
      end else begin
        span[index] = '0;
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      offset[lane] = instants[lane].addr - instants[0].addr;
      for (int tap = 0; tap < INTERP_TAPS; tap++) begin
        coefs_d[lane][tap] = COEF[instants[lane].phase][tap];
        if (tap < int'(instants[lane].zeros)) begin
          taps_d[lane][tap] = '0;
        end else begin
          taps_d[lane][tap] = span[offset[lane][SpanIndexWidth-1:0]+SpanIndexWidth'(tap)];
        end
      end
    end
  end

  jeq_hdr_t hdr1_q;
  jeq_end_t end1_q;
  taps_t [LANES-1:0] taps_q;
  coefs_t [LANES-1:0] coefs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr1_q <= '0;
    end else begin
      hdr1_q <= hdr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    end1_q <= end_i;
    if (read) begin
      taps_q  <= taps_d;
      coefs_q <= coefs_d;
    end
  end

  // Multiply, sum and round
  sum_t [LANES-1:0] sum;
  jeq_u_lanes_t u_d, u_q;
  jeq_hdr_t hdr2_q;
  jeq_end_t end2_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sum[lane] = RoundHalf;
      for (int tap = 0; tap < INTERP_TAPS; tap++) begin
        sum[lane] = sum[lane] + SumWidth'(coefs_q[lane][tap] * taps_q[lane][tap]);
      end
      u_d[lane] = U_W'(sum[lane] >>> RoundShift);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr2_q <= '0;
    end else begin
      hdr2_q <= hdr1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    end2_q <= end1_q;
    if (hdr1_q.valid && !hdr1_q.last) begin
      u_q <= u_d;
    end
  end

  assign hdr_o = hdr2_q;
  assign u_o   = u_q;
  assign end_o = end2_q;

  // Check the instants and the result range
  `BHR_ASSERT_KNOWN(ValidKnown_A, hdr_i.valid)
  `BHR_ASSERT(InstantsKnown_A, read |-> !$isunknown(instants))
  `BHR_ASSERT(EndKnown_A, hdr_i.valid && hdr_i.last |-> !$isunknown(end_i))
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane_check
    logic signed [SumWidth-RoundShift-1:0] rounded;

    assign rounded = (SumWidth - RoundShift)'(sum[lane] >>> RoundShift);

    `BHR_ASSERT(LaneSpread_A, read |-> offset[lane] <= WINDOW_ADDR_W'(LaneSpread))
    `BHR_ASSERT(ZerosBound_A, read |-> instants[lane].zeros <= 4'(INTERP_TAPS))
    `BHR_ASSERT(UFits_A,
                hdr1_q.valid && !hdr1_q.last |-> rounded == (SumWidth - RoundShift)'(u_d[lane]))
  end
  `BHR_ASSERT(LanesInOrder_A, read |-> offset[1] <= offset[2] && offset[2] <= offset[3])

endmodule
