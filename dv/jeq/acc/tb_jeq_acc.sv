// Equalizer measurement testbench

module tb_jeq_acc;

  import bhr_jeq_pkg::*;
  import bhr_jeq_acc_pkg::*;

  localparam time HalfPeriod = 5;
  localparam int ReportWait = 20000;
  localparam int ResetCycles = 8;

  logic clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  logic                    rst_ni;
  logic                    s_axis_tvalid;
  logic                    s_axis_tready;
  logic [   S_TDATA_W-1:0] s_axis_tdata;
  logic [       TAG_W-1:0] s_axis_tuser;
  logic                    s_axis_tlast;
  logic                    m_axis_tvalid;
  logic                    m_axis_tready;
  logic [   M_TDATA_W-1:0] m_axis_tdata;
  logic [       LANES-1:0] m_axis_tkeep;
  logic [   M_TUSER_W-1:0] m_axis_tuser;
  logic                    m_axis_tlast;
  logic [  APB_ADDR_W-1:0] paddr;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pready;
  logic                    pslverr;

  bhr_jeq u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tuser_i (s_axis_tuser),
      .s_axis_tlast_i (s_axis_tlast),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tkeep_o (m_axis_tkeep),
      .m_axis_tuser_o (m_axis_tuser),
      .m_axis_tlast_o (m_axis_tlast),
      .paddr_i        (paddr),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (3'b000),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr)
  );

  // Sectors and their results
  string sector_dir;
  string dump_dir;
  jeq_acc_sector sectors[$];
  longint group_position[int][$];
  int symbols[int][$];
  logic [2:0] out_flags[int];
  int errors = 0;
  int dumps_written = 0;
  semaphore apb_lock = new(1);
  mailbox #(int) reported = new();

  task automatic error(string message);
    errors++;
    $error("%s", message);
  endtask

  // Read the sector list
  task automatic read_sectors();
    int list;
    int number;
    string words[$];
    if (!$value$plusargs("SECTOR_DIR=%s", sector_dir)) $fatal(1, "give +SECTOR_DIR=<folder>");
    if (!$value$plusargs("DUMP_DIR=%s", dump_dir)) $fatal(1, "give +DUMP_DIR=<folder>");
    list = $fopen({sector_dir, "/sectors.txt"}, "r");
    if (list == 0) $fatal(1, "cannot open %s/sectors.txt", sector_dir);
    number = 0;
    while (jeq_acc_sector::next_line(
        list, number, words
    )) begin
      jeq_acc_sector sector;
      string name;
      if (words.size() != 1 || words[0].len() < 5 || words[0].substr(
              words[0].len() - 4, words[0].len() - 1
          ) != ".txt") begin
        $fatal(1, "%s/sectors.txt:%0d: expected one sector file name", sector_dir, number);
      end
      name   = words[0].substr(0, words[0].len() - 5);
      sector = new(name, {sector_dir, "/", words[0]});
      sector.read();
      if (sectors.size() > 0 && sectors[$].tag == sector.tag) begin
        $fatal(1, "%s: consecutive sectors need different tags to tell their readouts apart", name);
      end
      sectors.push_back(sector);
      $display("read %s: tag %0d, %0d beats%s", name, sector.tag, sector.beats.size(),
               sector.has_taps ? ", taps" : "");
    end
    $fclose(list);
    if (sectors.size() == 0) $fatal(1, "%s/sectors.txt lists no sector", sector_dir);
  endtask

  // APB transfers, one at a time
  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] data,
                            output logic [31:0] read_data);
    apb_lock.get();
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = 4'hF;
    @(posedge clk);
    #1;
    penable = 1'b1;
    do @(posedge clk); while (!pready);
    read_data = prdata;
    if (pslverr)
      error($sformatf("APB %s of 0x%03x answered with an error", write ? "write" : "read", address
            ));
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    apb_lock.put();
  endtask

  task automatic apb_write(logic [11:0] address, logic [31:0] data);
    logic [31:0] unused;
    apb_access(1'b1, address, data, unused);
  endtask

  task automatic apb_read(logic [11:0] address, output logic [31:0] data);
    apb_access(1'b0, address, '0, data);
  endtask

  // Program a sector's registers and taps
  // RATIO is written only at a sector with taps (the first of a track) or a new ratio, because
  // every RATIO write cancels the frequency carry into the next sector.
  task automatic program_sector(int index);
    jeq_acc_sector sector = sectors[index];
    apb_write(AddrCtrl, sector.field("freeze"));
    apb_write(AddrTarget, sector.target_word());
    if (index == 0 || sector.has_taps || sector.field(
            "ratio"
        ) != sectors[index-1].field(
            "ratio"
        )) begin
      apb_write(AddrRatio, sector.field("ratio"));
    end
    apb_write(AddrSkew, sector.field("r1_delay") | sector.field("r2_delay") << 8 | sector.field(
              "r2_frac") << 16);
    apb_write(AddrLoopGain, sector.field("kp_acq") | sector.field("ki_acq") << 8 | sector.field(
              "kp_trk") << 16 | sector.field("ki_trk") << 24);
    apb_write(AddrLoopLen, sector.field("acq_groups"));
    apb_write(AddrLms, sector.field("mu") | sector.field("main") << 8);
    apb_write(AddrSyncPattern, sector.field("sync_pattern"));
    apb_write(AddrSyncCtrl, sector.field("sync_len") | sector.field("sync_tol") << 8 | sector.field(
              "sync_window") << 16);
    apb_write(AddrDataLen, sector.field("data_len"));
    if (sector.has_taps) begin
      for (int tap = 0; tap < TapCount; tap++) begin
        apb_write(AddrTap + 12'(4 * tap), 32'(sector.taps[tap]) & 32'hF_FFFF);
      end
    end
  endtask

  // Drive every gate back to back
  longint first_beat_cycle = -1;
  longint last_beat_cycle = -1;
  longint beats_taken = 0;
  longint beats_total = 0;
  longint cycle = 0;
  bit programming_done;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic drive();
    for (int index = 0; index < sectors.size(); index++) begin
      jeq_acc_sector sector = sectors[index];
      if (!programming_done) begin
        error($sformatf("%s: registers not programmed at its first beat, a gap follows", sector.name
              ));
        wait (programming_done);
      end
      for (int beat = 0; beat < sector.beats.size(); beat++) begin
        s_axis_tvalid = 1'b1;
        s_axis_tdata  = sector.beats[beat];
        s_axis_tuser  = TAG_W'(sector.tag);
        s_axis_tlast  = beat == sector.beats.size() - 1;
        @(posedge clk);
        #1;
        if (beat == 0 && index + 1 < sectors.size()) begin
          programming_done = 0;
          fork
            automatic int next = index + 1;
            begin
              program_sector(next);
              programming_done = 1;
            end
          join_none
        end
      end
    end
    s_axis_tvalid = 1'b0;
    s_axis_tlast  = 1'b0;
  endtask

  // Count and check every beat taken
  always @(posedge clk) begin
    if (rst_ni && s_axis_tvalid) begin
      if (s_axis_tready !== 1'b1) begin
        error("s_axis_tready is low while a beat is offered outside reset");
      end else begin
        if (first_beat_cycle < 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
        beats_taken++;
      end
    end
  end

  // Ready in every cycle outside reset
  logic [2:0] out_of_reset;
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) out_of_reset <= '0;
    else out_of_reset <= {out_of_reset[1:0], 1'b1};
  end

  TreadyHigh_A :
  assert property (@(posedge clk) out_of_reset[2] |-> s_axis_tready === 1'b1)
  else error("s_axis_tready fell outside reset");

  // Record each placed group's lane-0 instant from the timing unit
  int place_sector = 0;
  logic [PERIOD_W-1:0] placed_period;
  always @(posedge clk) begin
    jeq_hdr_t header;
    header = u_dut.u_timing.place_hdr_o;
    if (rst_ni && header.valid) begin
      if (!group_position.exists(place_sector)) group_position[place_sector] = {};
      if (header.last) begin
        if (group_position[place_sector].size() != int'(header.index)) begin
          error($sformatf(
                "sector %0d: end record counts %0d groups, %0d placed",
                place_sector,
                header.index,
                group_position[place_sector].size()
                ));
        end
        place_sector++;
      end else begin
        if (int'(header.index) != group_position[place_sector].size()) begin
          error($sformatf("sector %0d: group %0d placed out of order", place_sector, header.index));
        end
        group_position[place_sector].push_back(
            longint'(u_dut.u_timing.base_q) + longint'(placed_period));
      end
    end
    if (u_dut.u_timing.place) placed_period <= u_dut.u_timing.step_q.period;
  end

  // Collect the output symbols and flags
  int out_sector = 0;
  always @(posedge clk) begin
    if (rst_ni && m_axis_tvalid && m_axis_tready) begin
      if (out_sector >= sectors.size()) begin
        error("an output beat after the last sector");
      end else begin
        if (int'(m_axis_tuser[TAG_W-1:0]) != sectors[out_sector].tag) begin
          error($sformatf("%s: output tag %0d", sectors[out_sector].name, m_axis_tuser[TAG_W-1:0]));
        end
        if (!symbols.exists(out_sector)) symbols[out_sector] = {};
        for (int lane = 0; lane < LANES; lane++) begin
          if (m_axis_tkeep[lane])
            symbols[out_sector].push_back(int'($signed(m_axis_tdata[8*lane+:8])));
        end
        if (!m_axis_tlast && m_axis_tuser[M_TUSER_W-1:TAG_W] != '0) begin
          error($sformatf("%s: flags on a beat before the last", sectors[out_sector].name));
        end
        if (m_axis_tlast) begin
          out_flags[out_sector] = m_axis_tuser[M_TUSER_W-1:TAG_W];
          reported.put(out_sector);
          out_sector++;
        end
      end
    end
  end

  // Read the readouts of each sector and write its dump
  task automatic readouts();
    forever begin
      int index;
      jeq_acc_sector sector;
      logic [31:0] last_tag, sync_pos, sse, final_freq, final_phase, check_tag;
      int waited;
      reported.get(index);
      sector = sectors[index];

      // Wait for the sector's report
      waited = 0;
      do begin
        apb_read(AddrLastTag, last_tag);
        waited++;
      end while ((!last_tag[8] || int'(last_tag[3:0]) != sector.tag) && waited < ReportWait);
      if (waited >= ReportWait) begin
        error($sformatf("%s: LAST_TAG never showed its tag", sector.name));
      end
      apb_read(AddrSyncPos, sync_pos);
      apb_read(AddrSse, sse);
      apb_read(AddrFinalFreq, final_freq);
      apb_read(AddrFinalPhase, final_phase);
      apb_read(AddrLastTag, check_tag);
      if (check_tag != last_tag) begin
        error($sformatf("%s: the next sector was reported while its readouts were read", sector.name
              ));
      end
      write_dump(index, sync_pos, sse, final_freq, final_phase);
    end
  endtask

  task automatic write_dump(int index, logic [31:0] sync_pos, logic [31:0] sse,
                            logic [31:0] final_freq, logic [31:0] final_phase);
    jeq_acc_sector sector = sectors[index];
    string path;
    int file;
    int count;
    logic [2:0] flags;
    path = {dump_dir, "/", sector.name, ".dump"};
    file = $fopen(path, "w");
    if (file == 0) $fatal(1, "cannot write %s", path);
    flags = out_flags[index];
    $fdisplay(file, "jeq-dump 1");
    $fdisplay(file, "tag %0d", sector.tag);
    $fdisplay(file, "flags %0d %0d %0d", flags[0], flags[1], flags[2]);
    $fdisplay(file, "sync %0d %0d", sync_pos[31], sync_pos[17:0]);
    $fdisplay(file, "final %0d %0d", final_freq[22:0], final_phase[15:0]);
    $fdisplay(file, "sse %0d", sse);
    $fdisplay(file, "groups %0d", group_position[index].size());
    for (int group = 0; group < group_position[index].size(); group++) begin
      $fdisplay(file, "%0d %0d", group, group_position[index][group]);
    end
    count = symbols[index].size();
    $fdisplay(file, "symbols %0d", count);
    for (int start = 0; start < count; start += 16) begin
      string line;
      line = "";
      for (int position = start; position < start + 16 && position < count; position++) begin
        line = {line, position == start ? "" : " ", $sformatf("%0d", symbols[index][position])};
      end
      $fdisplay(file, "%s", line);
    end
    $fclose(file);
    dumps_written++;
    $display("%s: %0d groups, %0d symbols, flags %b, sync %s at %0d, wrote %s", sector.name,
             group_position[index].size(), count, flags, sync_pos[31] ? "found" : "missed",
             sync_pos[17:0], path);

    // Check the symbol count against the flags
    if (flags == 3'b000 && count != int'(sector.field("data_len"))) begin
      error($sformatf(
            "%s: %0d symbols for a data length of %0d", sector.name, count, sector.field("data_len")
            ));
    end
    if (flags[0] && count != 0) error($sformatf("%s: symbols with SYNC_MISS", sector.name));
    symbols.delete(index);
    group_position.delete(index);
  endtask

  // Run
  initial begin
    logic [31:0] value;
    longint limit;
    rst_ni = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tuser = '0;
    s_axis_tlast = 1'b0;
    m_axis_tready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    read_sectors();
    foreach (sectors[index]) beats_total += sectors[index].beats.size();

    // Reset
    repeat (ResetCycles) @(posedge clk);
    #1 rst_ni = 1'b1;
    repeat (ResetCycles) @(posedge clk);

    // Program the first sector, then stream everything
    program_sector(0);
    programming_done = 1;
    fork
      readouts();
    join_none
    @(posedge clk);
    #1;
    drive();

    // Wait for every dump
    limit = cycle + ReportWait + 64;
    while (dumps_written < sectors.size() && cycle < limit) @(posedge clk);
    if (dumps_written < sectors.size()) begin
      error($sformatf("%0d of %0d sectors written", dumps_written, sectors.size()));
    end

    // Check throughput and the counters
    if (beats_taken != beats_total)
      error($sformatf("%0d of %0d beats taken", beats_taken, beats_total));
    if (last_beat_cycle - first_beat_cycle + 1 != beats_total) begin
      error($sformatf(
            "%0d beats took %0d cycles", beats_total, last_beat_cycle - first_beat_cycle + 1));
    end
    $display("throughput: %0d beats in %0d cycles", beats_taken,
             last_beat_cycle - first_beat_cycle + 1);
    apb_read(AddrSectorCount, value);
    if (value != sectors.size()) error($sformatf("SECTOR_COUNT %0d of %0d", value, sectors.size()));
    apb_read(AddrLostCount, value);
    if (value != 0) error($sformatf("LOST_COUNT %0d", value));
    apb_read(AddrOverflowCount, value);
    if (value != 0) error($sformatf("OVERFLOW_COUNT %0d", value));

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
