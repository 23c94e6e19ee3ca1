// Equalizer phase detectors and error queue

`include "bhr_assert.svh"

module bhr_jeq_pd
  import bhr_jeq_pkg::*;
#(
    // Errors in flight are at most D - 4 tracking groups plus a few acquisition groups.
    parameter  int unsigned QueueDepth = 32,
    localparam int unsigned KeyWidth   = $clog2(QueueDepth),
    // Each product stays below 2^22 because |d| <= 384, so the eight of a group fit PD_W bits.
    localparam int unsigned ErrorWidth = PD_W
) (
    input logic clk_i,
    input logic rst_ni, // verilator lint_off SYNCASYNCNET // also read by the assertions

    input logic                     active_i,
    input logic                     clear_i,
    input logic       [ SLOT_W-1:0] slot_i,
    input logic       [GROUP_W-1:0] acq_end_i,
    input jeq_ideal_t [        3:0] table_i,

    input jeq_hdr_t     fir_hdr_i,
    input jeq_y_lanes_t fir_y_i,

    input jeq_decision_t dec_i,

    input  logic                         read_i,
    input  logic        [  KeyWidth-1:0] read_key_i,
    output logic signed [ErrorWidth-1:0] read_error_o,
    output logic                         read_ready_o
);

  localparam int unsigned ProductWidth = YPD_W + IDEAL_W;
  localparam logic [GROUP_W-1:0] FirstAcquired = GROUP_W'(ZPS_APPLY);

  typedef logic signed [YPD_W-1:0] ypd_t;
  typedef logic signed [ProductWidth-1:0] product_t;

  `BHR_ASSERT_INIT(DepthPower_A, QueueDepth == (1 << KeyWidth))
  `BHR_ASSERT_INIT(DepthCovers_A, QueueDepth >= DELAY_TRK)
  `BHR_ASSERT_INIT(ErrorFits_A, ErrorWidth >= YPD_W + IDEAL_W + 2)

  function automatic ypd_t reduce(jeq_y_t y);
    return ypd_t'(y >>> (Y_W - YPD_W));
  endfunction

  // Preamble table entry for the signs of y[k-1] and y[k]
  function automatic jeq_ideal_t preamble(jeq_ideal_t [3:0] entries, logic earlier_positive,
                                          logic later_positive);
    return entries[{earlier_positive, later_positive}];
  endfunction

  // Keep the last two symbols of the previous group of each stream
  logic fir_take, dec_take;
  jeq_y_t [1:0] fir_prev_q;
  jeq_y_t dec_prev_y_q;
  jeq_ideal_t dec_prev_ideal_q;

  assign fir_take = active_i && fir_hdr_i.valid && !fir_hdr_i.last && fir_hdr_i.slot == slot_i;
  assign dec_take = active_i && dec_i.hdr.valid && !dec_i.hdr.last && dec_i.hdr.slot == slot_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fir_prev_q <= '0;
      dec_prev_y_q <= '0;
      dec_prev_ideal_q <= '0;
    end else begin
      if (fir_take) begin
        fir_prev_q <= {fir_y_i[LANES-1], fir_y_i[LANES-2]};
      end
      if (dec_take) begin
        dec_prev_y_q <= dec_i.y[LANES-1];
        dec_prev_ideal_q <= dec_i.ideal[LANES-1];
      end
    end
  end

  // Choose the detector of the group
  logic acq_group, trk_group;
  jeq_y_t [LANES:0] fir_seq;
  ypd_t [LANES:0] y_seq;
  jeq_ideal_t [LANES:0] d_seq;

  assign acq_group = fir_take && fir_hdr_i.index >= FirstAcquired && fir_hdr_i.index < acq_end_i;
  assign trk_group = dec_take && dec_i.decided && dec_i.hdr.index >= acq_end_i;
  assign fir_seq   = {fir_y_i, fir_prev_q[1]};

  always_comb begin
    if (trk_group) begin
      y_seq = {
        reduce(dec_i.y[3]),
        reduce(dec_i.y[2]),
        reduce(dec_i.y[1]),
        reduce(dec_i.y[0]),
        reduce(dec_prev_y_q)
      };
      d_seq = {dec_i.ideal, dec_prev_ideal_q};
    end else begin
      y_seq = {
        reduce(fir_y_i[3]),
        reduce(fir_y_i[2]),
        reduce(fir_y_i[1]),
        reduce(fir_y_i[0]),
        reduce(fir_prev_q[1])
      };
      d_seq[0] = preamble(table_i, !fir_prev_q[0][Y_W-1], !fir_prev_q[1][Y_W-1]);
      for (int lane = 0; lane < LANES; lane++) begin
        d_seq[lane+1] = preamble(table_i, !fir_seq[lane][Y_W-1], !fir_seq[lane+1][Y_W-1]);
      end
    end
  end

  // Form the products of each symbol's error
  product_t [LANES-1:0] early_q, late_q;
  logic product_valid_q;
  logic [GROUP_W-1:0] product_group_q;
  logic [SLOT_W-1:0] product_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      product_group_q <= '0;
      product_slot_q  <= '0;
    end else begin
      product_valid_q <= acq_group || trk_group;
      if (acq_group || trk_group) begin
        product_group_q <= trk_group ? dec_i.hdr.index : fir_hdr_i.index;
        product_slot_q  <= slot_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (acq_group || trk_group) begin
      for (int lane = 0; lane < LANES; lane++) begin
        early_q[lane] <= y_seq[lane] * d_seq[lane+1];
        late_q[lane]  <= y_seq[lane+1] * d_seq[lane];
      end
    end
  end

  // Sum the group's error into the queue
  logic signed [ErrorWidth-1:0] group_error;
  logic write;
  logic [KeyWidth-1:0] write_key;

  always_comb begin
    group_error = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      group_error = group_error + ErrorWidth'(early_q[lane]) - ErrorWidth'(late_q[lane]);
    end
  end

  assign write = product_valid_q && product_slot_q == slot_i && active_i && !clear_i;
  assign write_key = product_group_q[KeyWidth-1:0];

  typedef logic signed [ErrorWidth-1:0] error_t;
  error_t [QueueDepth-1:0] errors_q;
  logic   [QueueDepth-1:0] ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else if (clear_i) begin
      ready_q <= '0;
    end else begin
      if (read_i) begin
        ready_q[read_key_i] <= 1'b0;
      end
      if (write) begin
        ready_q[write_key] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      errors_q[write_key] <= group_error;
    end
  end

  assign read_error_o = errors_q[read_key_i];
  assign read_ready_o = ready_q[read_key_i];

  // Ignore the decided bits, outputs and end state of the decision records
  logic unused_fields;
  assign unused_fields = ^{
      dec_i.hdr.acq,
      dec_i.bits,
      dec_i.out,
      dec_i.end_state,
      product_group_q[GROUP_W-1:KeyWidth]
  };

  // Check the streams and the queue
  `BHR_ASSERT_KNOWN(FirValidKnown_A, fir_hdr_i.valid)
  `BHR_ASSERT_KNOWN(DecValidKnown_A, dec_i.hdr.valid)
  `BHR_ASSERT_KNOWN(ReadKnown_A, read_i)
  `BHR_ASSERT(FirKnown_A, fir_take |-> !$isunknown({fir_hdr_i, fir_y_i}))
  `BHR_ASSERT(DecKnown_A, dec_take |-> !$isunknown({dec_i.hdr, dec_i.decided, dec_i.y, dec_i.ideal}
                                                      ))
  `BHR_ASSERT(OneDetector_A, !(acq_group && trk_group))
  `BHR_ASSERT(ErrorArrived_A, read_i |-> read_ready_o)
  `BHR_ASSERT(NoOverwrite_A, write |-> !ready_q[write_key] || read_i && read_key_i == write_key)
  `BHR_ASSERT(NoReadOfWrite_A, read_i && write |-> read_key_i != write_key)
  `BHR_COVER(Acquired_C, acq_group)
  `BHR_COVER(Tracked_C, trk_group)

endmodule
