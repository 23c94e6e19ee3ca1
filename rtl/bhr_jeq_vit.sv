// Equalizer tentative Viterbi

`include "bhr_assert.svh"

module bhr_jeq_vit
  import bhr_jeq_pkg::*;
(
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Filtered groups
    input jeq_hdr_t hdr_i,
    input jeq_y_lanes_t y_i,
    input jeq_out_lanes_t out_i,
    input jeq_end_t end_i,

    // Sector configuration of the input record's slot
    output logic [SLOT_W-1:0] cfg_slot_o,
    // verilator lint_off UNUSEDSIGNAL // only the target taps
    input jeq_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    output jeq_decision_t decision_o
);

  localparam int unsigned Pairs = STATES * (STATES - 1) / 2;
  localparam int unsigned GapWidth = BRANCH_W + 1;
  // Stages from the input to the metric loop, and to the decisions it gives
  localparam int unsigned LoopStage = 2;
  localparam int unsigned DecideStage = LoopStage + 1;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned QueueAddrWidth = $clog2(QueueDepth);
  localparam int unsigned PayloadWidth = LANES * (Y_W + SAMPLE_W);

  typedef logic [QueueAddrWidth-1:0] queue_ptr_t;

  // Record of the delay line, from the input to its decisions
  typedef struct packed {
    jeq_hdr_t hdr;
    logic [PayloadWidth-1:0] payload;
  } record_t;

  // Control beside the branch and metric pipeline
  typedef struct packed {
    logic group;
    logic start;
    logic decides;
    logic ends;
    queue_ptr_t decided_ptr;
    logic signed [SAMPLE_W-1:0] g0;
    logic signed [SAMPLE_W-1:0] g1;
    logic signed [SAMPLE_W-1:0] g2;
  } control_t;

  logic in_group;
  logic in_end;

  assign in_group = hdr_i.valid && !hdr_i.last;
  assign in_end = hdr_i.valid && hdr_i.last;

  // Read the target of the record's slot
  assign cfg_slot_o = hdr_i.slot;

  // Branch costs
  logic [STATES-1:0][STATES-1:0][BRANCH_W-1:0] branch;
  logic [STATES-1:0][STATES-1:0][1:0] path;
  logic [STATES-1:0][Pairs-1:0][GapWidth-1:0] gap;
  logic [STATES-1:0][Pairs-1:0] start_beats;

  bhr_jeq_vit_branch u_branch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (in_group),
      .y_i          (y_i),
      .g0_i         (cfg_i.g0),
      .g1_i         (cfg_i.g1),
      .g2_i         (cfg_i.g2),
      .branch_o     (branch),
      .path_o       (path),
      .gap_o        (gap),
      .start_beats_o(start_beats)
  );

  // Queue of records waiting for their decisions
  // Every record enters at the input. A group of index 4 or more decides the group four entries
  // before it, because a sector's groups are contiguous in the queue.
  record_t queue_q[QueueDepth];
  logic [QueueDepth-1:0] ready_q;
  logic [QueueDepth-1:0][LANES-1:0] bits_q;
  jeq_ideal_lanes_t ideal_q[QueueDepth];
  queue_ptr_t write_ptr_q;
  queue_ptr_t read_ptr_q;
  logic [QueueAddrWidth:0] count_q;
  logic [QueueAddrWidth:0] ended_q;

  // Control pipeline
  control_t control_d;
  control_t [DecideStage:1] control_q;
  logic [DecideStage:1] control_valid_q;

  always_comb begin
    control_d.group = in_group;
    control_d.start = hdr_i.index == '0;
    control_d.decides = hdr_i.index >= GROUP_W'(DECISION_GROUPS);
    control_d.ends = in_end;
    control_d.decided_ptr = write_ptr_q - queue_ptr_t'(DECISION_GROUPS);
    control_d.g0 = cfg_i.g0;
    control_d.g1 = cfg_i.g1;
    control_d.g2 = cfg_i.g2;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_valid_q <= '0;
    end else begin
      control_valid_q <= {control_valid_q[DecideStage-1:1], hdr_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    control_q <= {control_q[DecideStage-1:1], control_d};
  end

  // Metric loop and survivors
  // verilator lint_off UNUSEDSIGNAL // each stage reads its own fields
  control_t loop;
  control_t decide;
  // verilator lint_on UNUSEDSIGNAL
  logic step;
  logic [STATES-1:0][STATES-1:0] winner;
  // verilator lint_off UNUSEDSIGNAL // the metrics are for the proofs
  logic [STATES-1:0][METRIC_W-1:0] metric;
  // verilator lint_on UNUSEDSIGNAL
  logic [SURV_W-1:0] survivor;

  assign loop = control_q[LoopStage];
  assign step = control_valid_q[LoopStage] && loop.group;

  bhr_jeq_vit_acs u_acs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .step_i       (step),
      .start_i      (loop.start),
      .branch_i     (branch),
      .gap_i        (gap),
      .start_beats_i(start_beats),
      .winner_o     (winner),
      .metric_o     (metric)
  );

  bhr_jeq_vit_surv u_surv (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .step_i    (step),
      .start_i   (loop.start),
      .winner_i  (winner),
      .path_i    (path),
      .survivor_o(survivor)
  );

  // Decisions of the group four groups back, and their ideal values
  logic decide_now;
  logic end_passed;
  logic [LANES-1:0] decided_bits;
  jeq_ideal_lanes_t decided_ideal;

  assign decide = control_q[DecideStage];
  assign decide_now = control_valid_q[DecideStage] && decide.group && decide.decides;
  // Count an end record as passed when it reaches the loop, one stage ahead of the decisions
  // Every group of its sector has stepped by then, and the last decision is written in that
  // cycle at the latest, so the flush can start in the next. Starting a cycle later would make
  // the next sector's first decision wait behind the end record.
  assign end_passed = control_valid_q[LoopStage] && loop.ends;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [2:0] pattern;
      pattern = survivor[SURV_W-1-lane-:3];
      decided_bits[lane] = pattern[0];
      decided_ideal[lane] = (pattern[0] ? IDEAL_W'(decide.g0) : -IDEAL_W'(decide.g0)) +
          (pattern[1] ? IDEAL_W'(decide.g1) : -IDEAL_W'(decide.g1)) +
          (pattern[2] ? IDEAL_W'(decide.g2) : -IDEAL_W'(decide.g2));
    end
  end

  // Release the oldest record when it is decided or its sector's end has passed the loop
  // End records pass in order, so a passed end record in the queue is the head's own. A group
  // still undecided then is one of the sector's last four, because every decision of the sector
  // has been written by the time its end passes.
  record_t head;
  logic head_group;
  logic head_now;
  logic head_ready;
  logic release_head;

  assign head = queue_q[read_ptr_q];
  assign head_group = !head.hdr.last;
  assign head_now = decide_now && decide.decided_ptr == read_ptr_q;
  assign head_ready = ready_q[read_ptr_q] || head_now || ended_q != '0;
  assign release_head = count_q != '0 && head_ready;

  // Write, decide and release
  always_ff @(posedge clk_i) begin
    if (hdr_i.valid) begin
      queue_q[write_ptr_q].hdr <= hdr_i;
      queue_q[write_ptr_q].payload <= in_end ? PayloadWidth'(end_i) : {y_i, out_i};
    end
    if (decide_now) begin
      bits_q[decide.decided_ptr]  <= decided_bits;
      ideal_q[decide.decided_ptr] <= decided_ideal;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      ended_q <= '0;
    end else begin
      if (hdr_i.valid) begin
        ready_q[write_ptr_q] <= 1'b0;
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (decide_now) begin
        ready_q[decide.decided_ptr] <= 1'b1;
      end
      if (release_head) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + (QueueAddrWidth + 1)'(hdr_i.valid) - (QueueAddrWidth + 1)'(release_head);
      ended_q <= ended_q + (QueueAddrWidth + 1)'(end_passed) -
          (QueueAddrWidth + 1)'(release_head && !head_group);
    end
  end

  // Output register
  jeq_decision_t decision_d;
  jeq_decision_t decision_q;
  logic head_decided;

  assign head_decided = head_group && (ready_q[read_ptr_q] || head_now);

  always_comb begin
    decision_d = '0;
    decision_d.hdr = head.hdr;
    decision_d.hdr.valid = release_head;
    decision_d.decided = head_decided;
    if (head_decided) begin
      decision_d.bits  = ready_q[read_ptr_q] ? bits_q[read_ptr_q] : decided_bits;
      decision_d.ideal = ready_q[read_ptr_q] ? ideal_q[read_ptr_q] : decided_ideal;
    end
    if (head_group) begin
      {decision_d.y, decision_d.out} = head.payload;
    end else begin
      decision_d.end_state = jeq_end_t'(head.payload);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_q <= '0;
    end else begin
      decision_q <= decision_d;
    end
  end

  assign decision_o = decision_q;

  // Check the input stream
  `BHR_ASSERT_KNOWN(InputValidKnown_A, hdr_i.valid)
  `BHR_ASSERT(InputKnown_A, hdr_i.valid |-> !$isunknown({hdr_i, in_group ? {y_i, out_i} : '0}))
  `BHR_ASSERT(TargetKnown_A, in_group |-> !$isunknown({cfg_i.g0, cfg_i.g1, cfg_i.g2}))

  // Check the queue never overflows, and that a decision lands on a waiting group of its sector
  `BHR_ASSERT(QueueRoom_A,
              hdr_i.valid |-> count_q < (QueueAddrWidth + 1)'(QueueDepth) || release_head)
  `BHR_ASSERT(DecisionTarget_A,
              decide_now |-> !ready_q[decide.decided_ptr] && !queue_q[decide.decided_ptr].hdr.last)
  `BHR_ASSERT(EndedWithinQueue_A, ended_q <= count_q)

`ifndef SYNTHESIS
  // Check that records leave in order of group, and each sector's end after its groups
  logic [SLOT_W-1:0] out_slot_q;
  logic [GROUP_W-1:0] out_next_q;
  logic out_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q <= 1'b0;
      out_slot_q <= '0;
      out_next_q <= '0;
    end else if (decision_q.hdr.valid) begin
      out_slot_q <= decision_q.hdr.slot;
      out_open_q <= !decision_q.hdr.last;
      out_next_q <= decision_q.hdr.index + 1'b1;
    end
  end

  logic out_continues;
  assign out_continues = decision_q.hdr.slot == out_slot_q && decision_q.hdr.index == out_next_q;

  `BHR_ASSERT(OutputInOrder_A, decision_q.hdr.valid && out_open_q |-> out_continues)
  `BHR_ASSERT(
      OutputStartsSector_A,
      decision_q.hdr.valid && !out_open_q && !decision_q.hdr.last |-> decision_q.hdr.index == '0)
  `BHR_ASSERT(DecidedAreGroups_A,
              decision_q.hdr.valid && decision_q.decided |-> !decision_q.hdr.last)
  logic [GROUP_W-1:0] decided_index;
  logic [GROUP_W-1:0] deciding_index;
  assign decided_index  = queue_q[decide.decided_ptr].hdr.index;
  assign deciding_index = queue_q[decide.decided_ptr+queue_ptr_t'(DECISION_GROUPS)].hdr.index;

  `BHR_ASSERT(DecisionTargetIndex_A,
              decide_now |-> decided_index + GROUP_W'(DECISION_GROUPS) == deciding_index)
`endif

endmodule
