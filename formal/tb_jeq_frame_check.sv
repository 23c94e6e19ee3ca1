// Equalizer framing harness testbench

`timescale 1ns / 1ps

module tb_jeq_frame_check;

  import bhr_jeq_pkg::*;

  localparam time ClockPeriod = 1.562ns;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned PhaseCycles = 5000;
  localparam int unsigned NumCorners = 4;
  localparam string CornerNames[NumCorners] = '{
      "sector with the programmed length",
      "truncated sector",
      "sector without its mark",
      "sector with an overflow"
  };

  logic clk;
  logic rst_n;
  jeq_decision_t decision;
  logic take;
  jeq_cfg_t take_cfg;
  logic ready;
  logic slot_free;
  logic [SLOT_W-1:0] slot_next;
  logic [SLOT_W-1:0] cfg_slot;
  logic m_valid;
  logic [M_TDATA_W-1:0] m_data;
  logic [LANES-1:0] m_keep;
  logic [M_TUSER_W-1:0] m_user;
  logic m_last;
  logic [NumCorners-1:0] corner;

  bhr_jeq_frame_check u_check (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .decision_i     (decision),
      .take_i         (take),
      .take_cfg_i     (take_cfg),
      .m_axis_tready_i(ready),
      .slot_free_o    (slot_free),
      .slot_next_o    (slot_next),
      .cfg_slot_o     (cfg_slot),
      .m_axis_tvalid_o(m_valid),
      .m_axis_tdata_o (m_data),
      .m_axis_tkeep_o (m_keep),
      .m_axis_tuser_o (m_user),
      .m_axis_tlast_o (m_last),
      .full_sector_o  (corner[0]),
      .truncated_o    (corner[1]),
      .sync_miss_o    (corner[2]),
      .overflow_o     (corner[3])
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  function automatic bit chance(input int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Count the sectors of each kind
  int unsigned hits[NumCorners];
  int unsigned sectors;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < NumCorners; index++) begin
        hits[index] += int'(corner[index]);
      end
      sectors += int'(m_valid && ready && m_last);
    end
  end

  // Phase settings
  int unsigned take_percent;
  int unsigned record_percent;
  int unsigned ready_percent;
  int unsigned stall_percent;
  int unsigned stall_top;
  int unsigned data_top;
  int unsigned reset_percent;

  task automatic pick_phase();
    int unsigned stalls[4] = '{0, 66, 300, 3000};
    take_percent = chance(30) ? 100 : $urandom_range(2, 60);
    record_percent = chance(50) ? 100 : $urandom_range(30, 100);
    ready_percent = chance(40) ? 100 : $urandom_range(50, 100);
    stall_top = stalls[$urandom_range(3)];
    stall_percent = stall_top == 0 ? 0 : 1;
    data_top = chance(50) ? 12 : 400;
    reset_percent = chance(20) ? 1 : 0;
    $display("phase: takes %0d%%, records %0d%%, ready %0d%%, stalls up to %0d, data up to %0d",
             take_percent, record_percent, ready_percent, stall_top, data_top);
  endtask

  // Draw a sector's configuration
  // Most sectors search an 8-bit mark of zeros with three errors allowed, which the zero bits
  // of their groups always hold, and the others a 32-bit mark without tolerance.
  task automatic draw_config();
    take_cfg = jeq_cfg_t'($bits(jeq_cfg_t)'({$urandom, $urandom, $urandom, $urandom, $urandom,
                                             $urandom, $urandom, $urandom}));
    take_cfg.tag = TAG_W'(slot_next);
    take_cfg.acq_groups = 8'($urandom_range(0, 40));
    take_cfg.sync_window = SYNC_WINDOW_W'($urandom_range(0, 40));
    take_cfg.data_len = chance(5) ? DATA_LEN_W'($urandom) :
        DATA_LEN_W'($urandom_range(0, data_top));
    if (chance(80)) begin
      take_cfg.sync_len = SYNC_LEN_W'($urandom_range(0, 8));
      take_cfg.sync_tol = 2'd3;
      take_cfg.sync_pattern = '0;
    end else begin
      take_cfg.sync_len = 6'd32;
      take_cfg.sync_tol = '0;
    end
  endtask

  // Send each taken sector's records in order: its groups, the last four undecided, then its
  // end record
  int unsigned queued[$];
  int unsigned cfg_data[SLOTS];
  int unsigned cfg_acq[SLOTS];
  bit sending;
  int unsigned groups;
  int unsigned group;
  int unsigned record_slot;
  int unsigned stall_left;

  task automatic draw_records();
    decision = jeq_decision_t'($bits(jeq_decision_t)'({$urandom, $urandom, $urandom, $urandom,
                                                       $urandom, $urandom, $urandom, $urandom}));
    decision.hdr.valid = 1'b0;
    if (!sending && queued.size() != 0) begin
      int unsigned needed;
      record_slot = queued.pop_front();
      needed = (cfg_acq[record_slot] < ACQ_MIN ? ACQ_MIN : cfg_acq[record_slot]) + 20 +
          cfg_data[record_slot] / 4;
      groups = chance(70) ? needed + $urandom_range(0, 8) : $urandom_range(0, needed);
      group = 0;
      sending = 1'b1;
    end
    if (!sending || !chance(record_percent)) begin
      return;
    end
    decision.hdr.valid = 1'b1;
    decision.hdr.slot  = SLOT_W'(record_slot);
    decision.hdr.index = GROUP_W'(group);
    decision.hdr.last  = group == groups;
    decision.decided   = group + DECISION_GROUPS < groups;
    if (chance(90)) begin
      decision.bits = '0;
    end
    if (group == groups) begin
      sending = 1'b0;
    end
    group++;
  endtask

  // Draw the inputs of one cycle
  task automatic draw_cycle();
    // Send a sector's records from the cycle after its first beat
    draw_records();
    draw_config();
    take = slot_free && chance(take_percent);
    if (take) begin
      queued.push_back(slot_next);
      cfg_data[slot_next] = take_cfg.data_len;
      cfg_acq[slot_next]  = take_cfg.acq_groups;
    end
    if (stall_left == 0 && chance(stall_percent)) begin
      stall_left = $urandom_range(1, stall_top);
    end
    ready = stall_left == 0 && chance(ready_percent);
    if (stall_left != 0) begin
      stall_left--;
    end
  endtask

  initial begin
    int unsigned cycles;
    int unsigned seed;
    bit failed;

    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 50000;
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    failed  = 1'b0;
    sectors = 0;
    for (int index = 0; index < NumCorners; index++) begin
      hits[index] = 0;
    end

    // Reset with a falling edge before the first clock
    rst_n = 1'b1;
    sending = 1'b0;
    stall_left = 0;
    pick_phase();
    decision = '0;
    take = 1'b0;
    ready = 1'b1;
    draw_config();
    #(ClockPeriod / 4) rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // Run random phases, with an occasional reset, after which no sector is held
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      if (cycle % PhaseCycles == 0 && cycle != 0) begin
        pick_phase();
        $display("cycle %0d: %0d sectors out", cycle, sectors);
      end
      draw_cycle();
      if (chance(reset_percent) && chance(5)) begin
        rst_n = 1'b0;
        take = 1'b0;
        decision.hdr.valid = 1'b0;
        sending = 1'b0;
        stall_left = 0;
        queued.delete();
        repeat ($urandom_range(1, ResetCycles)) @(negedge clk);
        rst_n = 1'b1;
      end
      @(negedge clk);
    end

    // Require every kind of sector
    for (int index = 0; index < NumCorners; index++) begin
      $display("%s: %0d", CornerNames[index], hits[index]);
      if (hits[index] == 0) begin
        $display("corner never reached: %s", CornerNames[index]);
        failed = 1'b1;
      end
    end
    if (failed) begin
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
