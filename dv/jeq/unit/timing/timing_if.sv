// Timing loop testbench signals

interface timing_if
  import bhr_jeq_pkg::*;
(
    input logic clk_i
);

  logic rst_ni;

  // Sample stream and slots
  logic s_valid;
  logic s_ready;
  logic [S_TDATA_W-1:0] s_data;
  logic [TAG_W-1:0] s_user;
  logic s_last;
  logic slot_free;
  logic [SLOT_W-1:0] slot_next;
  logic take;
  logic [SLOT_W-1:0] take_slot;
  logic [TAG_W-1:0] take_tag;
  logic lost;
  jeq_out_t [READERS-1:0][WINDOW_DEPTH-1:0] window;

  // Intake to timing
  jeq_sector_t head;
  logic head_valid;
  jeq_sector_t next;
  logic next_valid;
  logic pop;
  logic [READERS-1:0][WINDOW_ADDR_W-1:0] keep;

  // Configuration of the slots, read through the port
  jeq_cfg_t cfg_table[SLOTS];
  logic [SLOT_W-1:0] cfg_slot;
  jeq_cfg_t cfg;

  assign cfg = cfg_table[cfg_slot];

  // Placement records
  jeq_hdr_t place_hdr;
  jeq_instants_t [READERS-1:0] place_instants;
  jeq_end_t place_end;

  // Interpolator outputs
  jeq_hdr_t u_hdr[READERS];
  jeq_u_lanes_t u[READERS];
  jeq_end_t u_end[READERS];

  // Downstream pipeline
  jeq_hdr_t fir_hdr;
  jeq_y_lanes_t fir_y;
  jeq_decision_t dec;
  logic mark_valid;
  logic [SLOT_W-1:0] mark_slot;
  logic [GROUP_W-1:0] mark_group;

  // Internal state read by reference
  logic dut_active;
  logic dut_place;
  logic dut_finish;
  logic dut_start;
  logic [GROUP_W-1:0] dut_index;
  logic [POS_W-1:0] dut_base;
  logic dut_read;
  logic [4:0] dut_read_key;
  logic dut_jump_valid;

endinterface
