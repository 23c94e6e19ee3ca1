// Equalizer raw window proof harness

`include "bhr_assert.svh"

module bhr_jeq_window_check
  import bhr_jeq_pkg::*;
#(
    // Largest reader delay the sectors draw
    parameter int unsigned MaxDelay = 63,
    localparam int unsigned StampWidth = READERS * SAMPLE_W,
    localparam int unsigned Depth = SECTOR_QUEUE_DEPTH,
    localparam int unsigned FillWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic             s_valid_i,
    input logic [TAG_W-1:0] s_user_i,
    input logic             s_last_i,

    input logic              slot_free_i,
    input logic [SLOT_W-1:0] slot_next_i,

    input jeq_cfg_t cfg_i,

    input jeq_hdr_t      fir_hdr_i,
    input jeq_y_lanes_t  fir_y_i,
    input jeq_decision_t dec_i,

    input logic               mark_valid_i,
    input logic [ SLOT_W-1:0] mark_slot_i,
    input logic [GROUP_W-1:0] mark_group_i,

    output jeq_hdr_t       place_hdr_o,
    output logic           sector_start_o,
    output logic           read_oldest_o,
    output logic           read_newest_o,
    output logic     [3:0] clamp_ends_o
);

  // Follow the samples written, as the specification frames the sectors
  logic accept;
  logic first_q;
  logic drop_q;
  logic kept;
  logic [StampWidth-1:0] written_q;

  assign accept = s_valid_i && rst_ni;
  assign kept = accept && (first_q ? slot_free_i : !drop_q);
  assign sector_start_o = accept && first_q && slot_free_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q   <= 1'b1;
      drop_q    <= 1'b0;
      written_q <= '0;
    end else begin
      if (accept) begin
        first_q <= s_last_i;
        drop_q  <= first_q ? !slot_free_i : drop_q;
      end
      if (kept) begin
        written_q <= written_q + StampWidth'(LANES);
      end
    end
  end

  // Write each sample's number across the two readers, low byte in reader 1
  logic [S_TDATA_W-1:0] s_data;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [StampWidth-1:0] stamp;
      stamp = written_q + StampWidth'(lane);
      s_data[lane*SAMPLE_W+:SAMPLE_W] = stamp[SAMPLE_W-1:0];
      s_data[(LANES+lane)*SAMPLE_W+:SAMPLE_W] = stamp[StampWidth-1:SAMPLE_W];
    end
  end

  // Units under proof
  logic take;
  logic [SLOT_W-1:0] take_slot;
  logic [TAG_W-1:0] take_tag;
  logic lost;
  logic s_ready;
  jeq_sector_t head;
  logic head_valid;
  jeq_sector_t next;
  logic next_valid;
  logic pop;
  logic [READERS-1:0][WINDOW_ADDR_W-1:0] keep;
  jeq_out_t [READERS-1:0][WINDOW_DEPTH-1:0] window;
  logic [SLOT_W-1:0] cfg_slot;
  jeq_instants_t [READERS-1:0] instants;
  jeq_end_t place_end;

  bhr_jeq_intake u_intake (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .s_valid_i   (s_valid_i),
      .s_ready_o   (s_ready),
      .s_data_i    (s_data),
      .s_user_i    (s_user_i),
      .s_last_i    (s_last_i),
      .slot_free_i (slot_free_i),
      .slot_next_i (slot_next_i),
      .take_o      (take),
      .take_slot_o (take_slot),
      .take_tag_o  (take_tag),
      .lost_o      (lost),
      .head_o      (head),
      .head_valid_o(head_valid),
      .next_o      (next),
      .next_valid_o(next_valid),
      .pop_i       (pop),
      .keep_i      (keep),
      .window_o    (window)
  );

  bhr_jeq_timing_check u_timing_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .head_i          (head),
      .head_valid_i    (head_valid),
      .next_i          (next),
      .next_valid_i    (next_valid),
      .pop_o           (pop),
      .keep_o          (keep),
      .cfg_slot_o      (cfg_slot),
      .cfg_i           (cfg_i),
      .place_hdr_o     (place_hdr_o),
      .place_instants_o(instants),
      .place_end_o     (place_end),
      .fir_hdr_i       (fir_hdr_i),
      .fir_y_i         (fir_y_i),
      .dec_i           (dec_i),
      .mark_valid_i    (mark_valid_i),
      .mark_slot_i     (mark_slot_i),
      .mark_group_i    (mark_group_i),
      .advance_low_o   (clamp_ends_o[0]),
      .advance_high_o  (clamp_ends_o[1]),
      .freq_low_o      (clamp_ends_o[2]),
      .freq_high_o     (clamp_ends_o[3])
  );

  logic unused_outputs;
  assign unused_outputs = ^{s_ready, take, take_slot, take_tag, lost, cfg_slot, place_end};

  // Queue the number of each sector's first sample, oldest first
  logic [StampWidth-1:0] starts_q[Depth];
  logic [ FillWidth-1:0] fill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else begin
      fill_q <= fill_q - FillWidth'(pop) + FillWidth'(sector_start_o);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < Depth; entry++) begin
      if (pop && entry + 1 < Depth) begin
        starts_q[entry] <= starts_q[entry+1];
      end
      if (sector_start_o && FillWidth'(entry) == fill_q - FillWidth'(pop)) begin
        starts_q[entry] <= written_q;
      end
    end
  end

  // Keep the raw sample each placed instant means to read
  logic placed_q;
  logic [READERS-1:0][LANES-1:0][StampWidth-1:0] wanted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_q <= 1'b0;
    end else begin
      placed_q <= u_timing_check.u_timing.place;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int reader = 0; reader < READERS; reader++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        wanted_q[reader][lane] <= starts_q[0] +
            StampWidth'(u_timing_check.u_timing.tap_index[reader][lane]);
      end
    end
  end

  // Name the checks
  // Each tap at or after the sector's start must still hold the sample of its number, which
  // proves that it was written and not yet overwritten.
  logic placed_in_window;
  logic queue_named;

  always_comb begin
    placed_in_window = 1'b1;
    read_oldest_o = 1'b0;
    read_newest_o = 1'b0;
    for (int reader = 0; reader < READERS; reader++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int tap = 0; tap < INTERP_TAPS; tap++) begin
          logic [WINDOW_ADDR_W-1:0] address;
          logic [StampWidth-1:0] stamp;
          logic [StampWidth-1:0] age;
          address = instants[reader][lane].addr + WINDOW_ADDR_W'(tap);
          stamp = {window[1][address], window[0][address]};
          age = written_q - stamp;
          if (placed_q && tap >= int'(instants[reader][lane].zeros)) begin
            placed_in_window &= stamp == wanted_q[reader][lane] + StampWidth'(tap);
            read_oldest_o |= age >= StampWidth'(WINDOW_DEPTH / 2);
            read_newest_o |= age == StampWidth'(1);
          end
        end
      end
    end
  end

  assign queue_named = fill_q == FillWidth'({head_valid, next_valid} == 2'b11 ? 2 : head_valid) ||
      fill_q > FillWidth'(2);

`ifdef FORMAL
  // Start from reset
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (int'(cfg_i.r1_delay) <= MaxDelay);
      assume (int'(cfg_i.r2_delay) <= MaxDelay);
    end
  end

  // Check every placed tap against the window
  always_comb begin
    if (rst_ni) begin
      assert (placed_in_window);
      assert (queue_named);
    end
  end

  // Read a sample from the older half of the window, and the newest written
  always_comb begin
    if (rst_ni) begin
      cover (read_oldest_o);
      cover (read_newest_o);
    end
  end
`else
  `BHR_ASSERT(PlacedInWindow_A, placed_in_window)
  `BHR_ASSERT(QueueNamed_A, queue_named)
`endif

endmodule
