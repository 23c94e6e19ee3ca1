// Equalizer testbench port bundle

interface bhr_jeq_tb_if (
    input logic clk_i
);

  import bhr_jeq_pkg::*;

  logic                    rst_ni;

  logic                    s_axis_tvalid;
  logic                    s_axis_tready;
  logic [   S_TDATA_W-1:0] s_axis_tdata;
  logic [       TAG_W-1:0] s_axis_tuser;
  logic                    s_axis_tlast;

  logic                    m_axis_tvalid;
  logic                    m_axis_tready;
  logic [   M_TDATA_W-1:0] m_axis_tdata;
  logic [       LANES-1:0] m_axis_tkeep;
  logic [   M_TUSER_W-1:0] m_axis_tuser;
  logic                    m_axis_tlast;

  logic [  APB_ADDR_W-1:0] paddr;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [             2:0] pprot;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pready;
  logic                    pslverr;

endinterface
