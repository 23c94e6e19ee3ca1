// Detection lane testbench signals

interface lane_if (
    input logic clk_i
);

  import bhr_pkg::*;

  logic rst_ni;
  logic slot_start;
  bhr_slot_t slot;
  bhr_rec_t [NSTREAM-1:0] rec;
  bhr_snap_t snap[2];
  logic win_valid;
  bhr_win_t win;
  logic llr_valid;
  logic [WIN_IDX_W-1:0] llr_idx;
  bhr_llr_t llr;

endinterface
