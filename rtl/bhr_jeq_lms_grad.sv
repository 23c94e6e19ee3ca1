// Equalizer LMS gradients

`include "bhr_assert.svh"

module bhr_jeq_lms_grad
  import bhr_jeq_pkg::*;
#(
    localparam int unsigned StepWidth = TAP_W + 3
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Groups entering the FIR
    // verilator lint_off UNUSEDSIGNAL // not the mode
    input jeq_hdr_t hdr_i,
    // verilator lint_on UNUSEDSIGNAL
    input jeq_u_lanes_t [READERS-1:0] u_i,

    // Error records of decided groups
    input jeq_lms_err_t err_i,

    // Sector configuration of the record at the queue head
    output logic [SLOT_W-1:0] cfg_slot_o,
    // verilator lint_off UNUSEDSIGNAL // only the LMS fields
    input jeq_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    // Oldest step: G >>> (mu - 1), clamped, zero on held taps
    output logic step_valid_o,
    output logic [SLOT_W-1:0] step_slot_o,
    // Group of the sector that the step is applied after: its own plus D_lms - 1
    output logic [GROUP_W-1:0] step_due_o,
    output logic signed [TAPS_TOTAL-1:0][StepWidth-1:0] step_o,
    input logic step_take_i
);

  localparam int unsigned QueueDepth = 16;
  localparam int unsigned QueueAddrWidth = $clog2(QueueDepth);
  localparam int unsigned RingDepth = 8;
  localparam int unsigned RingAddrWidth = $clog2(RingDepth);
  localparam int unsigned Banks = LANES;
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned History = FIR_TAPS - 1;
  localparam int unsigned Span = Banks * LANES;
  localparam int unsigned ProductWidth = ERR_W + U_W;
  localparam int unsigned GradWidth = ProductWidth + $clog2(LANES);
  localparam int unsigned ShiftWidth = GradWidth + 1;
  localparam int unsigned Stages = 4;

  typedef logic signed [GradWidth-1:0] grad_t;
  typedef logic signed [ShiftWidth-1:0] shift_t;
  typedef logic signed [StepWidth-1:0] step_t;
  typedef jeq_u_lanes_t [READERS-1:0] group_u_t;
  typedef jeq_u_t [Span-1:0] span_t;

  // Record of the error queue
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [GROUP_W-1:0] index;
    logic [LANES-1:0] data;
    jeq_err_lanes_t err;
  } record_t;

  // Control of a record in the gradient stages
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [GROUP_W-1:0] due;
    logic [MU_W-1:0] mu;
    logic [TAPS_TOTAL-1:0] hold;
  } control_t;

  logic in_group;

  assign in_group = hdr_i.valid && !hdr_i.last;

  // Sectors whose end has entered the FIR
  // A slot is taken again only after its sector has left the block, so the flag of a slot
  // belongs to the sector of the records that carry it.
  logic [SLOTS-1:0] ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q <= '0;
    end else if (hdr_i.valid) begin
      ended_q[hdr_i.slot] <= hdr_i.last;
    end
  end

  // History of u, one bank per lane of the group index
  // Group x sits in bank x mod 4 at row (x / 4) mod 8. A gradient reads groups h - 3 to h, one from
  // each bank. Within a sector the group being written is 5 to 22 groups ahead of those, so a
  // read never meets the write, and the 32 groups held cover every update until it is due.
  logic launch;
  logic [BankWidth-1:0] write_bank;
  logic [GROUP_W-1:0] head_index;
  group_u_t [Banks-1:0] ring_data;
  logic [Banks-1:0][RingAddrWidth-1:0] read_row;

  assign write_bank = hdr_i.index[BankWidth-1:0];

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      logic [BankWidth-1:0] back;
      // verilator lint_off UNUSEDSIGNAL // the row bits only
      logic [  GROUP_W-1:0] group;
      // verilator lint_on UNUSEDSIGNAL
      // Groups back from h to the one this bank holds, in two bits
      back = head_index[BankWidth-1:0] - BankWidth'(bank);
      group = head_index - GROUP_W'(back);
      read_row[bank] = group[BankWidth+:RingAddrWidth];
    end
  end

  // Hold both enables low while the reset is asserted
  // The reset can be low from power-up without an edge, and the flops behind the enables then keep
  // their start state up to the first clock edge, where the RAM already checks for a collision.
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    bhr_ram_1r1w #(
        .DEPTH(RingDepth),
        .WIDTH($bits(group_u_t))
    ) u_ring (
        .clk_i  (clk_i),
        .we_i   (rst_ni && in_group && write_bank == BankWidth'(bank)),
        .waddr_i(hdr_i.index[BankWidth+:RingAddrWidth]),
        .wdata_i(u_i),
        .re_i   (rst_ni && launch),
        .raddr_i(read_row[bank]),
        .rdata_o(ring_data[bank])
    );
  end

  // Error queue
  // A record that finds the queue empty is the head in its own cycle, and is launched or dropped
  // from the input without being written, which saves a cycle of the update's budget.
  record_t queue_q[QueueDepth];
  logic [QueueAddrWidth-1:0] write_ptr_q;
  logic [QueueAddrWidth-1:0] read_ptr_q;
  logic [QueueAddrWidth:0] count_q;
  record_t incoming;
  record_t head;
  logic queue_empty;
  logic head_valid;
  logic head_stale;
  logic head_pop;
  logic push;

  assign incoming = '{
          slot: err_i.hdr.slot,
          index: err_i.hdr.index,
          data: err_i.data,
          err: err_i.err
      };
  assign queue_empty = count_q == '0;
  assign head = queue_empty ? incoming : queue_q[read_ptr_q];
  assign head_index = head.index;
  assign head_valid = !queue_empty || err_i.hdr.valid;
  assign head_stale = ended_q[head.slot];
  assign push = err_i.hdr.valid && !(queue_empty && head_pop);

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[write_ptr_q] <= incoming;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (head_pop && !queue_empty) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + (QueueAddrWidth + 1)'(push) -
          (QueueAddrWidth + 1)'(head_pop && !queue_empty);
    end
  end

  // Stage valids, each stage moving when the next has room
  logic [Stages:1] valid_q;
  logic [Stages+1:1] advance;
  logic last_stale;

  assign last_stale = ended_q[step_slot_o];
  assign advance[Stages+1] = step_take_i || last_stale;
  for (genvar stage = 1; stage <= Stages; stage++) begin : g_advance
    assign advance[stage] = !valid_q[stage] || advance[stage+1];
  end

  // Launch the head, or drop it when its sector has already ended
  assign launch   = head_valid && !head_stale && advance[1];
  assign head_pop = head_valid && (head_stale || advance[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      if (advance[1]) begin
        valid_q[1] <= launch;
      end
      for (int unsigned stage = 2; stage <= Stages; stage++) begin
        if (advance[stage]) begin
          valid_q[stage] <= valid_q[stage-1];
        end
      end
    end
  end

  // Stage 1: the history read, the errors and the sector's settings
  assign cfg_slot_o = head.slot;

  control_t control_1_q;
  jeq_err_lanes_t err_1_q;
  logic [BankWidth-1:0] bank_1_q;
  logic [BankWidth-1:0] first_1_q;

  always_ff @(posedge clk_i) begin
    if (launch) begin
      logic [TAPS_TOTAL-1:0] hold;
      hold = '0;
      if (cfg_i.freeze) begin
        hold = '1;
      end else if (cfg_i.main_tap < FIR_TAP_IDX_W'(FIR_TAPS)) begin
        hold[$clog2(TAPS_TOTAL)'(cfg_i.main_tap)] = 1'b1;
      end
      control_1_q <= '{
          slot: head.slot,
          due: head.index + GROUP_W'(DELAY_LMS - 1),
          mu: cfg_i.mu,
          hold: hold
      };
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        err_1_q[lane] <= head.data[lane] ? head.err[lane] : '0;
      end
      bank_1_q <= head.index[BankWidth-1:0];
      // Groups before the sector's first hold no symbols
      first_1_q <= head.index < GROUP_W'(Banks - 1) ?
          BankWidth'(Banks - 1) - head.index[BankWidth-1:0] : '0;
    end
  end

  // Stage 2: line up groups h - 3 to h, oldest first, with the groups before the sector as zeros
  control_t control_2_q;
  jeq_err_lanes_t err_2_q;
  span_t [READERS-1:0] span_2_q;

  always_ff @(posedge clk_i) begin
    if (advance[2]) begin
      control_2_q <= control_1_q;
      err_2_q <= err_1_q;
      for (int unsigned age = 0; age < Banks; age++) begin
        group_u_t group_u;
        logic [BankWidth-1:0] bank;
        bank = bank_1_q + BankWidth'(age) + BankWidth'(1);
        group_u = BankWidth'(age) < first_1_q ? '0 : ring_data[bank];
        for (int unsigned reader = 0; reader < READERS; reader++) begin
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            span_2_q[reader][age*LANES+lane] <= group_u[reader][lane];
          end
        end
      end
    end
  end

  // Stage 3: gradients G = sum over data lanes of e[k] u[k - j]
  // Symbol 4h + k - j sits at span position 12 + k - j.
  control_t control_3_q;
  grad_t [TAPS_TOTAL-1:0] grad_3_q;

  always_ff @(posedge clk_i) begin
    if (advance[3]) begin
      control_3_q <= control_2_q;
      for (int unsigned reader = 0; reader < READERS; reader++) begin
        for (int unsigned tap = 0; tap < FIR_TAPS; tap++) begin
          grad_t total;
          total = '0;
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            total += grad_t'(err_2_q[lane]) * grad_t'(span_2_q[reader][History+3+lane-tap]);
          end
          grad_3_q[reader*FIR_TAPS+tap] <= total;
        end
      end
    end
  end

  // Stage 4: shift by mu - 1, with mu = 0 a shift to the left
  // The tap becomes sat20((2w - step) >>> 1). A step clamped to 23 bits gives the same result,
  // because 2w is within 21 bits and the sum saturates either way.
  // verilator lint_off UNUSEDSIGNAL // the slot and group of the step
  control_t control_4_q;
  // verilator lint_on UNUSEDSIGNAL
  step_t [TAPS_TOTAL-1:0] step_4_q;

  always_ff @(posedge clk_i) begin
    if (advance[4]) begin
      control_4_q <= control_3_q;
      for (int unsigned tap = 0; tap < TAPS_TOTAL; tap++) begin
        shift_t shifted;
        shifted = (shift_t'(grad_3_q[tap]) <<< 1) >>> control_3_q.mu;
        if (control_3_q.hold[tap]) begin
          step_4_q[tap] <= '0;
        end else if (shifted > shift_t'(2 ** (StepWidth - 1) - 1)) begin
          step_4_q[tap] <= step_t'(2 ** (StepWidth - 1) - 1);
        end else if (shifted < -shift_t'(2 ** (StepWidth - 1))) begin
          step_4_q[tap] <= step_t'(-(2 ** (StepWidth - 1)));
        end else begin
          step_4_q[tap] <= step_t'(shifted);
        end
      end
    end
  end

  assign step_valid_o = valid_q[Stages];
  assign step_slot_o = control_4_q.slot;
  assign step_due_o = control_4_q.due;
  assign step_o = step_4_q;

  // Check the queue, the history reads and the stage handshake
  `BHR_ASSERT_KNOWN(ErrValidKnown_A, err_i.hdr.valid)
  `BHR_ASSERT(ErrKnown_A, err_i.hdr.valid |-> !$isunknown(err_i))
  `BHR_ASSERT(ErrIsGroup_A, err_i.hdr.valid |-> !err_i.hdr.last)
  `BHR_ASSERT(QueueRoom_A, push |-> count_q < (QueueAddrWidth + 1)'(QueueDepth) || head_pop)
  `BHR_ASSERT(TakeValid_A, step_take_i |-> step_valid_o && !last_stale)
  `BHR_ASSERT(LaunchKnown_A, !$isunknown(launch))
  `BHR_ASSERT(SettingsKnown_A, launch |-> !$isunknown({cfg_i.freeze, cfg_i.mu, cfg_i.main_tap}))

`ifndef SYNTHESIS
  // Check that records come in order of group within a sector
  logic [SLOT_W-1:0] err_slot_q;
  logic [GROUP_W-1:0] err_next_q;
  logic err_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_seen_q <= 1'b0;
      err_slot_q <= '0;
      err_next_q <= '0;
    end else if (err_i.hdr.valid) begin
      err_seen_q <= 1'b1;
      err_slot_q <= err_i.hdr.slot;
      err_next_q <= err_i.hdr.index + 1'b1;
    end
  end

  // A record of group 0 starts a sector, also in the slot of the last record seen, because the
  // sectors between the two may have had no decided group.
  logic err_continues;
  assign err_continues = err_i.hdr.valid && err_seen_q && err_i.hdr.slot == err_slot_q &&
      err_i.hdr.index != '0;

  `BHR_ASSERT(ErrInOrder_A, err_continues |-> err_i.hdr.index == err_next_q)
  `BHR_ASSERT(
      ErrNewSectorAtZero_A,
      err_i.hdr.valid && (!err_seen_q || err_i.hdr.slot != err_slot_q) |-> err_i.hdr.index == '0)
`endif

endmodule
