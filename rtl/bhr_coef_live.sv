// Live sectors per tag

`include "bhr_assert.svh"

module bhr_coef_live
  import bhr_pkg::*;
#(
    localparam int unsigned Tags = 2 ** TAG_W
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             start_valid_i,
    input logic [TAG_W-1:0] start_tag_i,
    input logic             end_valid_i,
    input logic [TAG_W-1:0] end_tag_i,

    input  logic [ TAG_W-1:0] query_tag_i,
    output logic [LIVE_W-1:0] query_wait_o,

    output logic any_o
);

  localparam logic [LIVE_W-1:0] LiveMax = '1;

  logic [LIVE_W-1:0] live_q  [Tags];
  logic [LIVE_W-1:0] live_d  [Tags];
  logic [  Tags-1:0] nonzero;

  // Count starts up and ends down
  always_comb begin
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      live_d[tag] = live_q[tag];
      if (start_valid_i && start_tag_i == TAG_W'(tag)) begin
        live_d[tag] = live_d[tag] + 1'b1;
      end
      if (end_valid_i && end_tag_i == TAG_W'(tag)) begin
        live_d[tag] = live_d[tag] - 1'b1;
      end
      nonzero[tag] = live_q[tag] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        live_q[tag] <= '0;
      end
    end else begin
      live_q <= live_d;
    end
  end

  // Give the sectors a status accepted now must wait for
  // A sector that ends in the cycle of acceptance is not waited for.
  always_comb begin
    query_wait_o = live_q[query_tag_i];
    if (end_valid_i && end_tag_i == query_tag_i) begin
      query_wait_o = query_wait_o - 1'b1;
    end
  end

  assign any_o = |nonzero;

  // Check the counts
  `BHR_ASSERT_KNOWN(StartKnown_A, start_valid_i)
  `BHR_ASSERT_KNOWN(EndKnown_A, end_valid_i)
  `BHR_ASSERT(
      NoLiveOverflow_A,
      start_valid_i && !(end_valid_i && end_tag_i == start_tag_i) |-> live_q[start_tag_i] != LiveMax)
  `BHR_ASSERT(NoLiveUnderflow_A, end_valid_i |-> live_q[end_tag_i] != '0)

`ifndef SYNTHESIS
  // Check that sectors end in the order they started, which the wait counts rely on
  localparam int unsigned OrderDepth = 32;
  localparam int unsigned OrderW = $clog2(OrderDepth);

  logic [ TAG_W-1:0] order_tag_q  [OrderDepth];
  logic [OrderW-1:0] order_head_q;
  logic [OrderW-1:0] order_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_head_q <= '0;
      order_tail_q <= '0;
    end else begin
      if (start_valid_i) begin
        order_tag_q[order_tail_q] <= start_tag_i;
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (end_valid_i) begin
        order_head_q <= order_head_q + 1'b1;
      end
    end
  end

  `BHR_ASSERT(
      EndsInStartOrder_A,
      end_valid_i |-> order_head_q != order_tail_q && order_tag_q[order_head_q] == end_tag_i)
  `BHR_ASSERT(OrderRoom_A, start_valid_i |-> order_tail_q + 1'b1 != order_head_q)
`endif

endmodule
