// Segmented carry-propagate adder

`include "bhr_assert.svh"

module bhr_rls_add #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned SEGMENTS = 2,
    parameter int unsigned DROP = 0
) (
    input logic clk_i,

    input logic [WIDTH-1:0] a_i,
    input logic [WIDTH-1:0] b_i,
    output logic [WIDTH-1:DROP] sum_o
);

  localparam int unsigned SegmentW = (WIDTH + SEGMENTS - 1) / SEGMENTS;

  logic [SEGMENTS-1:1] carry_q;

  // Segment s adds its bits s cycles after the operands arrive and holds the result to the end
  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_segment
    localparam int unsigned Low = segment * SegmentW;
    localparam int unsigned High = (Low + SegmentW > WIDTH ? WIDTH : Low + SegmentW) - 1;
    localparam int unsigned Bits = High - Low + 1;
    localparam int unsigned KeepLow = DROP > Low ? DROP : Low;

    logic [Bits-1:0] a_segment;
    logic [Bits-1:0] b_segment;
    logic carry_in;
    // verilator lint_off UNUSEDSIGNAL // dropped bits and the top carry are not needed
    logic [Bits:0] total;
    // verilator lint_on UNUSEDSIGNAL

    // Delay the operand bits of later segments
    if (segment == 0) begin : g_first
      assign a_segment = a_i[High:Low];
      assign b_segment = b_i[High:Low];
      assign carry_in  = 1'b0;
    end else begin : g_later
      logic [Bits-1:0] a_q[segment];
      logic [Bits-1:0] b_q[segment];

      always_ff @(posedge clk_i) begin
        a_q[0] <= a_i[High:Low];
        b_q[0] <= b_i[High:Low];
        for (int unsigned stage = 1; stage < segment; stage++) begin
          a_q[stage] <= a_q[stage-1];
          b_q[stage] <= b_q[stage-1];
        end
      end

      assign a_segment = a_q[segment-1];
      assign b_segment = b_q[segment-1];
      assign carry_in  = carry_q[segment];
    end

    // Add by a parallel prefix
    // Synthesis built a plain add between registers as a ripple chain, which at 24 bits took the
    // whole period in the timing report of the whole design.
    bhr_prefix_add #(
        .WIDTH(Bits)
    ) u_prefix (
        .a_i    (a_segment),
        .b_i    (b_segment),
        .carry_i(carry_in),
        .sum_o  (total[Bits-1:0]),
        .carry_o(total[Bits])
    );

    if (segment < SEGMENTS - 1) begin : g_carry
      always_ff @(posedge clk_i) begin
        carry_q[segment+1] <= total[Bits];
      end
    end

    // Hold the kept bits until the last segment is done
    if (KeepLow <= High) begin : g_keep
      logic [High:KeepLow] result_q[SEGMENTS-segment];

      always_ff @(posedge clk_i) begin
        result_q[0] <= total[High-Low:KeepLow-Low];
        for (int unsigned stage = 1; stage < SEGMENTS - segment; stage++) begin
          result_q[stage] <= result_q[stage-1];
        end
      end

      assign sum_o[High:KeepLow] = result_q[SEGMENTS-segment-1];
    end
  end

  `BHR_ASSERT_INIT(Segments_A, SEGMENTS >= 2 && SegmentW * (SEGMENTS - 1) < WIDTH)
  `BHR_ASSERT_INIT(Drop_A, DROP < WIDTH)

endmodule
