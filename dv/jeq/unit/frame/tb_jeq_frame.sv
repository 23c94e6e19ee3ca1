// Framing unit testbench

`timescale 1ns / 1ps

module tb_jeq_frame;

  import bhr_jeq_pkg::*;

  localparam time ClockPeriod = 1.562ns;
  localparam int ResetCycles = 4;
  localparam int WatchdogCycles = 2_000_000;
  localparam longint SseMax = 64'hFFFF_FFFF;

  // One sector as driven, with everything the specification makes of it
  class sector_c;
    int number;
    int slot;
    jeq_cfg_t cfg;
    int groups;
    bit bits[];
    int y[];
    int ideal[];
    int out[];
    jeq_end_t end_state;

    // Settings in effect
    int acq;
    int len;
    int window;
    int data_len;
    int first_end;
    int last_end;

    // Results
    bit found;
    int sync_pos;
    bit sync_miss;
    bit truncated;
    int delivered;
    longint sse;

    // Progress at the ports
    int beats_seen;
    bit closed;
    bit reported;
    bit overflow_seen;
    bit report_overflow;

    function int decided_groups();
      return (groups > DECISION_GROUPS) ? groups - DECISION_GROUPS : 0;
    endfunction

    function bit decided(int symbol);
      return symbol < 4 * decided_groups();
    endfunction

    function bit is_data(int symbol);
      return found && symbol > sync_pos && symbol <= sync_pos + data_len && symbol < 4 * groups;
    endfunction

    function int error_of(int symbol);
      int value = y[symbol] - 16 * ideal[symbol];
      if (value > 2047) return 2047;
      if (value < -2048) return -2048;
      return value;
    endfunction

    // Take the settings in effect
    function void predict_settings();
      acq = (cfg.acq_groups < ACQ_MIN) ? ACQ_MIN : int'(cfg.acq_groups);
      len = (cfg.sync_len < SYNC_MIN) ? SYNC_MIN : (cfg.sync_len > SYNC_MAX) ? SYNC_MAX :
          int'(cfg.sync_len);
      window = (cfg.sync_window == 0) ? 1 : int'(cfg.sync_window);
      data_len = (cfg.data_len == 0) ? 1 : (cfg.data_len > DATA_LEN_MAX) ? DATA_LEN_MAX :
          int'(cfg.data_len);
      first_end = 4 * acq + len - 1;
      last_end = first_end + window - 1;
    endfunction

    // Search the mark and count the data as the specification says
    function void predict();
      predict_settings();
      found = 0;
      for (int e = first_end; e <= last_end && decided(e); e++) begin
        int differences = 0;
        for (int i = 0; i < len; i++) begin
          if (bits[e-i] != cfg.sync_pattern[i]) differences++;
        end
        if (differences <= int'(cfg.sync_tol)) begin
          found = 1;
          sync_pos = e;
          break;
        end
      end
      sync_miss = !found && decided(last_end);
      truncated = 0;
      delivered = 0;
      if (found) begin
        delivered = 4 * groups - (sync_pos + 1);
        if (delivered >= data_len) delivered = data_len;
        else truncated = 1;
      end else if (!sync_miss) begin
        truncated = 1;
      end
      sse = 0;
      for (int k = 0; k < 4 * groups; k++) begin
        if (is_data(k) && decided(k)) sse += error_of(k) * error_of(k);
      end
      if (sse > SseMax) sse = SseMax;
    endfunction

    function int beats();
      return (delivered == 0) ? 1 : (delivered + 3) / 4;
    endfunction
  endclass

  // Expected marks
  typedef struct {
    logic [SLOT_W-1:0]  slot;
    logic [GROUP_W-1:0] group;
  } mark_expect_t;

  logic clk_i;
  logic rst_ni;
  int unsigned cycle;
  int errors;
  int checks;

  string test;
  int seed;
  int sectors;
  int stall_percent;
  int stall_length;
  bit quiet_output;

  // DUT ports
  jeq_decision_t decision;
  logic [SLOT_W-1:0] cfg_slot;
  jeq_cfg_t cfg;
  logic take;
  logic [SLOT_W-1:0] take_slot;
  logic slot_free;
  logic [SLOT_W-1:0] slot_next;
  logic mark_valid;
  logic [SLOT_W-1:0] mark_slot;
  logic [GROUP_W-1:0] mark_group;
  jeq_lms_err_t lms_err;
  logic report_valid;
  jeq_report_t report;
  logic m_valid;
  logic m_ready;
  logic [M_TDATA_W-1:0] m_data;
  logic [LANES-1:0] m_keep;
  logic [M_TUSER_W-1:0] m_user;
  logic m_last;

  jeq_cfg_t slot_cfg[SLOTS];
  sector_c in_flight[$];
  sector_c output_order[$];
  sector_c report_order[$];
  jeq_lms_err_t lms_expected[$];
  mark_expect_t marks_expected[$];
  int taken_sectors;
  int lost_sectors;
  int done_sectors;
  int overflow_sectors;
  int miss_sectors;
  int truncated_sectors;
  int saturated_sectors;
  int takes_seen;
  bit slots_checked;
  bit driving_done;

  bhr_jeq_frame u_frame (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .decision_i     (decision),
      .cfg_slot_o     (cfg_slot),
      .cfg_i          (cfg),
      .take_i         (take),
      .take_slot_i    (take_slot),
      .slot_free_o    (slot_free),
      .slot_next_o    (slot_next),
      .mark_valid_o   (mark_valid),
      .mark_slot_o    (mark_slot),
      .mark_group_o   (mark_group),
      .lms_err_o      (lms_err),
      .report_valid_o (report_valid),
      .report_o       (report),
      .m_axis_tvalid_o(m_valid),
      .m_axis_tready_i(m_ready),
      .m_axis_tdata_o (m_data),
      .m_axis_tkeep_o (m_keep),
      .m_axis_tuser_o (m_user),
      .m_axis_tlast_o (m_last)
  );

  assign cfg = slot_cfg[cfg_slot];

  // Generate the clock and count cycles
  initial begin
    clk_i = 1'b0;
    forever #(ClockPeriod / 2) clk_i = ~clk_i;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  // Draw a sector
  function automatic sector_c draw_sector(int number);
    sector_c sector = new();
    int scenario;
    int mark_end;
    int extra;
    bit loud;
    sector.number = number;
    sector.cfg = '0;
    sector.cfg.tag = TAG_W'($urandom);
    sector.cfg.acq_groups = 8'($urandom_range(0, 32));
    sector.cfg.sync_len = SYNC_LEN_W'($urandom_range(0, 40));
    sector.cfg.sync_tol = SYNC_TOL_W'($urandom);
    sector.cfg.sync_window = ($urandom_range(0, 9) == 0) ? '0 :
        SYNC_WINDOW_W'($urandom_range(1, 40));
    sector.cfg.sync_pattern = $urandom;
    case ($urandom_range(
        0, 9
    ))
      0: sector.cfg.data_len = '0;
      1: sector.cfg.data_len = DATA_LEN_W'($urandom_range(1, 4));
      default: sector.cfg.data_len = DATA_LEN_W'($urandom_range(1, 90));
    endcase
    loud = 0;
    if (test == "sse") begin
      sector.cfg.data_len = DATA_LEN_W'($urandom_range(900, 1400));
      loud = 1;
    end else if (test == "overflow") begin
      sector.cfg.data_len = DATA_LEN_W'($urandom_range(200, 600));
    end else if ($urandom_range(0, 49) == 0) begin
      sector.cfg.data_len = 16'hFFFF;
    end
    sector.end_state = jeq_end_t'({$urandom, $urandom});
    sector.predict_settings();

    // Place the mark, leave it out or end the sector early
    scenario = $urandom_range(0, 9);
    if (test == "slots") scenario = $urandom_range(0, 3) == 0 ? 9 : 8;
    if (test == "sse" || test == "overflow") scenario = 0;
    mark_end = $urandom_range(sector.first_end, sector.last_end);
    extra = $urandom_range(0, 6);
    case (scenario)
      7: sector.groups = (sector.last_end / 4) + DECISION_GROUPS + 1 + extra;
      8: sector.groups = $urandom_range(0, 2);
      9: sector.groups = $urandom_range(0, sector.last_end / 4 + DECISION_GROUPS);
      default: begin
        sector.groups = mark_end / 4 + 1 + DECISION_GROUPS + (sector.data_len + 3) / 4 + extra;
        if ($urandom_range(0, 3) == 0) sector.groups -= $urandom_range(0, sector.data_len / 4 + 2);
        if (sector.groups < mark_end / 4 + 1 + DECISION_GROUPS) begin
          sector.groups = mark_end / 4 + 1 + DECISION_GROUPS;
        end
      end
    endcase
    if (sector.groups < 0) sector.groups = 0;

    sector.bits = new[4 * sector.groups];
    sector.y = new[4 * sector.groups];
    sector.ideal = new[4 * sector.groups];
    sector.out = new[4 * sector.groups];
    foreach (sector.bits[k]) begin
      sector.bits[k]  = $urandom_range(0, 1);
      sector.ideal[k] = $urandom_range(0, 1022) - 511;
      if (loud) begin
        sector.y[k] = $urandom_range(0, 65535) - 32768;
      end else if ($urandom_range(0, 19) == 0) begin
        sector.y[k] = 16 * sector.ideal[k] + $urandom_range(0, 8000) - 4000;
        if (sector.y[k] > 32767) sector.y[k] = 32767;
        if (sector.y[k] < -32768) sector.y[k] = -32768;
      end else begin
        sector.y[k] = 16 * sector.ideal[k] + $urandom_range(0, 200) - 100;
      end
      sector.out[k] = $urandom_range(0, 255);
    end
    if (scenario <= 6 && mark_end < 4 * sector.groups) begin
      for (int i = 0; i < sector.len; i++) begin
        sector.bits[mark_end-i] = sector.cfg.sync_pattern[i];
      end
      for (int flip = 0; flip < $urandom_range(0, int'(sector.cfg.sync_tol)); flip++) begin
        int at = mark_end - $urandom_range(0, sector.len - 1);
        sector.bits[at] = !sector.bits[at];
      end
    end
    sector.predict();
    return sector;
  endfunction

  // Expect the LMS records, the mark and the report of a sector
  task automatic expect_sector(sector_c sector);
    for (int group = 0; group < sector.decided_groups(); group++) begin
      jeq_lms_err_t item;
      item = '0;
      item.hdr.valid = 1'b1;
      item.hdr.slot = SLOT_W'(sector.slot);
      item.hdr.index = GROUP_W'(group);
      item.hdr.acq = group < sector.acq;
      for (int lane = 0; lane < LANES; lane++) begin
        item.data[lane] = sector.is_data(4 * group + lane);
        item.err[lane]  = ERR_W'(sector.error_of(4 * group + lane));
      end
      lms_expected.push_back(item);
    end
    if (sector.found) begin
      marks_expected.push_back('{slot: SLOT_W'(sector.slot), group: GROUP_W'(sector.sync_pos / 4)
                               });
    end
  endtask

  // Drive one record for a cycle
  task automatic drive_record(sector_c sector, int group);
    jeq_decision_t record;
    record = '0;
    record.hdr.valid = 1'b1;
    record.hdr.slot = SLOT_W'(sector.slot);
    record.hdr.index = GROUP_W'(group);
    record.hdr.acq = group < sector.acq;
    if (group == sector.groups) begin
      record.hdr.last  = 1'b1;
      record.end_state = sector.end_state;
    end else begin
      record.decided = group < sector.decided_groups();
      for (int lane = 0; lane < LANES; lane++) begin
        record.bits[lane] = sector.bits[4*group+lane];
        record.ideal[lane] = IDEAL_W'(sector.ideal[4*group+lane]);
        record.y[lane] = Y_W'(sector.y[4*group+lane]);
        record.out[lane] = SAMPLE_W'(sector.out[4*group+lane]);
      end
      if (!record.decided) begin
        record.bits  = LANES'($urandom);
        record.ideal = '0;
      end
    end
    decision <= record;
    @(negedge clk_i);
  endtask

  // Leave the input idle
  // Every drive assigns the input once a cycle, so that no two assignments meet in one step.
  task automatic idle(int cycles);
    decision <= '0;
    repeat (cycles) @(negedge clk_i);
  endtask

  // Drive the sectors
  task automatic drive();
    for (int number = 0; number < sectors; number++) begin
      sector_c sector = draw_sector(number);
      int gap = (test == "slots") ? $urandom_range(0, 2) : $urandom_range(0, 12);
      repeat (gap) @(negedge clk_i);
      if (!slot_free) begin
        lost_sectors++;
        continue;
      end
      sector.slot = int'(slot_next);
      slot_cfg[sector.slot] = sector.cfg;
      take <= 1'b1;
      take_slot <= slot_next;
      @(negedge clk_i);
      take <= 1'b0;
      taken_sectors++;
      in_flight.push_back(sector);
      output_order.push_back(sector);
      report_order.push_back(sector);
      expect_sector(sector);
      repeat ($urandom_range(0, 3)) @(negedge clk_i);
      for (int group = 0; group <= sector.groups; group++) begin
        if ($urandom_range(0, 4) == 0) idle($urandom_range(1, 3));
        drive_record(sector, group);
      end
      idle(0);
    end
    driving_done = 1;
  endtask

  // Stall the output
  always @(negedge clk_i) begin
    if (!rst_ni || quiet_output || test == "nostall") begin
      m_ready <= 1'b1;
    end else if (stall_length > 0) begin
      stall_length--;
      m_ready <= 1'b0;
    end else if ($urandom_range(0, 99) < stall_percent) begin
      m_ready <= 1'b0;
      if (test == "overflow" || test == "slots") stall_length = $urandom_range(20, 300);
      else if ($urandom_range(0, 19) == 0) stall_length = $urandom_range(10, 80);
    end else begin
      m_ready <= 1'b1;
    end
  end

  // Check the output beats
  always @(posedge clk_i) begin
    if (rst_ni && m_valid && m_ready) begin
      checks++;
      if (output_order.size() == 0) begin
        fail("output beat with no sector open");
      end else begin
        automatic sector_c sector = output_order[0];
        automatic int beat = sector.beats_seen;
        automatic logic [TAG_W-1:0] tag = m_user[TAG_W-1:0];
        automatic jeq_flags_t flags = jeq_flags_t'(m_user[M_TUSER_W-1:TAG_W]);
        if (tag != sector.cfg.tag)
          fail(
              $sformatf(
              "sector %0d beat %0d: tag %0d, expected %0d", sector.number, beat, tag, sector.cfg.tag
              ));
        if (!m_last) begin
          if (m_keep != '1 || flags != '0) begin
            fail($sformatf(
                 "sector %0d beat %0d: keep %b flags %b before the last beat",
                 sector.number,
                 beat,
                 m_keep,
                 flags
                 ));
          end
          if (beat >= sector.beats() - 1) begin
            fail($sformatf(
                 "sector %0d: data beat %0d past the %0d expected",
                 sector.number,
                 beat,
                 sector.beats()
                 ));
          end
          check_lanes(sector, beat, LANES);
          sector.beats_seen++;
        end else begin
          if (flags.sync_miss != sector.sync_miss || flags.truncated != sector.truncated) begin
            fail($sformatf(
                 "sector %0d: flags %b, expected miss %0d truncated %0d",
                 sector.number,
                 flags,
                 sector.sync_miss,
                 sector.truncated
                 ));
          end
          if (flags.overflow) begin
            overflow_sectors++;
            sector.overflow_seen = 1;
            if (m_keep != '0)
              fail($sformatf("sector %0d: overflow beat keeps %b", sector.number, m_keep));
            if (beat > sector.beats() - 1)
              fail($sformatf("sector %0d: %0d beats before overflow", sector.number, beat));
            if (test == "nostall")
              fail($sformatf("sector %0d: overflow without a stall", sector.number));
          end else begin
            automatic
            int
            kept = (sector.delivered == 0) ? 0 : sector.delivered - 4 * (sector.beats() - 1);
            if (beat != sector.beats() - 1) begin
              fail($sformatf(
                   "sector %0d: last beat is beat %0d, expected %0d",
                   sector.number,
                   beat,
                   sector.beats() - 1
                   ));
            end
            if (m_keep != LANES'((1 << kept) - 1)) begin
              fail($sformatf(
                   "sector %0d: last keep %b, expected %0d lanes", sector.number, m_keep, kept));
            end
            check_lanes(sector, beat, kept);
          end
          sector.closed = 1;
          void'(output_order.pop_front());
          finish_if_done(sector);
        end
      end
    end
  end

  task automatic check_lanes(sector_c sector, int beat, int lanes);
    for (int lane = 0; lane < lanes; lane++) begin
      int symbol = sector.sync_pos + 1 + 4 * beat + lane;
      if (m_data[8*lane+:8] != 8'(sector.out[symbol])) begin
        fail($sformatf(
             "sector %0d beat %0d lane %0d: %02x, expected %02x",
             sector.number,
             beat,
             lane,
             m_data[8*lane+:8],
             8'(sector.out[symbol])
             ));
      end
    end
  endtask

  function automatic void finish_if_done(sector_c sector);
    if (sector.closed && sector.reported) begin
      done_sectors++;
      if (sector.report_overflow != sector.overflow_seen) begin
        fail($sformatf(
             "sector %0d: report overflow %0d, output overflow %0d",
             sector.number,
             sector.report_overflow,
             sector.overflow_seen
             ));
      end
    end
  endfunction

  // Check the LMS records and the marks
  always @(posedge clk_i) begin
    if (rst_ni && lms_err.hdr.valid) begin
      checks++;
      if (lms_expected.size() == 0) begin
        fail("LMS record with none expected");
      end else begin
        automatic jeq_lms_err_t item = lms_expected.pop_front();
        if (lms_err != item) begin
          fail($sformatf(
               "LMS record slot %0d index %0d data %b, expected slot %0d index %0d data %b%s",
               lms_err.hdr.slot,
               lms_err.hdr.index,
               lms_err.data,
               item.hdr.slot,
               item.hdr.index,
               item.data,
               (lms_err.err != item.err) ? ", errors differ" : ""
               ));
        end
      end
    end
    if (rst_ni && mark_valid) begin
      checks++;
      if (marks_expected.size() == 0) begin
        fail("mark with none expected");
      end else begin
        automatic mark_expect_t item = marks_expected.pop_front();
        if (mark_slot != item.slot || mark_group != item.group) begin
          fail($sformatf(
               "mark slot %0d group %0d, expected slot %0d group %0d",
               mark_slot,
               mark_group,
               item.slot,
               item.group
               ));
        end
      end
    end
  end

  // Check the reports
  always @(posedge clk_i) begin
    if (rst_ni && report_valid) begin
      checks++;
      if (report_order.size() == 0) begin
        fail("report with no sector open");
      end else begin
        automatic sector_c  sector = report_order.pop_front();
        automatic jeq_end_t end_state = (sector.groups == 0) ? '0 : sector.end_state;
        if (report.tag != sector.cfg.tag || report.flags.sync_miss != sector.sync_miss ||
            report.flags.truncated != sector.truncated || report.found != sector.found ||
            report.sync_pos != SYMBOL_W'(sector.found ? sector.sync_pos : 0) ||
            report.sse != SSE_W'(sector.sse) || report.end_state != end_state) begin
          fail($sformatf(
               "sector %0d report: tag %0d flags %b found %0d pos %0d sse %0d, expected tag %0d miss %0d truncated %0d found %0d pos %0d sse %0d%s",
               sector.number,
               report.tag,
               report.flags,
               report.found,
               report.sync_pos,
               report.sse,
               sector.cfg.tag,
               sector.sync_miss,
               sector.truncated,
               sector.found,
               sector.sync_pos,
               sector.sse,
               (report.end_state != end_state) ? ", end state differs" : ""
               ));
        end
        if (sector.sync_miss) miss_sectors++;
        if (sector.truncated) truncated_sectors++;
        if (sector.sse == SseMax) saturated_sectors++;
        sector.report_overflow = report.flags.overflow;
        sector.reported = 1;
        finish_if_done(sector);
      end
    end
  end

  // Check that slots are free exactly while fewer than sixteen sectors hold one
  // A sector holds its slot up to the cycle in which the later of its closing beat's take and its
  // report comes. Both counts change only at rising edges, so the falling edge sees them settled.
  always @(posedge clk_i) begin
    if (rst_ni && take) takes_seen++;
    slots_checked <= rst_ni;
  end

  always @(negedge clk_i) begin
    if (slots_checked && slot_free !== (takes_seen - done_sectors < SLOTS)) begin
      fail($sformatf(
           "slot_free %b while %0d sectors hold slots", slot_free, takes_seen - done_sectors));
    end
  end

  // Stop a run that hangs
  initial begin
    repeat (WatchdogCycles) @(posedge clk_i);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sectors=%d", sectors)) sectors = 100;
    void'($urandom(seed));
    stall_percent = (test == "nostall") ? 0 : (test == "overflow") ? 2 : (test == "slots") ? 3 : 20;
    stall_length = 0;
    quiet_output = 0;
    $display("TEST tb_jeq_frame %s seed %0d, %0d sectors", test, seed, sectors);

    // Give the reset a falling edge before the first clock edge
    rst_ni = 1'b1;
    #(ClockPeriod / 4) rst_ni = 1'b0;
    decision = '0;
    take = 1'b0;
    take_slot = '0;
    m_ready = 1'b1;
    foreach (slot_cfg[slot]) slot_cfg[slot] = '0;
    repeat (ResetCycles) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);

    drive();
    quiet_output = 1;
    $display("[%0d] all %0d sectors driven, draining", cycle, sectors);
    fork
      wait (done_sectors == taken_sectors && lms_expected.size() == 0);
      repeat (200000) @(negedge clk_i);
    join_any
    disable fork;
    repeat (4) @(negedge clk_i);

    if (done_sectors != taken_sectors)
      fail($sformatf("%0d of %0d sectors finished", done_sectors, taken_sectors));
    if (lms_expected.size() != 0) fail($sformatf("%0d LMS records missing", lms_expected.size()));
    if (marks_expected.size() != 0) fail($sformatf("%0d marks missing", marks_expected.size()));
    if (!slot_free) fail("no slot free after the drain");
    if (test == "overflow" && overflow_sectors == 0) fail("no sector overflowed");
    if (test == "slots" && lost_sectors == 0) fail("no sector was lost");
    if (test == "sse" && saturated_sectors == 0) fail("no sum saturated");
    if (test == "random" && (miss_sectors == 0 || truncated_sectors == 0)) begin
      fail("no sync miss or no truncation was drawn");
    end
    $display(
        "summary: %0d sectors taken, %0d lost, %0d overflowed, %0d missed, %0d truncated, %0d saturated, %0d checks, %0d errors",
        taken_sectors, lost_sectors, overflow_sectors, miss_sectors, truncated_sectors,
        saturated_sectors, checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
