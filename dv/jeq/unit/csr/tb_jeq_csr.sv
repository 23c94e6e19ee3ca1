// Register block and configuration slots testbench

`timescale 1ns / 1ps

module tb_jeq_csr;

  import bhr_jeq_pkg::*;

  localparam time ClockPeriod = 1.562ns;
  localparam int ResetCycles = 4;
  localparam int WatchdogCycles = 2_000_000;
  localparam int Words = 1 << (APB_ADDR_W - 2);
  localparam int Counters = 6;
  localparam int TapIndexWidth = $clog2(TAPS_TOTAL);

  typedef enum int {
    NONE,
    RO,
    RW,
    WO,
    RW1C
  } access_e;

  // Register map of the specification, by word
  typedef struct {
    access_e access;
    logic [31:0] mask;
    logic [31:0] reset;
  } word_spec_t;

  word_spec_t map[Words];

  function automatic void define(int offset, access_e access, logic [31:0] mask,
                                 logic [31:0] reset);
    map[offset/4] = '{access : access, mask: mask, reset: reset};
  endfunction

  function automatic void define_map();
    foreach (map[word]) map[word] = '{access : NONE, mask: '0, reset: '0};
    define('h000, RO, 32'hFFFF_FFFF, 32'h4A45_0100);
    define('h004, RW, 32'h0000_0001, 32'h0000_0000);
    define('h008, RW, 32'h00FF_FFFF, 32'h0010_2010);
    define('h00C, RW, 32'h007F_FFFF, 32'h0011_26E9);
    define('h010, RW, 32'h003F_3F3F, 32'h0000_0000);
    define('h014, RW, 32'h1F1F_1F1F, 32'h0605_0404);
    define('h018, RW, 32'h0000_00FF, 32'h0000_0040);
    define('h01C, RW, 32'h0000_0F1F, 32'h0000_0408);
    define('h020, RW, 32'hFFFF_FFFF, 32'h0000_0000);
    define('h024, RW, 32'h03FF_033F, 32'h0040_0010);
    define('h028, RW, 32'h0000_FFFF, 32'h0000_A000);
    define('h02C, RW1C, 32'h0000_001F, 32'h0000_0000);
    define('h030, WO, 32'h0000_0001, 32'h0000_0000);
    for (int counter = 0; counter < Counters; counter++) begin
      define('h040 + 4 * counter, RO, 32'hFFFF_FFFF, 32'h0000_0000);
    end
    define('h060, RO, 32'h0000_010F, 32'h0000_0000);
    define('h064, RO, 32'h8003_FFFF, 32'h0000_0000);
    define('h068, RO, 32'hFFFF_FFFF, 32'h0000_0000);
    define('h06C, RO, 32'h007F_FFFF, 32'h0000_0000);
    define('h070, RO, 32'h0000_FFFF, 32'h0000_0000);
    for (int tap = 0; tap < TAPS_TOTAL; tap++) define('h100 + 4 * tap, RW, 32'h000F_FFFF, '0);
  endfunction

  logic clk_i;
  logic rst_ni;
  int unsigned cycle;
  int errors;
  int checks;
  string test;
  int seed;
  int accesses;

  // APB
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  // Events and the LMS side
  logic take;
  logic [SLOT_W-1:0] take_slot;
  logic [TAG_W-1:0] take_tag;
  logic lost;
  logic report_valid;
  jeq_report_t report;
  logic tap_write;
  logic [TapIndexWidth-1:0] tap_index;
  jeq_tap_t tap_value;
  logic tap_wait;
  jeq_taps_t taps;
  jeq_cfg_t live;
  logic [SLOT_W-1:0] read_slot;
  jeq_cfg_t read_cfg;
  jeq_cfg_t unused_cfg[3];

  // Model state
  logic [31:0] words[Words];
  logic [31:0] counts[Counters];
  logic [4:0] status;
  bit ratio_written;
  bit reported;
  jeq_report_t last_report;
  jeq_cfg_t slot_expected[SLOTS];
  bit slot_written[SLOTS];
  int waits_seen;
  int captures_checked;
  int meets_seen;

  bhr_jeq_csr u_csr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .paddr_i       (paddr),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       (3'b010),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .take_i        (take),
      .lost_i        (lost),
      .live_o        (live),
      .report_valid_i(report_valid),
      .report_i      (report),
      .tap_write_o   (tap_write),
      .tap_index_o   (tap_index),
      .tap_value_o   (tap_value),
      .tap_wait_i    (tap_wait),
      .taps_i        (taps)
  );

  bhr_jeq_cfg u_cfg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .capture_i     (take),
      .capture_slot_i(take_slot),
      .capture_tag_i (take_tag),
      .live_i        (live),
      .timing_slot_i (read_slot),
      .timing_cfg_o  (read_cfg),
      .vit_slot_i    (read_slot + 4'd1),
      .vit_cfg_o     (unused_cfg[0]),
      .lms_slot_i    (read_slot + 4'd2),
      .lms_cfg_o     (unused_cfg[1]),
      .frame_slot_i  (read_slot + 4'd3),
      .frame_cfg_o   (unused_cfg[2])
  );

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

  // Reset the model
  function automatic void model_reset();
    foreach (words[word]) words[word] = map[word].reset;
    foreach (counts[counter]) counts[counter] = '0;
    status = '0;
    ratio_written = 0;
    reported = 0;
    last_report = '0;
  endfunction

  // Read a word as the model holds it
  function automatic logic [31:0] model_read(int word);
    case (word)
      'h02C / 4: return 32'(status);
      'h030 / 4: return '0;
      'h060 / 4: return {23'b0, reported, 4'b0, last_report.tag};
      'h064 / 4: return {last_report.found, 13'b0, last_report.sync_pos};
      'h068 / 4: return last_report.sse;
      'h06C / 4: return 32'(last_report.end_state.freq);
      'h070 / 4: return 32'(last_report.end_state.phase);
      default: begin
        if (word >= 'h040 / 4 && word < 'h040 / 4 + Counters) return counts[word-'h040/4];
        if (word >= 'h100 / 4 && word < 'h100 / 4 + TAPS_TOTAL) begin
          return 32'(unsigned'(taps[word-'h100/4]));
        end
        return words[word];
      end
    endcase
  endfunction

  // Configuration as the specification captures it from the model's words
  function automatic jeq_cfg_t model_cfg(logic [TAG_W-1:0] tag, bit ratio_flag);
    jeq_cfg_t cfg;
    cfg.tag = tag;
    cfg.ratio_written = ratio_flag;
    cfg.freeze = words[1][0];
    cfg.g0 = words[2][7:0];
    cfg.g1 = words[2][15:8];
    cfg.g2 = words[2][23:16];
    cfg.ratio = words[3][22:0];
    cfg.r1_delay = words[4][5:0];
    cfg.r2_delay = words[4][13:8];
    cfg.r2_frac = words[4][21:16];
    cfg.kp_acq = words[5][4:0];
    cfg.ki_acq = words[5][12:8];
    cfg.kp_trk = words[5][20:16];
    cfg.ki_trk = words[5][28:24];
    cfg.acq_groups = words[6][7:0];
    cfg.mu = words[7][4:0];
    cfg.main_tap = words[7][11:8];
    cfg.sync_pattern = words[8];
    cfg.sync_len = words[9][5:0];
    cfg.sync_tol = words[9][9:8];
    cfg.sync_window = words[9][25:16];
    cfg.data_len = words[10][15:0];
    return cfg;
  endfunction

  // Step the model over one clock edge and check what the block does in it
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (pready) fail("pready high in reset");
      model_reset();
    end else begin
      automatic bit access = psel && penable;
      automatic int word = int'(paddr[APB_ADDR_W-1:2]);
      automatic access_e kind = map[word].access;
      automatic bit tap_word = word >= 'h100 / 4 && word < 'h100 / 4 + TAPS_TOTAL;
      automatic bit waits = access && pwrite && tap_word && tap_wait;
      automatic bit complete = access && !waits;
      automatic bit refused = kind == NONE || (pwrite && kind == RO);
      automatic logic [31:0] strobes;
      automatic logic [31:0] old_value;
      automatic logic [31:0] new_value;
      automatic bit clear_counts = 0;
      automatic logic [4:0] status_clear = '0;
      automatic logic [4:0] status_set = '0;
      automatic bit counted[Counters];
      automatic bit ratio_write = 0;

      for (int byte_index = 0; byte_index < 4; byte_index++) begin
        strobes[8*byte_index+:8] = {8{pstrb[byte_index]}};
      end

      // Completion of the access
      if (access) begin
        checks++;
        if (pready != complete)
          fail($sformatf("word %03x: pready %0d, expected %0d", 4 * word, pready, complete));
        if (waits) waits_seen++;
      end
      if (complete) begin
        if (pslverr != refused)
          fail($sformatf(
               "word %03x %s: pslverr %0d, expected %0d",
               4 * word,
               pwrite ? "write" : "read",
               pslverr,
               refused
               ));
        if (!pwrite) begin
          automatic logic [31:0] expected = refused ? '0 : model_read(word);
          if (prdata != expected)
            fail($sformatf("read of %03x: %08x, expected %08x", 4 * word, prdata, expected));
        end else if (!refused) begin
          old_value = model_read(word);
          new_value = ((old_value & ~strobes) | (pwdata & strobes)) & map[word].mask;
          case (kind)
            RW: begin
              if (tap_word) begin
                if (!tap_write || int'(tap_index) != word - 'h100 / 4 ||
                    tap_value != TAP_W'(new_value)) begin
                  fail($sformatf(
                       "TAP %0d write: forwarded %0d index %0d value %05x, expected %05x",
                       word - 'h100 / 4,
                       tap_write,
                       tap_index,
                       tap_value,
                       TAP_W'(new_value)
                       ));
                end
              end else begin
                words[word] = new_value;
                ratio_write = word == 'h00C / 4;
              end
            end
            RW1C: status_clear = 5'(pwdata & strobes);
            WO: clear_counts = pwdata[0] && pstrb[0];
            default: ;
          endcase
        end
      end
      if (tap_write && !(complete && pwrite && tap_word && !refused)) begin
        fail("TAP write forwarded without a TAP write");
      end

      // Events
      foreach (counted[counter]) counted[counter] = 0;
      counted[0] = take || lost;
      counted[4] = lost;
      status_set[1] = lost;
      if (report_valid) begin
        counted[1] = report.flags.sync_miss;
        counted[2] = report.flags.truncated;
        counted[3] = report.flags.overflow;
        counted[5] = report.end_state.clamp;
        status_set[0] = report.end_state.clamp;
        status_set[2] = report.flags.sync_miss;
        status_set[3] = report.flags.truncated;
        status_set[4] = report.flags.overflow;
        if (complete && !pwrite && word >= 'h060 / 4 && word <= 'h070 / 4) meets_seen++;
      end
      if (clear_counts && (|status_set || take || lost)) meets_seen++;
      if (|(status_clear & status_set)) meets_seen++;
      if (ratio_write && take) meets_seen++;

      // Capture of the configuration, with this cycle's write
      if (take) begin
        slot_expected[take_slot] = model_cfg(take_tag, ratio_written || ratio_write);
        slot_written[take_slot]  = 1;
      end
      ratio_written = (ratio_written || ratio_write) && !take;

      // Registers after the edge
      for (int counter = 0; counter < Counters; counter++) begin
        if (clear_counts) counts[counter] = '0;
        else if (counted[counter] && counts[counter] != '1) counts[counter]++;
      end
      status = (status & ~status_clear) | status_set;
      if (report_valid) begin
        reported = 1;
        last_report = report;
      end
    end
  end

  // Check a captured slot in the cycles after its first beat
  always @(negedge clk_i) begin
    if (rst_ni && slot_written[read_slot]) begin
      checks++;
      captures_checked++;
      if (read_cfg != slot_expected[read_slot]) begin
        fail($sformatf(
             "slot %0d holds %h, expected %h", read_slot, read_cfg, slot_expected[read_slot]));
      end
    end
  end

  // One APB transfer, with the setup phase in the cycle after the call
  task automatic apb(bit write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strobe);
    psel <= 1'b1;
    penable <= 1'b0;
    paddr <= addr;
    pwrite <= write;
    pwdata <= write ? data : $urandom;
    pstrb <= write ? strobe : 4'($urandom);
    @(negedge clk_i);
    penable <= 1'b1;
    @(posedge clk_i);
    while (!pready) @(posedge clk_i);
    @(negedge clk_i);
    accesses++;
  endtask

  task automatic apb_idle(int cycles);
    psel <= 1'b0;
    penable <= 1'b0;
    repeat (cycles) @(negedge clk_i);
  endtask

  // Pick an address, mostly mapped
  function automatic logic [APB_ADDR_W-1:0] pick_address();
    int word;
    case ($urandom_range(
        0, 9
    ))
      0: word = $urandom_range(0, Words - 1);
      1, 2: word = 'h100 / 4 + $urandom_range(0, TAPS_TOTAL - 1);
      3: word = 'h040 / 4 + $urandom_range(0, 12);
      default: word = $urandom_range(0, 'h030 / 4);
    endcase
    return APB_ADDR_W'(4 * word + $urandom_range(0, 3));
  endfunction

  // Drive register accesses
  task automatic drive_apb(int count);
    for (int access = 0; access < count; access ++) begin
      automatic bit write = $urandom_range(0, 1);
      automatic logic [APB_ADDR_W-1:0] addr = pick_address();
      automatic logic [31:0] data = $urandom;
      automatic logic [3:0] strobe = ($urandom_range(0, 2) == 0) ? 4'($urandom) : 4'hF;
      if (addr[APB_ADDR_W-1:2] == 'h02C / 4 && $urandom_range(0, 1)) data = '1;
      if (addr[APB_ADDR_W-1:2] == 'h030 / 4 && $urandom_range(0, 3) == 0) data = 32'h1;
      apb(write, addr, data, strobe);
      if ($urandom_range(0, 2) == 0) apb_idle($urandom_range(1, 4));
    end
    apb_idle(1);
  endtask

  // Drive first beats, reports and the LMS side
  localparam jeq_report_t ReportAllFlags = '{
      flags: '1,
      end_state: '{clamp: 1'b1, default: '0},
      default: '0
  };

  bit events_on;

  always @(negedge clk_i) begin
    take <= 1'b0;
    lost <= 1'b0;
    report_valid <= 1'b0;
    if (events_on && psel && !penable && $urandom_range(0, 1)) begin
      // Meet the access of the next cycle with events
      case (paddr[APB_ADDR_W-1:2])
        'h02C / 4, 'h030 / 4, 'h060 / 4, 'h064 / 4, 'h068 / 4: begin
          report_valid <= 1'b1;
          report <= jeq_report_t'({$urandom, $urandom, $urandom, $urandom}) | ReportAllFlags;
          lost <= $urandom_range(0, 1);
        end
        'h00C / 4: begin
          take <= 1'b1;
          take_slot <= SLOT_W'($urandom);
          take_tag <= TAG_W'($urandom);
        end
        default: ;
      endcase
      tap_wait  <= $urandom_range(0, 2) == 0;
      read_slot <= SLOT_W'($urandom);
    end else if (events_on) begin
      case ($urandom_range(
          0, 19
      ))
        0: begin
          take <= 1'b1;
          take_slot <= SLOT_W'($urandom);
          take_tag <= TAG_W'($urandom);
        end
        1: lost <= 1'b1;
        default: ;
      endcase
      if ($urandom_range(0, 9) == 0) begin
        report_valid <= 1'b1;
        report <= jeq_report_t'({$urandom, $urandom, $urandom, $urandom});
      end
      tap_wait <= $urandom_range(0, 2) == 0;
      if ($urandom_range(0, 15) == 0) begin
        for (int tap = 0; tap < TAPS_TOTAL; tap++) taps[tap] <= TAP_W'($urandom);
      end
      read_slot <= SLOT_W'($urandom);
    end else begin
      tap_wait <= 1'b0;
    end
  end

  // Check a narrow counter, which saturates within the run
  localparam int SmallWidth = 6;

  logic small_step;
  logic small_clear;
  logic [SmallWidth-1:0] small_count;
  int small_model;
  int small_saturations;

  bhr_jeq_csr_counter #(
      .WIDTH(SmallWidth)
  ) u_small_counter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (small_step),
      .clear_i(small_clear),
      .count_o(small_count)
  );

  always @(negedge clk_i) begin
    small_step  <= $urandom_range(0, 3) != 0;
    small_clear <= $urandom_range(0, 299) == 0;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      small_model = 0;
    end else begin
      checks++;
      if (small_count != SmallWidth'(small_model)) begin
        fail($sformatf("small counter %0d, expected %0d", small_count, small_model));
      end
      if (small_clear) small_model = 0;
      else if (small_step && small_model < (1 << SmallWidth) - 1) small_model++;
      else if (small_step) small_saturations++;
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
    void'($urandom(seed));
    $display("TEST tb_jeq_csr %s seed %0d", test, seed);
    define_map();
    model_reset();

    // Give the reset a falling edge before the first clock edge
    rst_ni = 1'b1;
    #(ClockPeriod / 4) rst_ni = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    paddr = '0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    small_step = 1'b0;
    small_clear = 1'b0;
    take = 1'b0;
    take_slot = '0;
    take_tag = '0;
    lost = 1'b0;
    report_valid = 1'b0;
    report = '0;
    tap_wait = 1'b0;
    taps = '0;
    read_slot = '0;
    events_on = 0;
    foreach (slot_written[slot]) slot_written[slot] = 0;
    repeat (ResetCycles) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);

    // Every word after reset, then traffic
    for (int word = 0; word < 'h180 / 4; word++) apb(0, APB_ADDR_W'(4 * word), '0, '0);
    events_on = 1;
    if (test == "reset") begin
      drive_apb(300);
      @(negedge clk_i);
      rst_ni = 1'b0;
      foreach (slot_written[slot]) slot_written[slot] = 0;
      repeat (ResetCycles) @(negedge clk_i);
      rst_ni = 1'b1;
      @(negedge clk_i);
      events_on = 0;
      for (int word = 0; word < 'h180 / 4; word++) apb(0, APB_ADDR_W'(4 * word), '0, '0);
      events_on = 1;
      drive_apb(300);
    end else begin
      drive_apb(6000);
    end
    events_on = 0;
    repeat (4) @(negedge clk_i);

    if (waits_seen == 0) fail("no TAP write waited");
    if (captures_checked == 0) fail("no captured slot was checked");
    if (test == "random" && meets_seen < 10)
      fail($sformatf("only %0d meetings of requests", meets_seen));
    if (small_saturations == 0) fail("the narrow counter never saturated");
    $display(
        "summary: %0d accesses, %0d waits, %0d captures checked, %0d meetings, %0d checks, %0d errors",
        accesses, waits_seen, captures_checked, meets_seen, checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
