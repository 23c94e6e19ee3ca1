// Equalizer output queue

`include "bhr_assert.svh"

module bhr_jeq_frame_fifo #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,  // verilator lint_off SYNCASYNCNET // disable iff of the assertions samples the reset

    input logic             push_i,
    input logic [WIDTH-1:0] data_i,

    input  logic             pop_i,
    output logic             valid_o,
    output logic [WIDTH-1:0] data_o,
    output logic             full_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] write_ptr_d;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [PtrWidth-1:0] read_ptr_d;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;

  // Step pointers and level
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d  = read_ptr_q;
    count_d     = count_q;
    if (push_i) begin
      write_ptr_d = (write_ptr_q == PtrWidth'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      count_d     = count_d + 1'b1;
    end
    if (pop_i) begin
      read_ptr_d = (read_ptr_q == PtrWidth'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      count_d    = count_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q  <= read_ptr_d;
      count_q     <= count_d;
    end
  end

  // Store entries
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[write_ptr_q] <= data_i;
    end
  end

  assign valid_o = (count_q != '0);
  assign full_o  = (count_q == CountWidth'(DEPTH));
  assign data_o  = mem_q[read_ptr_q];

  // Check bounds
  `BHR_ASSERT_INIT(DepthPositive_A, DEPTH > 0)
  `BHR_ASSERT_KNOWN(PushKnown_A, push_i)
  `BHR_ASSERT_KNOWN(PopKnown_A, pop_i)
  `BHR_ASSERT(NoPushWhenFull_A, push_i |-> !full_o)
  `BHR_ASSERT(NoPopWhenEmpty_A, pop_i |-> valid_o)
  `BHR_ASSERT(LevelInRange_A, count_q <= CountWidth'(DEPTH))
  `BHR_ASSERT(PointersInRange_A, int'(write_ptr_q) < int'(DEPTH) && int'(read_ptr_q) < int'(DEPTH))
  `BHR_ASSERT(LevelMatchesPointers_A,
              (int'(count_q) - int'(write_ptr_q) + int'(read_ptr_q)) % int'(DEPTH) == 0)
  `BHR_COVER(Full_C, full_o)

endmodule
