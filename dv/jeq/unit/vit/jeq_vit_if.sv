// Tentative Viterbi test signals

interface jeq_vit_if
  import bhr_jeq_pkg::*;
(
    input logic clk_i
);

  logic rst_ni;
  jeq_hdr_t hdr;
  jeq_y_lanes_t y;
  jeq_out_lanes_t out;
  jeq_end_t end_state;
  logic [SLOT_W-1:0] cfg_slot;
  jeq_cfg_t cfg_table[SLOTS];
  jeq_decision_t decision;

endinterface
