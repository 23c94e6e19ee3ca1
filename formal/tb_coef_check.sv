// Bank status harness testbench

`timescale 1ns / 1ps

module tb_coef_check;

  import bhr_pkg::*;

  localparam time ClockPeriod = 1.666ns;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned PhaseCycles = 4000;
  localparam int unsigned MaxLive = 6;
  localparam int unsigned NumCorners = 8;
  localparam string CornerNames[NumCorners] = '{
      "pass status commits",
      "fail status rolls back",
      "firmware commit",
      "pass ends over dirty entries",
      "status applied after its last sector ended",
      "status applied the cycle after acceptance",
      "ready status waits for an update in flight",
      "status queue full"
  };

  typedef enum logic [1:0] {
    BankIdle,
    BankRequest,
    BankComplete
  } bank_state_e;

  logic clk;
  logic rst_n;

  // Bank inputs
  bhr_bank_cfg_t cfg;
  bhr_bank_cmd_t cmd;
  logic req_valid;
  bhr_bank_req_t req;
  logic bank_pending;
  logic snap_load;
  logic snap_parity;
  bhr_dpctl_t dpctl;
  logic status_valid;
  bhr_status_t status;
  logic start_valid;
  logic [TAG_W-1:0] start_tag;
  logic end_valid;
  logic [TAG_W-1:0] end_tag;
  logic inflight;
  logic src_read;
  logic [PAT_W:0] src_addr;
  logic wb_valid;
  logic [PAT_W-1:0] wb_pattern;
  logic [TAG_W-1:0] wb_tag;
  bhr_rls_state_t wb_state;

  // Bank outputs
  logic status_ready;
  logic hold;
  logic req_done;
  logic init_busy;
  logic pass_writing;
  logic [NPAT-1:0] entry_dirty;
  logic [NPAT-1:0] entry_select;
  bhr_owner_t [NPAT-1:0] entry_owner;
  logic [NumCorners-1:0] corner;

  bhr_coef_check u_check (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .cmd_i            (cmd),
      .req_valid_i      (req_valid),
      .req_i            (req),
      .bank_pending_i   (bank_pending),
      .snap_load_i      (snap_load),
      .snap_parity_i    (snap_parity),
      .dpctl_i          (dpctl),
      .status_valid_i   (status_valid),
      .status_i         (status),
      .start_valid_i    (start_valid),
      .start_tag_i      (start_tag),
      .end_valid_i      (end_valid),
      .end_tag_i        (end_tag),
      .inflight_i       (inflight),
      .src_read_i       (src_read),
      .src_addr_i       (src_addr),
      .wb_valid_i       (wb_valid),
      .wb_pattern_i     (wb_pattern),
      .wb_tag_i         (wb_tag),
      .wb_state_i       (wb_state),
      .status_ready_o   (status_ready),
      .hold_o           (hold),
      .req_done_o       (req_done),
      .init_busy_o      (init_busy),
      .pass_writing_o   (pass_writing),
      .entry_dirty_o    (entry_dirty),
      .entry_select_o   (entry_select),
      .entry_owner_o    (entry_owner),
      .commit_o         (corner[0]),
      .rollback_o       (corner[1]),
      .fw_commit_o      (corner[2]),
      .pass_override_o  (corner[3]),
      .apply_after_end_o(corner[4]),
      .apply_next_o     (corner[5]),
      .apply_waits_o    (corner[6]),
      .queue_full_o     (corner[7])
  );

  // Updates come from the real issue check, with the arithmetic as a fixed delay
  logic pick_valid;
  logic [PAT_W-1:0] pick_pattern;
  logic [TAG_W-1:0] pick_tag;
  logic signed [2:0][SAMPLE_W-1:0] pick_samples;
  bhr_rls_cfg_t pick_cfg;
  logic issue;
  logic upd_valid;
  logic [PAT_W-1:0] upd_pattern;
  logic [TAG_W-1:0] upd_tag;
  logic signed [2:0][SAMPLE_W-1:0] upd_samples;
  bhr_rls_cfg_t upd_cfg;
  logic ev_update;
  logic ev_skip_busy;
  logic ev_skip_owner;
  logic ev_skip_hold;
  logic [PAT_W-1:0] ev_pattern;

  bhr_rls_issue u_issue (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .pick_valid_i   (pick_valid),
      .pick_pattern_i (pick_pattern),
      .pick_tag_i     (pick_tag),
      .pick_samples_i (pick_samples),
      .pick_cfg_i     (pick_cfg),
      .hold_i         (hold),
      .select_i       (entry_select),
      .dirty_i        (entry_dirty),
      .owner_i        (entry_owner),
      .issue_o        (issue),
      .src_read_o     (src_read),
      .src_addr_o     (src_addr),
      .upd_valid_o    (upd_valid),
      .upd_pattern_o  (upd_pattern),
      .upd_tag_o      (upd_tag),
      .upd_samples_o  (upd_samples),
      .upd_cfg_o      (upd_cfg),
      .inflight_o     (inflight),
      .ev_update_o    (ev_update),
      .ev_skip_busy_o (ev_skip_busy),
      .ev_skip_owner_o(ev_skip_owner),
      .ev_skip_hold_o (ev_skip_hold),
      .ev_pattern_o   (ev_pattern)
  );

  logic [ADAPT_WB_LAT-1:0] delay_valid_q;
  logic [PAT_W-1:0] delay_pattern_q[ADAPT_WB_LAT];
  logic [TAG_W-1:0] delay_tag_q[ADAPT_WB_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[ADAPT_WB_LAT-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    delay_pattern_q[0] <= pick_pattern;
    delay_tag_q[0] <= pick_tag;
    for (int unsigned stage = 1; stage < ADAPT_WB_LAT; stage++) begin
      delay_pattern_q[stage] <= delay_pattern_q[stage-1];
      delay_tag_q[stage] <= delay_tag_q[stage-1];
    end
  end

  assign wb_valid   = delay_valid_q[ADAPT_WB_LAT-1];
  assign wb_pattern = delay_pattern_q[ADAPT_WB_LAT-1];
  assign wb_tag     = delay_tag_q[ADAPT_WB_LAT-1];

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  // Count the cycles each corner was reached
  int unsigned hits[NumCorners];
  int unsigned updates;

  always @(posedge clk) begin
    if (rst_n) begin
      updates += int'(issue);
      for (int index = 0; index < NumCorners; index++) begin
        hits[index] += int'(corner[index]);
      end
    end
  end

  function automatic bit chance(input int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Phase settings
  int unsigned candidate_percent;
  int unsigned start_percent;
  int unsigned end_percent;
  int unsigned status_percent;
  int unsigned pass_percent;
  int unsigned access_percent;
  int unsigned command_percent;
  int unsigned tag_pool;
  int unsigned pattern_pool;

  // Sectors in the block, oldest first
  logic [TAG_W-1:0] live_tags[$];
  logic [TAG_W-1:0] recent_tag;
  bank_state_e bank_state;

  // Handshakes of the cycle before, since inputs are drawn in the middle of a cycle
  logic done_before;
  logic accepted_before;

  task automatic pick_phase();
    int unsigned pools[3] = '{2, 4, 1 << TAG_W};
    candidate_percent = $urandom_range(0, 100);
    start_percent = $urandom_range(1, 10);
    end_percent = $urandom_range(1, 10);
    status_percent = $urandom_range(1, 30);
    pass_percent = $urandom_range(0, 100);
    access_percent = chance(50) ? 0 : $urandom_range(1, 10);
    command_percent = chance(60) ? 0 : $urandom_range(1, 3);
    tag_pool = pools[$urandom_range(2)];
    pattern_pool = chance(50) ? 4 : NPAT;
    $display("phase: candidates %0d%%, starts %0d%%, ends %0d%%, statuses %0d%%, accesses %0d%%",
             candidate_percent, start_percent, end_percent, status_percent, access_percent);
  endtask

  // Draw a bank request as the register block forms it
  task automatic draw_request();
    req.write   = chance(60);
    req.active  = chance(15);
    req.pattern = PAT_W'($urandom_range(pattern_pool - 1));
    req.field   = chance(95) ? FIELD_W'($urandom_range(8)) : FIELD_W'($urandom);
    req.wdata   = $urandom;
    req.wstrb   = $urandom;
  endtask

  // Step the register block's view of a bank access
  // A command completes only while no access is pending, as APB carries one transfer at a time.
  task automatic draw_bank();
    cmd = '0;
    unique case (bank_state)
      BankIdle: begin
        if (!init_busy && chance(access_percent)) begin
          draw_request();
          bank_state = BankRequest;
        end else if (chance(command_percent)) begin
          unique case ($urandom_range(
              9
          ))
            0: cmd.init = 1'b1;
            1, 2, 3, 4: cmd.fw_commit = 1'b1;
            default: cmd.fw_discard = 1'b1;
          endcase
        end
      end
      BankRequest: begin
        if (done_before) begin
          bank_state = BankComplete;
        end
      end
      default: bank_state = BankIdle;
    endcase
    req_valid = bank_state == BankRequest;
    bank_pending = bank_state != BankIdle;
    done_before = req_done;
  endtask

  // Start and end sectors in order, and report statuses for their tags
  // A status stays offered until it is accepted.
  task automatic draw_sectors();
    start_valid = 1'b0;
    end_valid   = 1'b0;
    if (live_tags.size() != 0 && chance(end_percent)) begin
      end_valid = 1'b1;
      end_tag   = live_tags.pop_front();
    end
    if (!init_busy && live_tags.size() < MaxLive && chance(start_percent)) begin
      start_valid = 1'b1;
      start_tag   = TAG_W'($urandom_range(tag_pool - 1));
      recent_tag  = start_tag;
      live_tags.push_back(start_tag);
    end
    snap_load = start_valid;
    snap_parity = $urandom_range(1);
    dpctl = bhr_dpctl_t'($urandom);
    if (!status_valid || accepted_before) begin
      status_valid = chance(status_percent);
      status.tag   = chance(70) ? recent_tag : TAG_W'($urandom_range(tag_pool - 1));
      status.pass  = chance(pass_percent);
    end
    accepted_before = status_valid && status_ready;
  endtask

  // Offer a candidate of a live sector
  task automatic draw_candidate();
    pick_valid   = chance(candidate_percent);
    pick_pattern = PAT_W'($urandom_range(pattern_pool - 1));
    if (live_tags.size() != 0) begin
      pick_tag = live_tags[$urandom_range(live_tags.size()-1)];
    end else begin
      pick_tag = recent_tag;
    end
    pick_samples = {3{SAMPLE_W'($urandom)}};
    pick_cfg =
        bhr_rls_cfg_t'($bits(bhr_rls_cfg_t)'({$urandom, $urandom, $urandom, $urandom, $urandom}));
    wb_state = bhr_rls_state_t'($bits(bhr_rls_state_t)'({8{$urandom}}));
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
    updates = 0;
    for (int index = 0; index < NumCorners; index++) begin
      hits[index] = 0;
    end

    // Reset with a falling edge before the first clock
    rst_n = 1'b1;
    cfg = '{
        g0: 8'sd16,
        g1: 8'sd32,
        g2: 8'sd16,
        init_var: INIT_VAR_RESET,
        init_delta: 32'h0100_0000
    };
    bank_state = BankIdle;
    recent_tag = '0;
    req = '0;
    status_valid = 1'b0;
    done_before = 1'b0;
    accepted_before = 1'b0;
    pick_phase();
    draw_bank();
    draw_sectors();
    draw_candidate();
    #(ClockPeriod / 4) rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // Run random phases
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      if (cycle % PhaseCycles == 0 && cycle != 0) begin
        pick_phase();
        $display("cycle %0d: %0d updates, %0d statuses applied", cycle, updates, hits[0] + hits[1]);
      end
      draw_bank();
      draw_sectors();
      draw_candidate();
      @(negedge clk);
    end

    // Require every corner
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
