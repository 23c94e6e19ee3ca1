// Joint FIR and LMS test signals

interface jeq_fir_lms_if
  import bhr_jeq_pkg::*;
(
    input logic clk_i
);

  logic rst_ni;
  jeq_hdr_t hdr;
  jeq_u_lanes_t [READERS-1:0] u;
  jeq_end_t end_state;
  jeq_lms_err_t err;
  logic tap_write;
  logic [$clog2(TAPS_TOTAL)-1:0] tap_index;
  jeq_tap_t tap_value;
  logic tap_wait;
  logic take;
  logic [SLOT_W-1:0] take_slot;
  jeq_taps_t taps;
  logic [SLOT_W-1:0] cfg_slot;
  jeq_cfg_t cfg_table[SLOTS];
  jeq_hdr_t fir_hdr;
  jeq_y_lanes_t fir_y;
  jeq_out_lanes_t fir_out;
  jeq_end_t fir_end;

endinterface
