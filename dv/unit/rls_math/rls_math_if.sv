// RLS arithmetic testbench signals

interface rls_math_if #(
    parameter int unsigned SIDE_W = 1
) (
    input logic clk_i
);

  import bhr_pkg::*;

  logic rst_ni;
  logic valid_i;
  bhr_rls_state_t state_i;
  logic signed [2:0][SAMPLE_W-1:0] samples_i;
  logic [FORGET_K_W-1:0] forget_k_i;
  bhr_rls_cfg_t cfg_i;
  logic [SIDE_W-1:0] side_i;
  logic valid_o;
  bhr_rls_state_t state_o;
  logic diverge_o;
  logic [SIDE_W-1:0] side_o;

endinterface
