// Sector status queue

`include "bhr_assert.svh"

module bhr_coef_status
  import bhr_pkg::*;
#(
    localparam int unsigned LevelW = $clog2(STATUS_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                     push_i,
    input  bhr_status_t              status_i,
    input  logic        [LIVE_W-1:0] wait_i,
    output logic                     full_o,

    input logic             end_valid_i,
    input logic [TAG_W-1:0] end_tag_i,

    output logic        head_valid_o,
    output logic        head_waits_o,
    output bhr_status_t head_o,
    input  logic        pop_i,

    output logic [LevelW-1:0] level_o
);

  bhr_status_t              entry_q [STATUS_DEPTH];
  bhr_status_t              entry_d [STATUS_DEPTH];
  logic        [LIVE_W-1:0] wait_q  [STATUS_DEPTH];
  logic        [LIVE_W-1:0] wait_d  [STATUS_DEPTH];
  logic        [LIVE_W-1:0] wait_now[STATUS_DEPTH];
  logic        [LevelW-1:0] level_q;
  logic        [LevelW-1:0] level_d;
  logic        [LevelW-1:0] fill;

  // Count down the sectors each queued status still waits for
  always_comb begin
    for (int unsigned slot = 0; slot < STATUS_DEPTH; slot++) begin
      wait_now[slot] = wait_q[slot];
      if (end_valid_i && entry_q[slot].tag == end_tag_i && wait_q[slot] != '0) begin
        wait_now[slot] = wait_q[slot] - 1'b1;
      end
    end
  end

  // Shift on pop so that the head always sits in entry 0
  always_comb begin
    fill = pop_i ? level_q - 1'b1 : level_q;
    level_d = push_i ? fill + 1'b1 : fill;
    for (int unsigned slot = 0; slot < STATUS_DEPTH; slot++) begin
      if (pop_i && slot + 1 < STATUS_DEPTH) begin
        entry_d[slot] = entry_q[slot+1];
        wait_d[slot]  = wait_now[slot+1];
      end else begin
        entry_d[slot] = entry_q[slot];
        wait_d[slot]  = wait_now[slot];
      end
      if (push_i && LevelW'(slot) == fill) begin
        entry_d[slot] = status_i;
        wait_d[slot]  = wait_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      level_q <= level_d;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
    wait_q  <= wait_d;
  end

  assign full_o = level_q == LevelW'(STATUS_DEPTH);
  assign head_valid_o = level_q != '0;
  assign head_waits_o = wait_q[0] != '0;
  assign head_o = entry_q[0];
  assign level_o = level_q;

  // Check the queue bounds
  `BHR_ASSERT_KNOWN(PushKnown_A, push_i)
  `BHR_ASSERT_KNOWN(PopKnown_A, pop_i)
  `BHR_ASSERT_KNOWN(EndKnown_A, end_valid_i)
  `BHR_ASSERT(NoOverflow_A, push_i |-> !full_o)
  `BHR_ASSERT(NoUnderflow_A, pop_i |-> head_valid_o)
  `BHR_ASSERT(PopOnlyAfterWait_A, pop_i |-> !head_waits_o)
  `BHR_ASSERT(LevelInRange_A, level_q <= LevelW'(STATUS_DEPTH))
  `BHR_ASSERT_KNOWN(HeadKnown_A, head_valid_o ? {head_o, wait_q[0]} : '0)

endmodule
