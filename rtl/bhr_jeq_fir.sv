// Equalizer joint FIR

`include "bhr_assert.svh"

module bhr_jeq_fir
  import bhr_jeq_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Interpolated groups of both readers
    input jeq_hdr_t hdr_i,
    input jeq_u_lanes_t [READERS-1:0] u_i,
    input jeq_end_t end_i,

    // Coefficients for the group on the input
    input jeq_coefs_t coef_i,

    output jeq_hdr_t hdr_o,
    output jeq_y_lanes_t y_o,
    output jeq_out_lanes_t out_o,
    output jeq_end_t end_o
);

  localparam int unsigned History = FIR_TAPS - 1;
  localparam int unsigned Span = History + LANES;
  localparam int unsigned ProductWidth = FIR_COEF_W + U_W;
  localparam int unsigned SumWidth = ProductWidth + $clog2(TAPS_TOTAL);
  localparam int unsigned RoundShift = FIR_COEF_FRAC + U_FRAC - Y_FRAC;
  localparam int unsigned OutShift = RoundShift + Y_FRAC;
  localparam int unsigned Stages = 2;

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef jeq_u_t [Span-1:0] span_t;
  typedef jeq_u_t [History-1:0] history_t;

  logic in_group;
  assign in_group = hdr_i.valid && !hdr_i.last;

  // History of the last nine symbols of each reader within the sector
  // Symbol 0 of a sector starts from zeros, so nothing of the sector before leaks in.
  history_t [READERS-1:0] history_q;
  span_t [READERS-1:0] span_d;

  always_comb begin
    for (int unsigned reader = 0; reader < READERS; reader++) begin
      span_d[reader] = {u_i[reader], hdr_i.index == '0 ? history_t'('0) : history_q[reader]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (in_group) begin
      for (int unsigned reader = 0; reader < READERS; reader++) begin
        history_q[reader] <= span_d[reader][Span-1-:History];
      end
    end
  end

  // Input register: the span of symbols and the coefficients of the group
  span_t [READERS-1:0] span_q;
  jeq_coefs_t coef_q;

  always_ff @(posedge clk_i) begin
    span_q <= span_d;
    coef_q <= coef_i;
  end

  // Products
  // Symbol 4g + k of reader r meets tap j at span position History + k - j.
  product_t [LANES-1:0][TAPS_TOTAL-1:0] product_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned reader = 0; reader < READERS; reader++) begin
        for (int unsigned tap = 0; tap < FIR_TAPS; tap++) begin
          product_q[lane][reader*FIR_TAPS+tap] <= product_t'(coef_q[reader*FIR_TAPS+tap]) *
              product_t'(span_q[reader][History+lane-tap]);
        end
      end
    end
  end

  // Sum the twenty products, then round and saturate y and o from the same sum
  // o = sat8((y + 8) >>> 4) equals sat8((sum + 32 + 512) >>> 10) for every sum, saturated y
  // included, so both outputs come from the sum at once.
  jeq_y_lanes_t   y_q;
  jeq_out_lanes_t out_q;

  function automatic jeq_y_t saturate_y(input sum_t total);
    sum_t shifted;
    shifted = total >>> RoundShift;
    if (shifted > sum_t'(2 ** (Y_W - 1) - 1)) begin
      return jeq_y_t'(2 ** (Y_W - 1) - 1);
    end
    if (shifted < -sum_t'(2 ** (Y_W - 1))) begin
      return jeq_y_t'(-(2 ** (Y_W - 1)));
    end
    return jeq_y_t'(shifted);
  endfunction

  function automatic jeq_out_t saturate_out(input sum_t total);
    sum_t shifted;
    shifted = total >>> OutShift;
    if (shifted > sum_t'(2 ** (SAMPLE_W - 1) - 1)) begin
      return jeq_out_t'(2 ** (SAMPLE_W - 1) - 1);
    end
    if (shifted < -sum_t'(2 ** (SAMPLE_W - 1))) begin
      return jeq_out_t'(-(2 ** (SAMPLE_W - 1)));
    end
    return jeq_out_t'(shifted);
  endfunction

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      sum_t y_sum;
      sum_t out_sum;
      y_sum   = sum_t'(1 << (RoundShift - 1));
      out_sum = sum_t'((1 << (RoundShift - 1)) + (1 << (OutShift - 1)));
      for (int unsigned tap = 0; tap < TAPS_TOTAL; tap++) begin
        y_sum += sum_t'(product_q[lane][tap]);
        out_sum += sum_t'(product_q[lane][tap]);
      end
      y_q[lane]   <= saturate_y(y_sum);
      out_q[lane] <= saturate_out(out_sum);
    end
  end

  // Carry the header and the end state beside the data
  jeq_hdr_t [Stages:0] hdr_q;
  jeq_end_t [Stages:0] end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_q <= '0;
    end else begin
      hdr_q <= {hdr_q[Stages-1:0], hdr_i};
    end
  end

  always_ff @(posedge clk_i) begin
    end_q <= {end_q[Stages-1:0], end_i};
  end

  assign hdr_o = hdr_q[Stages];
  assign y_o   = y_q;
  assign out_o = out_q;
  assign end_o = end_q[Stages];

  // Check the input stream and the coefficients of each group
  `BHR_ASSERT_KNOWN(InputValidKnown_A, hdr_i.valid)
  `BHR_ASSERT(HeaderKnown_A, hdr_i.valid |-> !$isunknown(hdr_i))
  `BHR_ASSERT(GroupKnown_A, in_group |-> !$isunknown({u_i, coef_i}))
  `BHR_ASSERT(EndKnown_A, hdr_i.valid && hdr_i.last |-> !$isunknown(end_i))

`ifndef SYNTHESIS
  // Check that groups come in order within a sector, so the history belongs to the group before
  logic [SLOT_W-1:0] slot_q;
  logic [GROUP_W-1:0] next_q;
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      slot_q <= '0;
      next_q <= '0;
    end else if (hdr_i.valid) begin
      open_q <= !hdr_i.last;
      slot_q <= hdr_i.slot;
      next_q <= hdr_i.index + 1'b1;
    end
  end

  `BHR_ASSERT(GroupInOrder_A, in_group && open_q |-> hdr_i.slot == slot_q && hdr_i.index == next_q)
  `BHR_ASSERT(SectorStartsAtZero_A, in_group && !open_q |-> hdr_i.index == '0)
  `BHR_ASSERT(EndCountsGroups_A,
              hdr_i.valid && hdr_i.last |-> hdr_i.index == (open_q ? next_q : '0))
`endif

endmodule
