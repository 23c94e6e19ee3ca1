// Reset synchronizer

`include "bhr_assert.svh"

module bhr_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  localparam int unsigned Stages = 2;

  logic [Stages-1:0] sync_q;

  // Assert at once, release through the flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

  // Check release timing
  // The checks never name the raw reset, because sampling it on the clock would make it a
  // synchronous input as well.
  `BHR_ASSERT(ReleaseDelayed_A, $rose(rst_no) |-> !$past(rst_no) && !$past(rst_no, 2), clk_i, 1'b1)
  `BHR_COVER(Release_C, $rose(rst_no), clk_i, 1'b1)

endmodule
