// Equalizer framing definitions

package bhr_jeq_frame_pkg;

  import bhr_jeq_pkg::*;

  localparam int unsigned LANE_IDX_W = $clog2(LANES + 1);

  // Record of the framing pipeline, one per group or end record
  // The data symbols of a group are the lanes start to start + count - 1. A record with close
  // set closes the sector's output, and flags are those of the sector's closing beat. The
  // search results and the flags of an end record are the sector's report.
  typedef struct packed {
    jeq_hdr_t hdr;
    logic first;
    logic [TAG_W-1:0] tag;
    jeq_out_lanes_t out;
    logic [LANE_IDX_W-1:0] start;
    logic [LANE_IDX_W-1:0] count;
    logic [LANES-1:0] error_lanes;
    jeq_err_lanes_t err;
    logic close;
    jeq_flags_t flags;
    logic found;
    logic [SYMBOL_W-1:0] sync_pos;
    jeq_end_t end_state;
  } frame_rec_t;

  // Output beat of a sector, as it waits in the output queues
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0] tag;
    jeq_out_lanes_t data;
  } frame_beat_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0] tag;
    jeq_flags_t flags;
    logic [LANES-1:0] keep;
    jeq_out_lanes_t data;
  } frame_close_t;

endpackage
