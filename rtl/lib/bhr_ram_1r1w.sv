// 1R1W RAM wrapper

`include "bhr_assert.svh"

module bhr_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,

    input logic                 we_i,
    input logic [AddrWidth-1:0] waddr_i,
    input logic [    WIDTH-1:0] wdata_i,

    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    WIDTH-1:0] rdata_o
);

  // Place arrays above this size in register-file macros
  localparam int unsigned MaxRegisterBits = 4096;
  localparam int unsigned MacroDepth = 64;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrWidth = 6;

  if (DEPTH * WIDTH > MaxRegisterBits) begin : g_macro
    localparam int unsigned NumTiles = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PaddedWidth = NumTiles * MacroWidth;

    logic [PaddedWidth-1:0] wdata_padded;
    logic [PaddedWidth-1:0] rdata_padded;

    if (DEPTH != MacroDepth) begin : g_depth_check
      $error(
          "bhr_ram_1r1w: %0d x %0d bits needs macros, which hold exactly %0d words",
          DEPTH,
          WIDTH,
          MacroDepth
      );
    end

    // Pad the last tile with zeros
    assign wdata_padded = PaddedWidth'(wdata_i);

    // Tile the macros across the width
    for (genvar tile = 0; tile < NumTiles; tile++) begin : g_tile
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (MacroAddrWidth'(raddr_i)),
          .rdata_out(rdata_padded[tile*MacroWidth+:MacroWidth]),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (MacroAddrWidth'(waddr_i)),
          .wdata_in (wdata_padded[tile*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end

    assign rdata_o = rdata_padded[WIDTH-1:0];

  end else begin : g_registers
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Write on we_i
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // Read on re_i, hold the output while idle
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // Check control inputs
  // The wrapper has no reset, so these checks run from the first clock edge.
  `BHR_ASSERT_KNOWN(WriteEnableKnown_A, we_i, clk_i, 1'b1)
  `BHR_ASSERT_KNOWN(ReadEnableKnown_A, re_i, clk_i, 1'b1)
  `BHR_ASSERT(WriteAddressKnown_A, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)
  `BHR_ASSERT(ReadAddressKnown_A, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)

  // Check the address range of a partly used array
  if (DEPTH < (1 << AddrWidth)) begin : g_range_check
    `BHR_ASSERT(WriteAddressRange_A, we_i |-> waddr_i < AddrWidth'(DEPTH), clk_i, 1'b1)
    `BHR_ASSERT(ReadAddressRange_A, re_i |-> raddr_i < AddrWidth'(DEPTH), clk_i, 1'b1)
  end

  // Forbid a read and a write of one address in one cycle
  `BHR_ASSERT(ReadWriteCollision_A, !(we_i && re_i && waddr_i == raddr_i), clk_i, 1'b1)

endmodule
