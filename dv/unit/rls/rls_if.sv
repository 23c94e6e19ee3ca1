// Adaptation pipeline testbench signals

interface rls_if (
    input logic clk_i
);

  import bhr_pkg::*;

  logic rst_ni;

  // Inputs
  logic cand_valid;
  bhr_cand_t cand;
  bhr_rls_cfg_t cfg;
  logic hold;
  logic [NPAT-1:0] select;
  logic [NPAT-1:0] dirty;
  bhr_owner_t [NPAT-1:0] owner;
  bhr_rls_state_t src_state;

  // Outputs
  logic src_read;
  logic [PAT_W:0] src_addr;
  logic wb_valid;
  logic [PAT_W-1:0] wb_pattern;
  logic [TAG_W-1:0] wb_tag;
  bhr_rls_state_t wb_state;
  logic inflight;
  logic end_valid;
  logic [TAG_W-1:0] end_tag;
  bhr_rls_ev_t ev;

  // Issue, observed inside the unit
  logic issue_valid;
  logic [PAT_W-1:0] issue_pattern;
  logic [TAG_W-1:0] issue_tag;
  logic [2:0][SAMPLE_W-1:0] issue_samples;
  logic [FORGET_K_W-1:0] issue_forget_k;

  // Inputs of the arithmetic, observed inside the unit
  logic math_valid;
  bhr_rls_state_t math_state;
  logic [2:0][SAMPLE_W-1:0] math_samples;
  logic [FORGET_K_W-1:0] math_forget_k;
  bhr_rls_cfg_t math_cfg;
  logic [PAT_W+TAG_W-1:0] math_side;

endinterface
