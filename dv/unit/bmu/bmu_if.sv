// Branch metric unit testbench signals

interface bmu_if (
    input logic clk_i
);

  import bhr_pkg::*;

  logic rst_ni;
  bhr_rec_t rec;
  logic parity;
  bhr_snap_t snap[2];
  logic [NPAT-1:0][GAMMA_W-1:0] gamma;
  logic signed [GAMMA_W:0] apri;
  logic [NPAT-1:0][GAMMA_W-1:0] reduced_gamma;
  logic signed [GAMMA_W:0] reduced_apri;

endinterface
