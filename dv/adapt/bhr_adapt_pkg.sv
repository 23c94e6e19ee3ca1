// Adaptation testbench classes

package bhr_adapt_pkg;

  import bhr_tb_pkg::*;
  import bhr_acc_pkg::*;
  import bhr_model_pkg::NPAT;
  import bhr_model_pkg::NUM_FIELDS;
  import bhr_model_pkg::REG_LLR_SCALE;
  import bhr_model_pkg::REG_PR_TARGET;
  import bhr_model_pkg::REG_INIT_VAR;
  import bhr_model_pkg::REG_INIT_DELTA;
  import bhr_model_pkg::REG_CMD;
  import bhr_model_pkg::REG_STATUS;
  import bhr_model_pkg::REG_ERROR;
  import bhr_model_pkg::REG_DROPPED_COUNT;
  import bhr_model_pkg::CMD_INIT;
  import bhr_model_pkg::ACTIVE_BASE;
  import bhr_model_pkg::ENTRY_STATE_BASE;
  import bhr_model_pkg::WINDOW_STRIDE;

  // Adaptation registers
  localparam int REG_ADAPT_CTRL = 'h030;
  localparam int REG_DIVERGE_COUNT = 'h050;
  localparam int REG_OWNER_SKIP_COUNT = 'h054;
  localparam int REG_HOLD_SKIP_COUNT = 'h058;
  localparam int REG_DISCARD_COUNT = 'h05C;
  localparam int REG_SECTOR_COUNT = 'h068;
  localparam int UPDATE_COUNT_BASE = 'h100;
  localparam int SKIP_COUNT_BASE = 'h180;

  // ADAPT_CTRL fields
  localparam int TRAIN_EN_BIT = 0;
  localparam int FORGET_K_LSB = 4;
  localparam int THRESHOLD_LSB = 8;
  localparam int MARGIN_LSB = 16;
  localparam int RESET_THRESHOLD = 8;
  localparam int RESET_MARGIN = 4;

  // STATUS fields
  localparam int STATUS_INIT_BUSY_BIT = 0;
  localparam int STATUS_LEVEL_LSB = 1;
  localparam int STATUS_BUSY_BIT = 5;

  localparam int ERROR_DIVERGENCE_BIT = 3;
  localparam int QUIET_POLL_LIMIT = 2000;

  // Train the bank on every sector, answer each with a pass and dump what adaptation did
  class bhr_adapt_test extends bhr_acc_test;
    virtual bhr_adapt_if probe;
    int forget_k;
    logic [31:0] pr_target;
    logic [31:0] init_var;
    logic [31:0] init_delta;
    int update_fd;
    int updates_seen;
    int statuses_applied;

    function new(virtual bhr_tb_if vif, virtual bhr_adapt_if probe);
      super.new(vif);
      this.probe = probe;
    endfunction

    // Plusargs and the training sectors
    function void read_inputs();
      if (!$value$plusargs("SECTOR_DIR=%s", sector_folder)) fail_setup("+SECTOR_DIR is missing");
      if (!$value$plusargs("DUMP_DIR=%s", dump_folder)) fail_setup("+DUMP_DIR is missing");
      if (!$value$plusargs("SA=%d", sa)) fail_setup("+SA is missing");
      if (!$value$plusargs("SO=%d", so)) fail_setup("+SO is missing");
      if (!$value$plusargs("FORGET_K=%d", forget_k)) fail_setup("+FORGET_K is missing");
      if (!$value$plusargs("PR_TARGET=%h", pr_target)) fail_setup("+PR_TARGET is missing");
      if (!$value$plusargs("INIT_VAR=%h", init_var)) fail_setup("+INIT_VAR is missing");
      if (!$value$plusargs("INIT_DELTA=%h", init_delta)) fail_setup("+INIT_DELTA is missing");
      void'($value$plusargs("SEED=%d", seed));
      if (setup_errors != 0) return;
      env = new(vif, "adaptation", seed);
      collector = new(vif, env);

      // Read every training sector of the list, in sending order
      read_sector_list();
      foreach (collector.sectors[index]) begin
        if (collector.sectors[index].stimulus.training != 1) begin
          fail_setup($sformatf("%s is not a training sector", collector.sectors[index].path));
        end
      end
    endfunction

    task write_checked(string name, int addr, logic [31:0] data);
      logic [31:0] value;
      apb_write(addr, data);
      apb_read(addr, value);
      if (value !== data)
        collector.error($sformatf("%s: wrote %08h, read %08h", name, data, value));
    endtask

    // Poll STATUS until the given bits read 0
    task wait_status_clear(logic [31:0] mask, string what);
      logic [31:0] status;
      int polls = 0;
      do begin
        apb_read(REG_STATUS, status);
        polls++;
      end while ((status & mask) != 0 && polls < QUIET_POLL_LIMIT);
      if ((status & mask) != 0) begin
        collector.error($sformatf("%s: STATUS still reads %08h after %0d polls", what, status, polls
                        ));
      end
    endtask

    // Record every update in the cycle it issues
    task watch_updates();
      forever begin
        logic [2:0][7:0] samples;
        int sample[3];
        @(negedge vif.clk_i);
        #(SAMPLE_DELAY);
        if (vif.rst_ni !== 1'b1) continue;
        if ($isunknown(probe.valid)) begin
          collector.error("issue_valid is unknown");
        end else if (probe.valid) begin
          if ($isunknown({probe.pattern, probe.tag, probe.samples, probe.forget_k})) begin
            collector.error("an issued update has unknown bits");
          end

          // Copy the samples first, because a select of a virtual interface's packed array inside
          // $signed printed the whole vector in one simulator.
          samples = probe.samples;
          for (int age = 0; age < 3; age++) sample[age] = int'($signed(samples[age]));
          $fwrite(update_fd, "%0d %0d %0d %0d %0d %0d %0d\n", env.cycle, probe.tag, probe.pattern,
                  sample[0], sample[1], sample[2], probe.forget_k);
          updates_seen++;
        end
      end
    endtask

    // Write every field of the active window as 32-bit hex, one pattern a line
    task dump_bank(string file_name);
      string path = {dump_folder, "/", file_name};
      int fd = $fopen(path, "w");
      if (fd == 0) begin
        collector.error($sformatf("cannot write %s", path));
        return;
      end
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        $fwrite(fd, "%0d", pattern);
        for (int field = 0; field < NUM_FIELDS; field++) begin
          logic [31:0] value;
          apb_read(ACTIVE_BASE + WINDOW_STRIDE * pattern + 4 * field, value);
          $fwrite(fd, " %08h", value);
        end
        $fwrite(fd, "\n");
      end
      $fclose(fd);
      $display("[%0d] active bank written to %s", env.cycle, path);
    endtask

    // Write the adaptation counters, one name and value a line
    task dump_counters();
      string path = {dump_folder, "/counters.txt"};
      int fd = $fopen(path, "w");
      logic [31:0] value;
      if (fd == 0) begin
        collector.error($sformatf("cannot write %s", path));
        return;
      end
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        apb_read(UPDATE_COUNT_BASE + 4 * pattern, value);
        $fwrite(fd, "UPDATE_COUNT %0d %0d\n", pattern, value);
        apb_read(SKIP_COUNT_BASE + 4 * pattern, value);
        $fwrite(fd, "SKIP_COUNT %0d %0d\n", pattern, value);
        apb_read(ENTRY_STATE_BASE + 4 * pattern, value);
        $fwrite(fd, "ENTRY_STATE %0d %0d\n", pattern, value);
      end
      apb_read(REG_DIVERGE_COUNT, value);
      $fwrite(fd, "DIVERGE_COUNT %0d\n", value);
      apb_read(REG_OWNER_SKIP_COUNT, value);
      $fwrite(fd, "OWNER_SKIP_COUNT %0d\n", value);
      apb_read(REG_HOLD_SKIP_COUNT, value);
      $fwrite(fd, "HOLD_SKIP_COUNT %0d\n", value);
      apb_read(REG_DISCARD_COUNT, value);
      $fwrite(fd, "DISCARD_COUNT %0d\n", value);
      apb_read(REG_DROPPED_COUNT, value);
      $fwrite(fd, "DROPPED_STATUS_COUNT %0d\n", value);
      apb_read(REG_SECTOR_COUNT, value);
      $fwrite(fd, "SECTOR_COUNT %0d\n", value);
      apb_read(REG_ERROR, value);
      $fwrite(fd, "ERROR %0d\n", value);
      $fwrite(fd, "STATUSES_APPLIED %0d\n", statuses_applied);
      $fclose(fd);
      $display("[%0d] counters written to %s", env.cycle, path);
    endtask

    // Reload the bank from the programmed target
    task initialize();
      logic [31:0] control;
      write_checked("PR_TARGET", REG_PR_TARGET, pr_target);
      write_checked("INIT_VAR", REG_INIT_VAR, init_var);
      write_checked("INIT_DELTA", REG_INIT_DELTA, init_delta);
      apb_write(REG_CMD, 32'(1) << CMD_INIT);
      wait_status_clear(32'(1) << STATUS_INIT_BUSY_BIT, "initialization");
      $display("[%0d] bank initialized: PR_TARGET %08h, INIT_VAR %08h, INIT_DELTA %08h", env.cycle,
               pr_target, init_var, init_delta);
      dump_bank("bank_initial.txt");

      // Set the scales and enable training
      write_checked("LLR_SCALE", REG_LLR_SCALE, (32'(so) << 16) | 32'(sa));
      control = (32'(RESET_MARGIN) << MARGIN_LSB) | (32'(RESET_THRESHOLD) << THRESHOLD_LSB) |
          (32'(forget_k) << FORGET_K_LSB) | (32'(1) << TRAIN_EN_BIT);
      write_checked("ADAPT_CTRL", REG_ADAPT_CTRL, control);
      $display("[%0d] LLR_SCALE SA %0d SO %0d, ADAPT_CTRL %08h (training, FORGET_K %0d)",
               env.cycle, sa, so, control, forget_k);
    endtask

    // Stream one sector, answer it with a pass and wait until the pass is applied
    task train(int index);
      bhr_acc_sector sector = collector.sectors[index];
      logic [31:0] state;
      int dirty = 0;
      env.source.push(sector.stimulus);
      while (collector.sector_index <= index) @(negedge vif.clk_i);
      env.status.push(sector.tag, 1'b1, 0);
      while (!env.status.idle()) @(negedge vif.clk_i);
      wait_status_clear((32'(7) << STATUS_LEVEL_LSB) | (32'(1) << STATUS_BUSY_BIT), "status");
      statuses_applied++;

      // Every entry must be clean once the pass is applied
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        apb_read(ENTRY_STATE_BASE + 4 * pattern, state);
        if (state[0]) dirty++;
      end
      if (dirty != 0) collector.error($sformatf("%0d entries still dirty after the pass", dirty));
      $display("[%0d] training sector %0d of %0d passed and committed, %0d updates so far",
               env.cycle, index + 1, collector.sectors.size(), updates_seen);
    endtask

    task run();
      longint total_beats = 0;
      string  update_path;
      vif.rst_ni = 1'b1;
      #1 vif.rst_ni = 1'b0;
      read_inputs();
      if (setup_errors == 0) begin
        update_path = {dump_folder, "/updates.txt"};
        update_fd   = $fopen(update_path, "w");
        if (update_fd == 0) fail_setup($sformatf("cannot write %s", update_path));
      end
      if (setup_errors != 0) begin
        $display("TEST FAILED");
        $finish;
      end
      foreach (collector.sectors[index]) total_beats += collector.sectors[index].beats;
      max_cycles = 2 * total_beats + 40000 * (collector.sectors.size() + 2);
      void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
      $display("%0d training sectors, %0d beats, watchdog %0d cycles", collector.sectors.size(),
               total_beats, max_cycles);

      // Start the drivers, the collector and the probe
      env.sink.ready_percent = 100;
      fork
        env.source.run();
        env.sink.run();
        env.status.run();
        env.apb.run();
        collector.run();
        watch_updates();
        watchdog();
      join_none

      // Release reset, then set up the bank and the controls
      env.wait_cycles(8);
      vif.rst_ni = 1'b1;
      env.wait_cycles(RESET_GUARD_CYCLES + 1);
      wait_status_clear(32'(1) << STATUS_INIT_BUSY_BIT, "initialization after reset");
      initialize();

      // Train on every sector in turn
      foreach (collector.sectors[index]) train(index);

      // Read the learned bank once nothing is in flight
      wait_status_clear(32'(1) << STATUS_BUSY_BIT, "final quiet");
      dump_bank("bank_final.txt");
      dump_counters();
      finish();
    endtask

    task watchdog();
      while (env.cycle < max_cycles) @(negedge vif.clk_i);
      collector.error($sformatf(
                      "watchdog: %0d of %0d sectors back after %0d cycles",
                      collector.sector_index,
                      collector.sectors.size(),
                      max_cycles
                      ));
      finish();
    endtask

    function void finish();
      if (update_fd != 0) $fclose(update_fd);
      update_fd = 0;
      $display(
          "summary: %0d sectors back of %0d, %0d statuses applied, %0d updates issued, %0d cycles",
          collector.sector_index, collector.sectors.size(), statuses_applied, updates_seen,
          env.cycle);
      if (collector.errors == 0 && collector.done() && collector.beats_in == collector.beats_out &&
          statuses_applied == collector.sectors.size() && updates_seen > 0)
        $display("TEST PASSED");
      else begin
        $display("%0d errors", collector.errors);
        $display("TEST FAILED");
      end
      $finish;
    endfunction
  endclass

endpackage
