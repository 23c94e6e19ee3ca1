// Decision records taken by the phase detectors

module m065_taken
  import bhr_jeq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input jeq_sector_t                head_i,
    input logic                       head_valid_i,
    input jeq_sector_t                next_i,
    input logic                       next_valid_i,
    input jeq_cfg_t                   cfg_i,
    input jeq_hdr_t                   fir_hdr_i,
    input jeq_y_lanes_t               fir_y_i,
    input logic                       mark_valid_i,
    input logic         [ SLOT_W-1:0] mark_slot_i,
    input logic         [GROUP_W-1:0] mark_group_i,
    input logic                       emit_i,
    input logic                       decided_i
);

  localparam int unsigned Depth = 16;
  localparam int unsigned InFlight = 15;

  logic pop;
  logic [READERS-1:0][WINDOW_ADDR_W-1:0] keep;
  logic [SLOT_W-1:0] cfg_slot;
  jeq_hdr_t place_hdr;
  jeq_instants_t [READERS-1:0] place_instants;
  jeq_end_t place_end;
  jeq_decision_t decision;

  // Timing unit, whose detectors, zero-phase start and test of held samples the script cuts
  // out, so that groups may be placed at any rate
  bhr_jeq_timing u_timing (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .head_i          (head_i),
      .head_valid_i    (head_valid_i),
      .next_i          (next_i),
      .next_valid_i    (next_valid_i),
      .pop_o           (pop),
      .keep_o          (keep),
      .cfg_slot_o      (cfg_slot),
      .cfg_i           (cfg_i),
      .place_hdr_o     (place_hdr),
      .place_instants_o(place_instants),
      .place_end_o     (place_end),
      .fir_hdr_i       (fir_hdr_i),
      .fir_y_i         (fir_y_i),
      .dec_i           (decision),
      .mark_valid_i    (mark_valid_i),
      .mark_slot_i     (mark_slot_i),
      .mark_group_i    (mark_group_i)
  );

  // Records from the placement to the phase detectors, oldest first
  // The interpolator, the FIR and the Viterbi are modelled as one queue that may release its
  // oldest record in any cycle after it was placed.
  logic [Depth-1:0] flight_last_q;
  logic [Depth-1:0][SLOT_W-1:0] flight_slot_q;
  logic [4:0] flight_count_q;
  logic placing;
  logic leaving;

  assign placing = u_timing.place || u_timing.finish;
  assign leaving = emit_i && flight_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_count_q <= '0;
    end else begin
      flight_count_q <= flight_count_q + 5'(placing) - 5'(leaving);
    end
  end

  always_ff @(posedge clk_i) begin
    logic [Depth-1:0] last;
    logic [Depth-1:0][SLOT_W-1:0] slot;
    logic [4:0] count;
    last  = flight_last_q;
    slot  = flight_slot_q;
    count = flight_count_q;
    if (leaving) begin
      last  = last >> 1;
      slot  = slot >> SLOT_W;
      count = count - 1'b1;
    end
    if (placing) begin
      last[count] = u_timing.finish;
      slot[count] = u_timing.cur_q.slot;
    end
    flight_last_q <= last;
    flight_slot_q <= slot;
  end

  always_comb begin
    decision = '0;
    decision.hdr.valid = leaving;
    decision.hdr.last = flight_last_q[0];
    decision.hdr.slot = flight_slot_q[0];
    decision.decided = decided_i;
  end

  // End record of the oldest record's sector in flight, and records of the slot that starts
  logic end_behind;
  logic slot_in_flight;

  always_comb begin
    end_behind = 1'b0;
    slot_in_flight = placing && u_timing.cur_q.slot == u_timing.new_sector.slot;
    for (int entry = 0; entry < Depth; entry++) begin
      if (5'(entry) < flight_count_q) begin
        if (entry > 0 && flight_last_q[entry] && flight_slot_q[entry] == flight_slot_q[0]) begin
          end_behind = 1'b1;
        end
        if (flight_slot_q[entry] == u_timing.new_sector.slot) begin
          slot_in_flight = 1'b1;
        end
      end
    end
  end

  // Record taken by the phase detectors
  logic taken;

  assign taken = u_timing.active_q && decision.hdr.valid && !decision.hdr.last &&
      decision.hdr.slot == u_timing.cur_q.slot;

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    // Start in reset
    if (first_q) assume (!rst_ni);

    // At most 15 records are in flight: one in the placement register, five in the
    // interpolator and FIR stages (task delay), eight in the Viterbi queue and one in its output
    // register (task flow).
    assume (flight_count_q <= 5'(InFlight));

    // The Viterbi releases an undecided group only while its sector's end record waits behind
    // it in the queue (task flow).
    if (leaving && !flight_last_q[0] && !decided_i) assume (end_behind);

    // A sector holds its slot from its first beat until its groups and its end record have
    // passed the block (Equalizer interface specification, sections Lost sectors and Flow
    // control), so a sector starts only when no record of its slot is in flight.
    if (u_timing.start) assume (!slot_in_flight);

    if (rst_ni && !first_q) assert (!taken || decision.decided);
  end

endmodule
