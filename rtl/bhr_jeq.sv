// bihamr-DDNP equalizer top level

`include "bhr_assert.svh"

module bhr_jeq
  import bhr_jeq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                 s_axis_tvalid_i,
    output logic                 s_axis_tready_o,
    input  logic [S_TDATA_W-1:0] s_axis_tdata_i,
    input  logic [    TAG_W-1:0] s_axis_tuser_i,
    input  logic                 s_axis_tlast_i,

    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
    output logic [M_TDATA_W-1:0] m_axis_tdata_o,
    output logic [    LANES-1:0] m_axis_tkeep_o,
    output logic [M_TUSER_W-1:0] m_axis_tuser_o,
    output logic                 m_axis_tlast_o,

    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o
);

  logic rst_n;

  // Synchronize the reset release
  bhr_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  assign s_axis_tready_o = rst_n;
  assign pready_o = rst_n;

  // Outputs until the units are connected
  assign m_axis_tvalid_o = 1'b0;
  assign m_axis_tdata_o = '0;
  assign m_axis_tkeep_o = '0;
  assign m_axis_tuser_o = '0;
  assign m_axis_tlast_o = 1'b0;
  assign prdata_o = '0;
  assign pslverr_o = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{s_axis_tvalid_i, s_axis_tdata_i, s_axis_tuser_i, s_axis_tlast_i,
                           m_axis_tready_i, paddr_i, psel_i, penable_i, pwrite_i, pwdata_i,
                           pstrb_i, pprot_i};

endmodule
