// Register block testbench

`timescale 1ns / 1ps

module tb_csr;

  import bhr_pkg::*;
  import bhr_csr_pkg::*;
  import csr_tb_pkg::*;

  localparam time ClockPeriod = 1.666ns;
  localparam int ResetCycles = 4;
  localparam int SmallCountWidth = 5;
  localparam int SmallCounterWidth = 8;
  localparam int SmallCounterStep = 3;

  logic clk_i;
  logic rst_ni;
  int unsigned cycle;
  int errors;
  int checks;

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

  // Register outputs
  logic clip_erase;
  bhr_dpctl_t dpctl;
  bhr_bank_cfg_t bank_cfg;
  bhr_bank_cmd_t bank_cmd;
  bhr_rls_cfg_t rls_cfg;
  logic bank_req_valid;
  logic bank_pending;
  bhr_bank_req_t bank_req;

  // Stimulus of the other units
  logic bank_req_done;
  logic [APB_DATA_W-1:0] bank_rdata;
  logic [NPAT-1:0] entry_dirty;
  logic [NPAT-1:0] entry_select;
  bhr_owner_t [NPAT-1:0] entry_owner;
  logic init_busy;
  logic init_done;
  logic busy;
  logic [2:0] status_level;
  bhr_in_ev_t in_ev;
  bhr_coef_ev_t coef_ev;
  bhr_rls_ev_t rls_ev;
  logic cand_valid;
  bhr_cand_t cand;

  // Small instances for the saturation and the bit cap
  logic [SmallCounterStep-1:0] small_step;
  logic small_clear;
  logic [SmallCounterWidth-1:0] small_count;
  bhr_csr_quality_fig_t small_quality;

  counter_model counters;
  quality_model quality;
  bit take_entries;

  bhr_csr u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .paddr_i         (paddr),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (3'b000),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .clip_erase_o    (clip_erase),
      .dpctl_o         (dpctl),
      .bank_cfg_o      (bank_cfg),
      .bank_cmd_o      (bank_cmd),
      .rls_cfg_o       (rls_cfg),
      .bank_req_valid_o(bank_req_valid),
      .bank_pending_o  (bank_pending),
      .bank_req_o      (bank_req),
      .bank_req_done_i (bank_req_done),
      .bank_req_err_i  (1'b0),
      .bank_rdata_i    (bank_rdata),
      .entry_dirty_i   (entry_dirty),
      .entry_select_i  (entry_select),
      .entry_owner_i   (entry_owner),
      .init_busy_i     (init_busy),
      .init_done_i     (init_done),
      .busy_i          (busy),
      .status_level_i  (status_level),
      .in_ev_i         (in_ev),
      .coef_ev_i       (coef_ev),
      .rls_ev_i        (rls_ev),
      .cand_valid_i    (cand_valid),
      .cand_i          (cand)
  );

  bhr_csr_counter #(
      .WIDTH (SmallCounterWidth),
      .STEP_W(SmallCounterStep),
      .DELAY (1),
      .LOW_W (SmallCounterWidth / 2)
  ) u_small_counter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (small_step),
      .clear_i(small_clear),
      .count_o(small_count)
  );

  bhr_csr_quality #(
      .COUNT_W(SmallCountWidth)
  ) u_small_quality (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cand_valid_i(cand_valid),
      .cand_i      (cand),
      .low_thresh_i(u_csr.low_thresh_q),
      .quality_o   (small_quality)
  );

  // Generate the clock and count cycles
  // Stimulus changes at the falling edge, so that the value of cycle there names the cycle in
  // which the block sees it, and results are sampled at the rising edge that ends the cycle.
  initial begin
    clk_i = 1'b0;
    forever #(ClockPeriod / 2) clk_i = ~clk_i;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  // Answer bank requests
  // A write takes the entry when take_entries is set, reported one cycle after the read cycle
  // as the bank does.
  initial begin
    bank_req_done = 1'b0;
    bank_rdata = '0;
    coef_ev.fw_took_entry = 1'b0;
    forever begin
      @(negedge clk_i);
      if (bank_req_valid && !bank_req_done) begin
        @(negedge clk_i);
        coef_ev.fw_took_entry = bank_req.write && take_entries;
        @(negedge clk_i);
        coef_ev.fw_took_entry = 1'b0;
        repeat (2) @(negedge clk_i);
        bank_rdata = {16'hB000, 3'b000, bank_req.pattern, bank_req.field, 4'h0};
        bank_req_done = 1'b1;
        @(negedge clk_i);
        bank_req_done = 1'b0;
      end
    end
  end

  // Report a mismatch
  function automatic void check(string what, longint unsigned seen, longint unsigned expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      $display("MISMATCH [cycle %0d] %s: expected %h, seen %h", cycle, what, expected, seen);
    end
  endfunction

  // Wait for the falling edge in a given cycle, or go on at once when it has passed
  task automatic wait_cycle(int unsigned target);
    if (cycle > target) $fatal(1, "cycle %0d has passed (now %0d)", target, cycle);
    while (!(cycle == target && clk_i == 1'b0)) @(negedge clk_i);
  endtask

  // One APB transfer, with its setup phase at the next falling edge or in a given cycle
  task automatic apb(input logic [APB_ADDR_W-1:0] addr, input bit write,
                     input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strb,
                     output logic [APB_DATA_W-1:0] rdata, output bit err, output int unsigned done,
                     input int setup = -1);
    if (setup < 0) @(negedge clk_i);
    else wait_cycle(setup);
    paddr = addr;
    pwrite = write;
    pwdata = write ? wdata : 'x;
    pstrb = write ? strb : '0;
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk_i);
    penable = 1'b1;
    do @(posedge clk_i); while (!pready);
    rdata = prdata;
    err   = pslverr;
    done  = cycle;
    @(negedge clk_i);
    psel = 1'b0;
    penable = 1'b0;
    paddr = 'x;
    pwrite = 'x;
    pwdata = 'x;
  endtask

  task automatic read_reg(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] rdata,
                          output int unsigned done, input int setup = -1);
    bit err;
    apb(addr, 1'b0, '0, '0, rdata, err, done, setup);
    check($sformatf("read %04h error", addr), err, 0);
  endtask

  task automatic write_reg(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] wdata,
                           output int unsigned done, input int setup = -1);
    logic [APB_DATA_W-1:0] rdata;
    bit err;
    apb(addr, 1'b1, wdata, 4'hF, rdata, err, done, setup);
    check($sformatf("write %04h error", addr), err, 0);
  endtask

  // Read so that the transfer completes in a given cycle
  task automatic read_at(input logic [APB_ADDR_W-1:0] addr, input int unsigned complete,
                         output logic [APB_DATA_W-1:0] rdata);
    int unsigned done;
    read_reg(addr, rdata, done, complete - 1);
    if (done != complete) $fatal(1, "read of %04h completed in %0d, not %0d", addr, done, complete);
  endtask

  // Header against the register package
  function automatic int unsigned rtl_access_code(bhr_csr_access_e access);
    case (access)
      ACC_RO:  return hdr_access_code("RO");
      ACC_RW:  return hdr_access_code("RW");
      ACC_WO:  return hdr_access_code("WO");
      ACC_W1C: return hdr_access_code("W1C");
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic bhr_csr_word_u rtl_reset(bhr_csr_reg_e index);
    bhr_csr_word_u word = '0;
    case (index)
      REG_ID: word.raw = ID_VALUE;
      REG_CTRL: word.ctrl.clip_erase = CTRL_CLIP_ERASE_RESET;
      REG_LLR_SCALE: begin
        word.llr_scale.sa = SA_RESET;
        word.llr_scale.so = SO_RESET;
      end
      REG_PR_TARGET: begin
        word.pr_target.g0 = PR_G0_RESET;
        word.pr_target.g1 = PR_G1_RESET;
        word.pr_target.g2 = PR_G2_RESET;
      end
      REG_INIT_VAR: word.init_var.init_var = INIT_VAR_RESET;
      REG_INIT_DELTA: word.raw = INIT_DELTA_RESET;
      REG_ADAPT_CTRL: begin
        word.adapt_ctrl.train_en = TRAIN_EN_RESET;
        word.adapt_ctrl.dd_en = DD_EN_RESET;
        word.adapt_ctrl.forget_k = FORGET_K_RESET;
        word.adapt_ctrl.threshold = THRESHOLD_RESET;
        word.adapt_ctrl.margin = MARGIN_RESET;
      end
      REG_P_LIMIT: word.raw = P_LIMIT_RESET;
      REG_VAR_FLOOR: word.var_limit.value = VAR_FLOOR_RESET;
      REG_VAR_CEIL: word.var_limit.value = VAR_CEIL_RESET;
      REG_QUALITY_CTRL: word.quality_ctrl.low_thresh = LOW_THRESH_RESET;
      default: ;
    endcase
    return word;
  endfunction

  // Bits of a field in the register package, 0 for a field it does not have
  function automatic logic [APB_DATA_W-1:0] rtl_field(string register, string field);
    bhr_csr_word_u word = '0;
    case ({
      register, ".", field
    })
      "CTRL.CLIP_ERASE": word.ctrl.clip_erase = '1;
      "LLR_SCALE.SA": word.llr_scale.sa = '1;
      "LLR_SCALE.SO": word.llr_scale.so = '1;
      "PR_TARGET.G0": word.pr_target.g0 = '1;
      "PR_TARGET.G1": word.pr_target.g1 = '1;
      "PR_TARGET.G2": word.pr_target.g2 = '1;
      "INIT_VAR.VALUE": word.init_var.init_var = '1;
      "INIT_DELTA.VALUE": word.raw = '1;
      "CMD.INIT": word.cmd.init = '1;
      "CMD.FW_COMMIT": word.cmd.fw_commit = '1;
      "CMD.FW_DISCARD": word.cmd.fw_discard = '1;
      "CMD.CLEAR_STATS": word.cmd.clear_stats = '1;
      "STATUS.INIT_BUSY": word.status.init_busy = '1;
      "STATUS.STATUS_LEVEL": word.status.level = '1;
      "STATUS.INIT_DONE": word.status.init_done = '1;
      "STATUS.BUSY": word.status.busy = '1;
      "ERROR.TAG_CHANGE": word.error.errors.tag_change = '1;
      "ERROR.TRAINING_CHANGE": word.error.errors.training_change = '1;
      "ERROR.OVERLENGTH": word.error.errors.overlength = '1;
      "ERROR.DIVERGENCE": word.error.errors.divergence = '1;
      "ADAPT_CTRL.TRAIN_EN": word.adapt_ctrl.train_en = '1;
      "ADAPT_CTRL.DD_EN": word.adapt_ctrl.dd_en = '1;
      "ADAPT_CTRL.FORGET_K": word.adapt_ctrl.forget_k = '1;
      "ADAPT_CTRL.THRESHOLD": word.adapt_ctrl.threshold = '1;
      "ADAPT_CTRL.MARGIN": word.adapt_ctrl.margin = '1;
      "P_LIMIT.VALUE": word.raw = '1;
      "VAR_FLOOR.VALUE": word.var_limit.value = '1;
      "VAR_CEIL.VALUE": word.var_limit.value = '1;
      "QUALITY_CTRL.LOW_THRESH": word.quality_ctrl.low_thresh = '1;
      "QUALITY.TAG": word.quality.tag = '1;
      "QUALITY.VALID": word.quality.valid = '1;
      "QUALITY.MEAN": word.quality.mean = '1;
      "QUALITY_LOW.VALUE": word.quality_count.count = '1;
      "QUALITY_BITS.VALUE": word.quality_count.count = '1;
      "ENTRY_STATE.DIRTY": word.entry_state.dirty = '1;
      "ENTRY_STATE.SELECT": word.entry_state.select = '1;
      "ENTRY_STATE.OWNER_FW": word.entry_state.owner_fw = '1;
      "ENTRY_STATE.OWNER_TAG": word.entry_state.owner_tag = '1;
      default: ;
    endcase
    return word.raw;
  endfunction

  // Fields of a header register, by mask
  function automatic logic [APB_DATA_W-1:0] header_fields(string register);
    logic [APB_DATA_W-1:0] mask = '0;
    for (int index = 0; index < hdr_field_count(); index++) begin
      if (hdr_field_register(index) == register) mask |= hdr_field_mask(index);
    end
    return mask;
  endfunction

  function automatic bit header_has_fields(string register);
    for (int index = 0; index < hdr_field_count(); index++) begin
      if (hdr_field_register(index) == register) return 1;
    end
    return 0;
  endfunction

  // Compare the header with the register package
  task automatic test_header();
    bhr_csr_reg_e index;
    int found;
    bhr_csr_dec_t dec;

    $display("header: %0d registers, %0d fields", hdr_register_count(), hdr_field_count());

    // Check every register word of the package against the header
    index = index.first();
    forever begin
      string name = index.name().substr(4, index.name().len() - 1);
      found = -1;
      for (int row = 0; row < hdr_register_count(); row++) begin
        if (hdr_register_name(row) == name) found = row;
      end
      if (found < 0) begin
        errors++;
        $display("MISMATCH register %s of the package is not in the header", name);
      end else begin
        check({name, " offset"}, hdr_register_offset(found), 4 * int'(index));
        check({name, " access"}, hdr_register_access(found), rtl_access_code(reg_access(index)));
        if (hdr_register_has_reset(found) != 0) begin
          check({name, " reset"}, hdr_register_reset(found), rtl_reset(index));
        end
      end
      if (index == index.last()) break;
      index = index.next();
    end

    // Check every header register against the package and its decode
    for (int row = 0; row < hdr_register_count(); row++) begin
      dec = csr_decode(APB_ADDR_W'(hdr_register_offset(row)), 1'b0);
      check({hdr_register_name(row), " decodes as a register"}, dec.target, TGT_REG);
      check({hdr_register_name(row), " word"}, dec.index, hdr_register_offset(row) / 4);
    end

    // Check every field position and width
    for (int row = 0; row < hdr_field_count(); row++) begin
      string what = {hdr_field_register(row), ".", hdr_field_name(row)};
      check({what, " mask"}, hdr_field_mask(row), ((64'd1 << hdr_field_width(row
            )) - 1) << hdr_field_shift(row));
      check({what, " bits"}, rtl_field(hdr_field_register(row), hdr_field_name(row)),
            hdr_field_mask(row));
    end

    // Check the indexed regions
    for (int pattern = 0; pattern < int'(hdr_pattern_count()); pattern++) begin
      dec = csr_decode(APB_ADDR_W'(hdr_update_count_offset(pattern)), 1'b0);
      check($sformatf("UPDATE_COUNT[%0d] target", pattern), dec.target, TGT_PCOUNT);
      check($sformatf("UPDATE_COUNT[%0d] offset", pattern), hdr_update_count_offset(pattern),
            PATTERN_COUNT_BASE + 4 * pattern);
      check($sformatf("SKIP_COUNT[%0d] offset", pattern), hdr_skip_count_offset(pattern),
            SKIP_COUNT_BASE + 4 * pattern);
      dec = csr_decode(APB_ADDR_W'(hdr_entry_state_offset(pattern)), 1'b0);
      check($sformatf("ENTRY_STATE[%0d] target", pattern), dec.target, TGT_ENTRY);
      check($sformatf("ENTRY_STATE[%0d] pattern", pattern), dec.pattern, pattern);
      for (int field = 0; field < int'(hdr_field_index_count()); field++) begin
        dec = csr_decode(APB_ADDR_W'(hdr_shadow_offset(pattern, field)), 1'b1);
        check($sformatf("SHADOW[%0d].%0d", pattern, field), {
              dec.target, dec.active, dec.pattern, dec.field}, {
              TGT_BANK, 1'b0, PAT_W'(pattern), FIELD_W'(field)});
        dec = csr_decode(APB_ADDR_W'(hdr_active_offset(pattern, field)), 1'b0);
        check($sformatf("ACTIVE[%0d].%0d", pattern, field), {
              dec.target, dec.active, dec.pattern, dec.field}, {
              TGT_BANK, 1'b1, PAT_W'(pattern), FIELD_W'(field)});
      end
    end
    for (int field = 0; field < int'(hdr_field_index_count()); field++) begin
      check($sformatf("bank field %0d", field), hdr_bank_field(field), field);
    end
    check("bank field count", hdr_field_index_count(), int'(FLD_P22) + 1);
    check("pattern count", hdr_pattern_count(), NPAT);
  endtask

  // Reset values, writable bits and errors through APB
  task automatic test_registers();
    logic [APB_DATA_W-1:0] rdata;
    int unsigned done;
    bit err;

    $display("registers: reset values and writable bits");
    for (int row = 0; row < hdr_register_count(); row++) begin
      string name = hdr_register_name(row);
      logic [APB_ADDR_W-1:0] addr = APB_ADDR_W'(hdr_register_offset(row));
      int unsigned access = hdr_register_access(row);
      logic [APB_DATA_W-1:0] fields = header_has_fields(name) ? header_fields(name) : '1;

      // Read the reset value
      apb(addr, 1'b0, '0, '0, rdata, err, done);
      check({name, " read error"}, err, 0);
      if (hdr_register_has_reset(row) != 0) begin
        check({name, " reset value"}, rdata, access == hdr_access_code("WO"
              ) ? 0 : hdr_register_reset(row));
      end

      // Write ones and zeros
      if (access == hdr_access_code("RO")) begin
        apb(addr, 1'b1, '1, 4'hF, rdata, err, done);
        check({name, " write error"}, err, 1);
        apb(addr, 1'b0, '0, '0, rdata, err, done);
        if (hdr_register_has_reset(row) != 0) begin
          check({name, " after refused write"}, rdata, hdr_register_reset(row));
        end
      end else if (access == hdr_access_code("RW")) begin
        write_reg(addr, '1, done);
        read_reg(addr, rdata, done);
        check({name, " ones"}, rdata, fields);
        write_reg(addr, 32'h5A5A_5A5A, done);
        apb(addr, 1'b1, 32'hFFFF_FFFF, 4'b0101, rdata, err, done);
        read_reg(addr, rdata, done);
        check({name, " strobed"}, rdata, (32'h5A5A_5A5A & ~32'h00FF_00FF | 32'h00FF_00FF) & fields);
        write_reg(addr, hdr_register_reset(row), done);
      end
    end

    // Check the adaptation controls against the header fields
    write_reg(16'h0030, 32'h003F_3F73, done);
    write_reg(16'h0034, 32'h8765_4321, done);
    write_reg(16'h0038, 32'h0012_3456, done);
    write_reg(16'h003C, 32'h00AB_CDEF, done);
    write_reg(16'h0014, 32'h0400_0001, done);
    @(negedge clk_i);
    check("rls_cfg train_en", rls_cfg.train_en, 1);
    check("rls_cfg dd_en", rls_cfg.dd_en, 1);
    check("rls_cfg forget_k", rls_cfg.forget_k, 7);
    check("rls_cfg threshold", rls_cfg.threshold, 6'h3F);
    check("rls_cfg margin", rls_cfg.margin, 6'h3F);
    check("rls_cfg p_limit", rls_cfg.p_limit, 32'h8765_4321);
    check("rls_cfg var_floor", rls_cfg.var_floor, 24'h12_3456);
    check("rls_cfg var_ceil", rls_cfg.var_ceil, 24'hAB_CDEF);
    check("rls_cfg delta", rls_cfg.delta, 32'h0400_0001);
    write_reg(16'h0030, 32'h0004_0880, done);
    write_reg(16'h0034, P_LIMIT_RESET, done);
    write_reg(16'h0038, 32'(VAR_FLOOR_RESET), done);
    write_reg(16'h003C, 32'(VAR_CEIL_RESET), done);
    write_reg(16'h0014, INIT_DELTA_RESET, done);

    // Check the unmapped offsets and the pattern counters
    $display("registers: unmapped offsets and pattern counters");
    for (int offset = 16'h06C; offset < 16'h100; offset += 4) begin
      apb(APB_ADDR_W'(offset), 1'b0, '0, '0, rdata, err, done);
      check($sformatf("unmapped %04h error", offset), err, 1);
      check($sformatf("unmapped %04h data", offset), rdata, 0);
    end
    for (int offset = 16'h200; offset < 16'h1000; offset += 16'h1DC) begin
      apb(APB_ADDR_W'(offset), 1'b0, '0, '0, rdata, err, done);
      check($sformatf("unmapped %04h error", offset), err, 1);
    end
    for (int pattern = 0; pattern < NPAT; pattern++) begin
      apb(APB_ADDR_W'(hdr_update_count_offset(pattern)), 1'b0, '0, '0, rdata, err, done);
      check($sformatf("UPDATE_COUNT[%0d] after reset", pattern), {err, rdata}, 0);
      apb(APB_ADDR_W'(hdr_skip_count_offset(pattern)), 1'b1, '1, 4'hF, rdata, err, done);
      check($sformatf("SKIP_COUNT[%0d] write error", pattern), err, 1);
    end

    // Check STATUS and ENTRY_STATE against their inputs
    @(negedge clk_i);
    init_busy = 1'b1;
    status_level = 3'd5;
    init_done = 1'b0;
    busy = 1'b1;
    read_reg(16'h001C, rdata, done);
    check("STATUS", rdata, 32'h0000_002B);
    init_busy = 1'b0;
    status_level = 3'd0;
    init_done = 1'b1;
    busy = 1'b0;
    read_reg(16'h001C, rdata, done);
    check("STATUS", rdata, 32'h0000_0010);
    for (int pattern = 0; pattern < NPAT; pattern += 7) begin
      entry_dirty = 32'(1) << pattern;
      entry_select = ~(32'(1) << pattern);
      entry_owner[pattern] = '{fw: 1'b0, tag: TAG_W'(pattern)};
      read_reg(APB_ADDR_W'(hdr_entry_state_offset(pattern)), rdata, done);
      check($sformatf("ENTRY_STATE[%0d]", pattern), rdata, {pattern[3:0], 3'b001});
      check("ENTRY_STATE fields", rdata & ~hdr_entry_state_mask(), 0);
    end
  endtask

  // Drive one event of each kind in a given cycle, as its source reports it
  task automatic event_at(string kind, int unsigned event_cycle, int unsigned pattern = 0);
    int unsigned report = kind == "sector" ? event_cycle : event_cycle + 1;
    wait_cycle(report);
    case (kind)
      "framing": begin
        in_ev.tag_change = 1'b1;
        in_ev.overlength = 1'b1;
        counters.add(16'h024, event_cycle, 2);
      end
      "erased": begin
        in_ev.erased = 2'b11;
        counters.add(16'h060, event_cycle, 2);
      end
      "clip": begin
        in_ev.clipped = 2'b10;
        counters.add(16'h064, event_cycle, 1);
      end
      "dropped": begin
        coef_ev.status_dropped = 1'b1;
        counters.add(16'h028, event_cycle, 1);
      end
      "discard": begin
        coef_ev.discarded = 6'd32;
        counters.add(16'h05C, event_cycle, 32);
      end
      "update": begin
        rls_ev.update  = 1'b1;
        rls_ev.pattern = PAT_W'(pattern);
        counters.add(hdr_update_count_offset(pattern), event_cycle, 1);
      end
      "skip_busy": begin
        rls_ev.skip_busy = 1'b1;
        rls_ev.pattern   = PAT_W'(pattern);
        counters.add(hdr_skip_count_offset(pattern), event_cycle, 1);
      end
      "skip_owner": begin
        rls_ev.skip_owner = 1'b1;
        counters.add(16'h054, event_cycle, 1);
      end
      "skip_hold": begin
        rls_ev.skip_hold = 1'b1;
        counters.add(16'h058, event_cycle, 1);
      end
      "diverge": begin
        rls_ev.diverge = 1'b1;
        counters.add(16'h050, event_cycle, 1);
      end
      "sector": begin
        cand_valid = 1'b1;
        cand.first = 1'b1;
        cand.last  = 1'b1;
        counters.add(16'h068, event_cycle, 1);
      end
      default: $fatal(1, "no event kind %s", kind);
    endcase
    @(negedge clk_i);
    idle_events();
  endtask

  function automatic void idle_events();
    in_ev = '0;
    coef_ev.status_dropped = 1'b0;
    coef_ev.status_applied = 1'b0;
    coef_ev.discarded = '0;
    rls_ev = '0;
    cand_valid = 1'b0;
    cand = '0;
  endfunction

  function automatic int unsigned kind_address(string kind, int unsigned pattern);
    case (kind)
      "framing": return 16'h024;
      "erased": return 16'h060;
      "clip": return 16'h064;
      "dropped": return 16'h028;
      "discard": return 16'h05C;
      "update": return hdr_update_count_offset(pattern);
      "skip_busy": return hdr_skip_count_offset(pattern);
      "skip_owner": return 16'h054;
      "skip_hold": return 16'h058;
      "diverge": return 16'h050;
      "sector": return 16'h068;
      default: return 0;
    endcase
  endfunction

  // Read a counter so that it completes in a given cycle and check it against the model
  task automatic check_counter_at(int unsigned address, int unsigned complete);
    logic [APB_DATA_W-1:0] rdata;
    read_at(APB_ADDR_W'(address), complete, rdata);
    check($sformatf("counter %04h read in %0d", address, complete), rdata, counters.expected(
          address, complete));
  endtask

  // Event to read timing, clears and a random mix of events
  task automatic test_counters(int unsigned seed, int unsigned cycles);
    string kinds[] = '{
        "framing",
        "erased",
        "clip",
        "dropped",
        "discard",
        "update",
        "skip_busy",
        "skip_owner",
        "skip_hold",
        "diverge",
        "sector"
    };
    int unsigned start;
    int unsigned done;
    int unsigned pattern;
    logic [APB_DATA_W-1:0] rdata;

    // Check each event against reads three and four cycles later
    $display("counters: COUNT_LAT of every source");
    foreach (kinds[index]) begin
      pattern = (7 * index) % NPAT;
      start   = cycle + 4;
      event_at(kinds[index], start, pattern);
      check_counter_at(kind_address(kinds[index], pattern), start + COUNT_LAT - 1);
      start = cycle + 4;
      event_at(kinds[index], start, pattern);
      check_counter_at(kind_address(kinds[index], pattern), start + COUNT_LAT);
    end

    // Check the sticky bits set above
    read_reg(16'h0020, rdata, done);
    check("ERROR after framing and divergence", rdata, 32'h0000_000D);
    write_reg(16'h0020, 32'h0000_000F, done);
    read_reg(16'h0020, rdata, done);
    check("ERROR after clear", rdata, 0);

    // Check that a set wins over a clear in the same cycle
    start = cycle + 4;
    fork
      event_at("framing", start - 1);
      write_reg(16'h0020, 32'h0000_000F, done, start - 1);
    join
    read_reg(16'h0020, rdata, done);
    check("ERROR set in the cycle of its clear", rdata, 32'h0000_0005);
    write_reg(16'h0020, 32'h0000_000F, done);

    // Check that a bank access waits for the initialization pass
    $display("counters: bank access during an initialization pass");
    fork
      begin
        wait_cycle(cycle + 1);
        init_busy = 1'b1;
        repeat (6) begin
          @(posedge clk_i);
          check("no pending access during the pass", bank_pending, 0);
        end
        @(negedge clk_i);
        init_busy = 1'b0;
      end
      begin
        bit err;
        wait_cycle(cycle + 2);
        apb(APB_ADDR_W'(hdr_active_offset(9, 8)), 1'b0, '0, '0, rdata, err, done);
        check("bank read after the pass", {err, rdata}, {1'b0, 16'hB000, 3'b000, 5'd9, 4'd8, 4'h0});
      end
    join

    // Check that a clear keeps the events from three cycles before it on
    $display("counters: CLEAR_STATS boundary");
    foreach (kinds[index]) begin
      pattern = (5 * index + 3) % NPAT;
      start   = cycle + 8;
      fork
        begin
          event_at(kinds[index], start - 4, pattern);
          event_at(kinds[index], start - 3, pattern);
        end
        begin
          write_reg(16'h0018, 32'h0000_0008, done, start - 1);
          if (done != start) $fatal(1, "clear completed in %0d, not %0d", done, start);
          counters.clear(done);
        end
      join
      check_counter_at(kind_address(kinds[index], pattern), cycle + 2);
      check_counter_at(kind_address(kinds[index], pattern), cycle + 6);
    end

    // Check the take of an entry by a firmware bank write
    $display("counters: FW_TOOK_COUNT at the completing cycle");
    take_entries = 1'b1;
    for (int write = 0; write < 3; write++) begin
      logic [APB_DATA_W-1:0] unused_rdata;
      bit err;
      apb(APB_ADDR_W'(hdr_shadow_offset(write, 1)), 1'b1, 32'h1234, 4'hF, unused_rdata, err, done);
      counters.add(16'h02C, done, 1);
      check_counter_at(16'h02C, done + COUNT_LAT - 1);
      check_counter_at(16'h02C, done + COUNT_LAT + 2);
    end
    take_entries = 1'b0;
    begin
      bit err;
      apb(APB_ADDR_W'(hdr_shadow_offset(3, 1)), 1'b0, '0, '0, rdata, err, done);
      check("bank read error", err, 0);
    end
    check("bank read data", rdata, {16'hB000, 3'b000, 5'd3, 4'd1, 4'h0});
    check_counter_at(16'h02C, cycle + 8);

    // Run every source at random with random reads and clears
    $display("counters: %0d cycles of random events", cycles);
    start = cycle + 2;
    fork
      begin
        for (int unsigned now = start; now < start + cycles; now++) begin
          wait_cycle(now);
          idle_events();
          if ($urandom_range(3) == 0) in_ev.tag_change = 1'b1;
          if ($urandom_range(7) == 0) in_ev.overlength = 1'b1;
          in_ev.erased = 2'($urandom_range(3));
          in_ev.clipped = 2'($urandom_range(3));
          coef_ev.status_dropped = $urandom_range(5) == 0;
          coef_ev.discarded = $urandom_range(9) == 0 ? 6'($urandom_range(32)) : '0;
          case ($urandom_range(
              4
          ))
            0: rls_ev.update = 1'b1;
            1: rls_ev.skip_busy = 1'b1;
            2: rls_ev.skip_owner = 1'b1;
            3: rls_ev.skip_hold = 1'b1;
            default: ;
          endcase
          rls_ev.pattern = $urandom_range(3) == 0 ? '0 : PAT_W'($urandom_range(NPAT - 1));
          rls_ev.diverge = $urandom_range(6) == 0;
          cand_valid = $urandom_range(2) == 0;
          cand.last = $urandom_range(1);
          cand.first = 1'b1;

          // Log the events of the reports above
          counters.add(16'h024, now - 1, int'(in_ev.tag_change) + int'(in_ev.overlength));
          counters.add(16'h060, now - 1, int'(in_ev.erased[0]) + int'(in_ev.erased[1]));
          counters.add(16'h064, now - 1, int'(in_ev.clipped[0]) + int'(in_ev.clipped[1]));
          counters.add(16'h028, now - 1, coef_ev.status_dropped);
          counters.add(16'h05C, now - 1, coef_ev.discarded);
          if (rls_ev.update) counters.add(hdr_update_count_offset(rls_ev.pattern), now - 1, 1);
          if (rls_ev.skip_busy) counters.add(hdr_skip_count_offset(rls_ev.pattern), now - 1, 1);
          counters.add(16'h054, now - 1, rls_ev.skip_owner);
          counters.add(16'h058, now - 1, rls_ev.skip_hold);
          counters.add(16'h050, now - 1, rls_ev.diverge);
          counters.add(16'h068, now, cand_valid && cand.last);
        end
        wait_cycle(start + cycles);
        idle_events();
      end
      begin
        while (cycle + 8 < start + cycles) begin
          int unsigned address;
          case ($urandom_range(
              3
          ))
            0: address = hdr_update_count_offset($urandom_range(3) == 0 ? 0 : $urandom_range(31));
            1: address = hdr_skip_count_offset($urandom_range(3) == 0 ? 0 : $urandom_range(31));
            default: address = kind_address(kinds[$urandom_range(kinds.size()-1)], 0);
          endcase
          if ($urandom_range(40) == 0) begin
            write_reg(16'h0018, 32'h0000_0008, done);
            counters.clear(done);
          end else begin
            read_reg(APB_ADDR_W'(address), rdata, done);
            check($sformatf("counter %04h read in %0d", address, done), rdata, counters.expected(
                  address, done));
          end
        end
      end
    join

    // Check the saturating counter at a small width
    $display("counters: saturation and clear at 8 bits");
    begin
      longint unsigned expected_count = 0;
      longint unsigned added;
      @(negedge clk_i);
      small_clear = 1'b1;
      small_step  = '0;
      @(negedge clk_i);
      small_clear = 1'b0;
      repeat (3) @(negedge clk_i);
      for (int unsigned now = 0; now < 600; now++) begin
        @(negedge clk_i);
        check("small counter", small_count, expected_count);
        added = small_step;
        small_clear = $urandom_range(150) == 0;
        if (small_clear) expected_count = added;
        else expected_count = expected_count + added > 255 ? 255 : expected_count + added;
        small_step = SmallCounterStep'($urandom_range(7));
      end
      small_step  = '0;
      small_clear = 1'b0;
    end
  endtask

  // Sector quality against the model, through APB and on the small instance
  task automatic test_quality(int unsigned cycles);
    int unsigned start = cycle + 2;
    int unsigned done;
    logic [APB_DATA_W-1:0] rdata;
    int sector_beats = 0;
    int beats_left = 0;
    logic [TAG_W-1:0] tag = '0;

    $display("quality: %0d cycles of sectors with stalls", cycles);
    fork
      // Send transfers
      begin
        for (int unsigned now = start; now < start + cycles; now++) begin
          wait_cycle(now);
          idle_events();
          if (now + 40 < start + cycles && $urandom_range(3) != 0) begin
            bit first = beats_left == 0;
            if (first) begin
              case ($urandom_range(
                  4
              ))
                0: beats_left = 1;
                1: beats_left = $urandom_range(2, 20);
                default: beats_left = $urandom_range(1, 120);
              endcase
              tag = TAG_W'($urandom);
            end
            cand_valid = 1'b1;
            cand.first = first;
            cand.last = beats_left == 1;
            cand.tag = tag;
            cand.bit0.appmag = $urandom_range(3) == 0 ? APPMAG_W'($urandom_range(8)) :
                APPMAG_W'($urandom);
            cand.bit1.appmag = $urandom_range(3) == 0 ? APPMAG_W'($urandom_range(8)) :
                APPMAG_W'($urandom);
            quality.transfer(now, cand.first, cand.last, cand.tag, cand.bit0.appmag,
                             cand.bit1.appmag);
            beats_left--;
          end
        end
        wait_cycle(start + cycles);
        idle_events();
      end

      // Read the figures back to back, and change the threshold now and then
      begin
        while (cycle + 4 < start + cycles + QUALITY_LAT) begin
          quality_model::figures_t figures;
          case ($urandom_range(
              9
          ))
            0: begin
              int unsigned thresh = $urandom_range(63);
              write_reg(16'h0040, thresh, done);
              quality.write_thresh(thresh, done);
            end
            1, 2, 3: begin
              read_reg(16'h0044, rdata, done);
              figures = quality.expected(done, QUALITY_COUNT_W);
              check($sformatf("QUALITY in %0d", done), rdata, {
                    6'd0, 10'(figures.mean), 11'd0, figures.valid, figures.tag});
            end
            4, 5, 6: begin
              read_reg(16'h0048, rdata, done);
              figures = quality.expected(done, QUALITY_COUNT_W);
              check($sformatf("QUALITY_LOW in %0d", done), rdata, figures.low);
            end
            default: begin
              read_reg(16'h004C, rdata, done);
              figures = quality.expected(done, QUALITY_COUNT_W);
              check($sformatf("QUALITY_BITS in %0d", done), rdata, figures.bits);
            end
          endcase
        end
      end

      // Check the small instance every cycle
      begin
        while (cycle < start + cycles + QUALITY_LAT) begin
          quality_model::figures_t figures;
          @(posedge clk_i);
          figures = quality.expected(cycle, SmallCountWidth);
          check($sformatf("capped figures in %0d", cycle), small_quality, {
                figures.valid, figures.tag, 10'(figures.mean), 20'(figures.low), 20'(figures.bits)
                });
        end
      end
    join
    $display("quality: %0d sectors", quality.sectors.size());
  endtask

  // Stop a hung run
  initial begin
    int unsigned limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 20000;
    repeat (4 * limit + 40000) @(posedge clk_i);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    string name;
    int unsigned seed;
    int unsigned cycles;
    if (!$value$plusargs("test=%s", name)) name = "map";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    counters = new();
    quality = new();
    errors = 0;
    checks = 0;
    cycle = 0;
    take_entries = 1'b0;

    // Idle inputs
    psel = 1'b0;
    penable = 1'b0;
    paddr = 'x;
    pwrite = 'x;
    pwdata = 'x;
    pstrb = '0;
    entry_dirty = '0;
    entry_select = '0;
    entry_owner = '0;
    init_busy = 1'b0;
    init_done = 1'b0;
    busy = 1'b0;
    status_level = '0;
    small_step = '0;
    small_clear = 1'b0;
    idle_events();

    // Reset, low before the first rising edge
    rst_ni = 1'b1;
    #(ClockPeriod / 4) rst_ni = 1'b0;
    repeat (ResetCycles) @(posedge clk_i);
    @(negedge clk_i) rst_ni = 1'b1;

    $display("test %s, seed %0d", name, seed);
    case (name)
      "map": begin
        test_header();
        test_registers();
      end
      "counters": test_counters(seed, cycles);
      "quality": test_quality(cycles);
      default: $fatal(1, "no test %s", name);
    endcase

    repeat (4) @(negedge clk_i);
    $display("%0d checks, %0d mismatches", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
