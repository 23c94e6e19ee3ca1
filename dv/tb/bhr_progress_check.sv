// Output latency check

module bhr_progress_check #(
    // Cycles from an accepted beat to its output beat
    parameter int unsigned LatencyLimit = 320,
    // Beats and sectors that can be inside the block at once, far above what it holds
    parameter int unsigned Depth = 8192
) (
    input logic clk_i,
    input logic rst_ni,
    input logic s_axis_tvalid_i,
    input logic s_axis_tready_o,
    input logic s_axis_tlast_i,
    input logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    input logic init_busy
);

  // The limit holds for a beat while the output has been ready in every cycle since the block
  // last held no beat, and the input has been offered in every cycle from the beat to the end of
  // its sector. A beat that missed either is excused, and so is a beat whose sector an
  // initialization pass held, since the pass refuses input by design. Beats leave in order, so
  // every beat is checked while it is the oldest one inside.
  longint cycle_q;
  longint accepted_q[Depth];
  longint sector_of_q[Depth];
  longint starved_to_q[Depth];
  longint in_count_q;
  longint out_count_q;
  longint sector_q;
  logic open_q;
  longint ready_from_q;
  logic stalled_q;
  longint longest_q;
  longint checked_q;
  longint total_q;

  logic accept;
  logic transfer;
  logic pending;
  logic excused;
  longint age;
  logic late;

  assign accept   = s_axis_tvalid_i && s_axis_tready_o;
  assign transfer = m_axis_tvalid_o && m_axis_tready_i;
  assign pending  = out_count_q < in_count_q;

  always_comb begin
    longint sector;
    sector = sector_of_q[out_count_q%Depth];
    age = pending ? cycle_q - accepted_q[out_count_q%Depth] : 0;
    excused = out_count_q < ready_from_q || out_count_q < starved_to_q[sector%Depth];
    late = pending && !excused && age > longint'(LatencyLimit);
  end

  // Record each beat and the input and output stalls that excuse it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= 0;
      in_count_q <= 0;
      out_count_q <= 0;
      ready_from_q <= 0;
      stalled_q <= 1'b0;
      open_q <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (accept) begin
        accepted_q[in_count_q%Depth] <= cycle_q;
        sector_of_q[in_count_q%Depth] <= sector_q;
        in_count_q <= in_count_q + 1;
        if (!open_q) begin
          starved_to_q[sector_q%Depth] <= 0;
        end
        open_q <= !s_axis_tlast_i;
        if (s_axis_tlast_i) begin
          sector_q <= sector_q + 1;
        end
      end
      if (open_q && (!s_axis_tvalid_i || init_busy)) begin
        starved_to_q[sector_q%Depth] <= in_count_q;
      end
      if (transfer) begin
        out_count_q <= out_count_q + 1;
      end
      // Excuse the beats that arrive behind the backlog of a stall, until the block has emptied
      if (!m_axis_tready_i || stalled_q && pending) begin
        ready_from_q <= in_count_q + longint'(accept);
      end
      stalled_q <= !m_axis_tready_i || stalled_q && pending;
    end
  end

  // Keep the longest latency of a checked beat, across resets
  always_ff @(posedge clk_i) begin
    if (rst_ni && accept) begin
      total_q <= total_q + 1;
    end
    if (rst_ni && transfer && pending && !excused) begin
      checked_q <= checked_q + 1;
      if (age > longest_q) begin
        longest_q <= age;
      end
    end
  end

  final begin
    $display("Progress check: %0d of %0d beats held to %0d cycles, the longest took %0d",
             checked_q, total_q, LatencyLimit, longest_q);
  end

  LatencyBound_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !late)
  else
    $error(
        "beat %0d, accepted in cycle %0d, is still inside %0d cycles later",
        out_count_q,
        accepted_q[out_count_q%Depth],
        age
    );

  InsideBound_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_count_q - out_count_q < longint'(Depth))
  else $error("more than %0d beats inside", Depth);

  OutputFollowsInput_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) transfer |-> pending)
  else $error("an output beat with no input beat");

endmodule
