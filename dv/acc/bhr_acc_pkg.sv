// Accuracy testbench classes

package bhr_acc_pkg;

  import bhr_pkg::S_TDATA_W;
  import bhr_pkg::S_TUSER_W;
  import bhr_pkg::M_TDATA_W;
  import bhr_pkg::M_TUSER_W;
  import bhr_pkg::LLR_W;
  import bhr_pkg::MEAN_W;
  import bhr_pkg::TAP_W;
  import bhr_pkg::VAR_W;
  import bhr_tb_pkg::*;
  import bhr_model_pkg::NPAT;
  import bhr_model_pkg::FIELD_T1;
  import bhr_model_pkg::FIELD_T2;
  import bhr_model_pkg::FIELD_M0;
  import bhr_model_pkg::FIELD_M1;
  import bhr_model_pkg::FIELD_M2;
  import bhr_model_pkg::FIELD_VAR;
  import bhr_model_pkg::REG_LLR_SCALE;
  import bhr_model_pkg::REG_CMD;
  import bhr_model_pkg::REG_STATUS;
  import bhr_model_pkg::CMD_FW_COMMIT;
  import bhr_model_pkg::SHADOW_BASE;
  import bhr_model_pkg::ACTIVE_BASE;
  import bhr_model_pkg::WINDOW_STRIDE;

  // Detector codes move to the bank's full-precision fields by this shift
  localparam int CODE_SHIFT = 12;

  localparam int SAMPLE_MIN = -128;
  localparam int SAMPLE_MAX = 127;
  localparam int PRIOR_MIN = -(1 << (LLR_W - 1));
  localparam int PRIOR_MAX = (1 << (LLR_W - 1)) - 1;
  localparam int TAG_LIMIT = 16;
  localparam int INIT_POLL_LIMIT = 400;

  // Bank fields that the coefficient file sets, in writing order
  localparam int CODE_FIELDS[6] = '{FIELD_T1, FIELD_T2, FIELD_M0, FIELD_M1, FIELD_M2, FIELD_VAR};

  // One sector file, read into the source's transaction
  class bhr_acc_sector;
    string name;
    string path;
    string dump_path;
    bhr_sector stimulus;
    int beats;
    int tag;

    // Reads the file; an empty return means success
    function string read(string folder, string file_name, int id);
      int fd;
      int count;
      int bits;
      int training;
      int number;
      string line;
      name = file_name;
      path = {folder, "/", file_name};
      fd   = $fopen(path, "r");
      if (fd == 0) return $sformatf("%s: cannot open", path);

      // Check the header
      if ($fgets(line, fd) == 0) begin
        $fclose(fd);
        return $sformatf("%s: empty file", path);
      end
      count = $sscanf(line, "sector bits=%d tag=%d training=%d", bits, tag, training);
      if (count != 3 || bits <= 0 || bits % 2 != 0 || tag < 0 || tag >= TAG_LIMIT ||
          training < 0 || training > 1) begin
        $fclose(fd);
        return $sformatf("%s:1: bad header '%s'", path, line);
      end
      beats = bits / 2;

      // Build the beats with no gaps
      stimulus = new();
      stimulus.id = id;
      stimulus.beats = beats;
      stimulus.tag = tag;
      stimulus.training = training;
      number = 1;
      while ($fgets(
          line, fd
      ) != 0) begin
        int field[8];
        logic [S_TDATA_W-1:0] data;
        logic [S_TUSER_W-1:0] user;
        number++;
        if (line == "\n" || line == "") continue;
        count = $sscanf(
            line,
            "%d %d %d %d %d %d %d %d",
            field[0],
            field[1],
            field[2],
            field[3],
            field[4],
            field[5],
            field[6],
            field[7]
        );
        if (count != 8) begin
          $fclose(fd);
          return $sformatf("%s:%0d: expected 8 fields, read %0d", path, number, count);
        end
        for (int lane = 0; lane < 2; lane++) begin
          if (field[lane] < SAMPLE_MIN || field[lane] > SAMPLE_MAX ||
              field[2+lane] < PRIOR_MIN || field[2+lane] > PRIOR_MAX ||
              field[4+lane] < 0 || field[4+lane] > 1 || field[6+lane] < 0 || field[6+lane] > 1) begin
            $fclose(fd);
            return $sformatf("%s:%0d: field out of range", path, number);
          end
        end
        data = '0;
        data[7:0] = 8'(field[0]);
        data[15:8] = 8'(field[1]);
        data[21:16] = 6'(field[2]);
        data[29:24] = 6'(field[3]);
        user = '0;
        user[1:0] = {1'(field[5]), 1'(field[4])};
        user[3:2] = {1'(field[7]), 1'(field[6])};
        user[4] = 1'(training);
        user[8:5] = 4'(tag);
        stimulus.tdata.push_back(data);
        stimulus.tuser.push_back(user);
        stimulus.gap_before.push_back(0);
      end
      $fclose(fd);
      if (stimulus.tdata.size() != beats) begin
        return $sformatf("%s: header gives %0d beats, file holds %0d", path, beats,
                         stimulus.tdata.size());
      end
      return "";
    endfunction
  endclass

  // Coefficient file in detector codes
  class bhr_acc_coefficients;
    int code[NPAT][6];

    // Reads the file; an empty return means success
    function string read(string path);
      int fd;
      int count;
      int number = 0;
      string line;
      fd = $fopen(path, "r");
      if (fd == 0) return $sformatf("%s: cannot open", path);
      while ($fgets(
          line, fd
      ) != 0) begin
        int pattern;
        int mean[3];
        int tap[2];
        int variance;
        if (line == "\n" || line == "") continue;
        number++;
        count = $sscanf(
            line,
            "%d %d %d %d %d %d %d",
            pattern,
            mean[0],
            mean[1],
            mean[2],
            tap[0],
            tap[1],
            variance
        );
        if (count != 7 || pattern != number - 1 || number > NPAT) begin
          $fclose(fd);
          return $sformatf("%s:%0d: expected pattern %0d and 7 fields", path, number, number - 1);
        end
        for (int index = 0; index < 3; index++) begin
          if (mean[index] < -(1 << (MEAN_W - 1)) || mean[index] >= (1 << (MEAN_W - 1))) begin
            $fclose(fd);
            return $sformatf("%s:%0d: mean code out of range", path, number);
          end
        end
        for (int index = 0; index < 2; index++) begin
          if (tap[index] < -(1 << (TAP_W - 1)) || tap[index] >= (1 << (TAP_W - 1))) begin
            $fclose(fd);
            return $sformatf("%s:%0d: tap code out of range", path, number);
          end
        end
        if (variance < 0 || variance >= (1 << VAR_W)) begin
          $fclose(fd);
          return $sformatf("%s:%0d: variance code out of range", path, number);
        end
        code[pattern] = '{tap[0], tap[1], mean[0], mean[1], mean[2], variance};
      end
      $fclose(fd);
      if (number != NPAT) return $sformatf("%s: %0d patterns, expected %0d", path, number, NPAT);
      return "";
    endfunction

    // 32-bit image of a bank field: codes scaled to the field, VAR as it is
    function logic [31:0] image(int pattern, int slot);
      if (CODE_FIELDS[slot] == FIELD_VAR) return 32'(code[pattern][slot]);
      return 32'(code[pattern][slot] * (1 << CODE_SHIFT));
    endfunction
  endclass

  // Output collector: checks tag, tlast and counts, and writes the dumps
  class bhr_acc_collector;
    virtual bhr_tb_if vif;
    bhr_env env;
    bhr_acc_sector sectors[$];
    int sector_index;
    int beat_index;
    int fd;
    int errors;
    longint beats_in;
    longint beats_out;
    longint first_in_cycle[$];
    longint last_out_cycle;
    bit input_open;

    function new(virtual bhr_tb_if vif, bhr_env env);
      this.vif = vif;
      this.env = env;
    endfunction

    function void error(string message);
      errors++;
      if (errors <= REPORT_LIMIT) $display("ERROR [%0d] %s", env.cycle, message);
      else if (errors == REPORT_LIMIT + 1) $display("further errors are counted but not printed");
    endfunction

    function bit done();
      return sector_index == sectors.size();
    endfunction

    task run();
      forever begin
        @(negedge vif.clk_i);
        env.cycle++;
        #(SAMPLE_DELAY);
        if (vif.rst_ni !== 1'b1) continue;
        if (vif.s_axis_tvalid && vif.s_axis_tready) observe_input();
        if ($isunknown(vif.m_axis_tvalid)) error("m_axis_tvalid is unknown");
        else if (vif.m_axis_tvalid && vif.m_axis_tready) observe_output();
      end
    endtask

    function void observe_input();
      if (!input_open) first_in_cycle.push_back(env.cycle);
      input_open = !vif.s_axis_tlast;
      beats_in++;
    endfunction

    function void observe_output();
      bhr_acc_sector sector;
      logic [M_TDATA_W-1:0] data = vif.m_axis_tdata;
      bit expected_last;
      beats_out++;
      last_out_cycle = env.cycle;
      if (done()) begin
        error($sformatf("output beat %04h after the last expected sector", data));
        return;
      end
      sector = sectors[sector_index];
      expected_last = (beat_index == sector.beats - 1);
      if ($isunknown({data, vif.m_axis_tuser, vif.m_axis_tlast})) begin
        error($sformatf("%s beat %0d: unknown bits in the output beat", sector.name, beat_index));
      end
      if (data[7:6] != 0 || data[15:14] != 0) begin
        error($sformatf(
              "%s beat %0d: zero bits of m_axis_tdata set (%04h)", sector.name, beat_index, data));
      end
      if (int'(vif.m_axis_tuser) != sector.tag) begin
        error($sformatf(
              "%s beat %0d: expected tag %0d, seen %0d",
              sector.name,
              beat_index,
              sector.tag,
              vif.m_axis_tuser
              ));
      end
      if (vif.m_axis_tlast != expected_last) begin
        error($sformatf(
              "%s beat %0d of %0d: expected tlast %0d, seen %0d",
              sector.name,
              beat_index,
              sector.beats,
              expected_last,
              vif.m_axis_tlast
              ));
      end

      // Write the beat
      if (beat_index == 0) begin
        fd = $fopen(sector.dump_path, "w");
        if (fd == 0) error($sformatf("cannot write %s", sector.dump_path));
      end
      if (fd != 0) begin
        $fwrite(fd, "%0d %0d\n", int'($signed(data[LLR_W-1:0])), int'($signed(data[8+:LLR_W])));
      end
      beat_index++;

      // Close the sector on its last beat
      if (beat_index == sector.beats) begin
        if (fd != 0) $fclose(fd);
        fd = 0;
        $display("[%0d] sector %0d of %0d back: %s, %0d beats, tag %0d, dump %s", env.cycle,
                 sector_index + 1, sectors.size(), sector.name, sector.beats, sector.tag,
                 sector.dump_path);
        sector_index++;
        beat_index = 0;
      end
    endfunction
  endclass

  // Load the bank, stream every sector and dump the LLRs
  class bhr_acc_test;
    virtual bhr_tb_if vif;
    bhr_env env;
    bhr_acc_collector collector;
    bhr_acc_coefficients coefficients;
    string sector_folder;
    string coefficient_path;
    string dump_folder;
    int sa;
    int so;
    bit init_bank;
    int unsigned seed = 1;
    longint max_cycles;
    int setup_errors;

    function new(virtual bhr_tb_if vif);
      this.vif = vif;
    endfunction

    function void fail_setup(string message);
      setup_errors++;
      $display("ERROR %s", message);
    endfunction

    // Plusargs, the sector list, the sectors and the coefficients
    function void read_inputs();
      string error;
      if (!$value$plusargs("SECTOR_DIR=%s", sector_folder)) fail_setup("+SECTOR_DIR is missing");
      if (!$value$plusargs("COEFFICIENTS=%s", coefficient_path)) begin
        fail_setup("+COEFFICIENTS is missing");
      end
      if (!$value$plusargs("DUMP_DIR=%s", dump_folder)) fail_setup("+DUMP_DIR is missing");
      if (!$value$plusargs("SA=%d", sa)) fail_setup("+SA is missing");
      if (!$value$plusargs("SO=%d", so)) fail_setup("+SO is missing");
      void'($value$plusargs("SEED=%d", seed));
      init_bank = $test$plusargs("INIT_BANK");
      if (setup_errors != 0) return;
      env = new(vif, "accuracy", seed);
      collector = new(vif, env);
      coefficients = new();

      // Read the coefficients
      error = coefficients.read(coefficient_path);
      if (error != "") fail_setup(error);

      read_sector_list();
    endfunction

    // Read every sector of the list, in sending order
    function void read_sector_list();
      string list_path;
      string line;
      int fd;
      string error;
      list_path = {sector_folder, "/sectors.txt"};
      fd = $fopen(list_path, "r");
      if (fd == 0) begin
        fail_setup($sformatf("%s: cannot open", list_path));
        return;
      end
      while ($fgets(
          line, fd
      ) != 0) begin
        bhr_acc_sector sector = new();
        string file_name;
        if ($sscanf(line, "%s", file_name) != 1) continue;
        error = sector.read(sector_folder, file_name, collector.sectors.size());
        if (error != "") begin
          fail_setup(error);
          continue;
        end
        sector.dump_path = {dump_folder, "/", dump_name(file_name)};
        collector.sectors.push_back(sector);
        $display("read %s: %0d bits, tag %0d", sector.path, 2 * sector.beats, sector.tag);
      end
      $fclose(fd);
      if (collector.sectors.size() == 0) fail_setup($sformatf("%s lists no sector", list_path));
    endfunction

    static function string dump_name(string file_name);
      int length = file_name.len();
      if (length > 4 && file_name.substr(length - 4, length - 1) == ".txt") begin
        return {file_name.substr(0, length - 5), ".llr"};
      end
      return {file_name, ".llr"};
    endfunction

    // APB helpers
    task apb_write(int addr, logic [31:0] data);
      bit slverr;
      env.apb.write(16'(addr), data, 4'hF, slverr);
      if (slverr) collector.error($sformatf("APB write %04h completed with PSLVERR", addr));
    endtask

    task apb_read(int addr, output logic [31:0] data);
      bit slverr;
      env.apb.read(16'(addr), data, slverr);
      if (slverr) collector.error($sformatf("APB read %04h completed with PSLVERR", addr));
    endtask

    // Wait for the pass that follows reset
    task wait_init_done();
      logic [31:0] status;
      int polls = 0;
      do begin
        apb_read(REG_STATUS, status);
        polls++;
      end while (status[0] && polls < INIT_POLL_LIMIT);
      if (status[0]) collector.error("STATUS.INIT_BUSY still reads 1");
    endtask

    // Write the shadow window, commit, and read the active window back
    task load_bank();
      int wrong;
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        for (int slot = 0; slot < 6; slot++) begin
          apb_write(SHADOW_BASE + WINDOW_STRIDE * pattern + 4 * CODE_FIELDS[slot],
                    coefficients.image(pattern, slot));
        end
      end
      apb_write(REG_CMD, 32'(1) << CMD_FW_COMMIT);
      read_active(wrong);
      $display("[%0d] bank loaded from %s and committed, %0d of %0d fields read back wrong",
               env.cycle, coefficient_path, wrong, NPAT * 6);
    endtask

    // Read the active window and compare every field with the coefficient file
    task read_active(output int wrong);
      logic [31:0] value;
      wrong = 0;
      for (int pattern = 0; pattern < NPAT; pattern++) begin
        for (int slot = 0; slot < 6; slot++) begin
          logic [31:0] expected = coefficients.image(pattern, slot);
          apb_read(ACTIVE_BASE + WINDOW_STRIDE * pattern + 4 * CODE_FIELDS[slot], value);
          if (value !== expected) begin
            wrong++;
            collector.error($sformatf(
                            "ACTIVE[%0d] field %0d: expected %08h, read %08h",
                            pattern,
                            CODE_FIELDS[slot],
                            expected,
                            value
                            ));
          end
        end
      end
    endtask

    // Keep the bank of the initialization pass and check it against the coefficient file
    task check_initial_bank();
      int wrong;
      read_active(wrong);
      $display("[%0d] bank of the initialization pass kept, %0d of %0d fields differ from %s",
               env.cycle, wrong, NPAT * 6, coefficient_path);
    endtask

    task set_scale();
      logic [31:0] expected = (32'(so) << 16) | 32'(sa);
      logic [31:0] value;
      apb_write(REG_LLR_SCALE, expected);
      apb_read(REG_LLR_SCALE, value);
      if (value !== expected) begin
        collector.error($sformatf("LLR_SCALE: wrote %08h, read %08h", expected, value));
      end
      $display("[%0d] LLR_SCALE set to SA %0d, SO %0d", env.cycle, sa, so);
    endtask

    // Leave LLR_SCALE at its reset value, which must give the model's scales
    task check_scale();
      logic [31:0] expected = (32'(so) << 16) | 32'(sa);
      logic [31:0] value;
      apb_read(REG_LLR_SCALE, value);
      if (value !== expected) begin
        collector.error($sformatf("LLR_SCALE: expected %08h at reset, read %08h", expected, value));
      end
      $display("[%0d] LLR_SCALE left at reset, SA %0d, SO %0d", env.cycle, sa, so);
    endtask

    task run();
      longint total_beats = 0;
      vif.rst_ni = 1'b1;
      #1 vif.rst_ni = 1'b0;
      read_inputs();
      if (setup_errors != 0) begin
        $display("TEST FAILED");
        $finish;
      end
      foreach (collector.sectors[index]) total_beats += collector.sectors[index].beats;
      max_cycles = 2 * (total_beats + 96 * collector.sectors.size()) + 20000;
      void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
      $display("%0d sectors, %0d beats, watchdog %0d cycles", collector.sectors.size(),
               total_beats, max_cycles);

      // Start the drivers and the collector
      env.sink.ready_percent = 100;
      fork
        env.source.run();
        env.sink.run();
        env.status.run();
        env.apb.run();
        collector.run();
        watchdog();
      join_none

      // Release reset, then configure
      env.wait_cycles(8);
      vif.rst_ni = 1'b1;
      env.wait_cycles(RESET_GUARD_CYCLES + 1);
      wait_init_done();
      if (init_bank) begin
        check_initial_bank();
        check_scale();
      end else begin
        load_bank();
        set_scale();
      end

      // Stream every sector back to back
      foreach (collector.sectors[index]) env.source.push(collector.sectors[index].stimulus);
      while (!collector.done()) @(negedge vif.clk_i);

      // Wait for any beat past the last sector
      env.wait_cycles(200);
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
      int count = collector.first_in_cycle.size();
      $display("summary: %0d sectors back of %0d, %0d beats in, %0d beats out, %0d cycles",
               collector.sector_index, collector.sectors.size(), collector.beats_in,
               collector.beats_out, env.cycle);
      if (count > 1) begin
        $display("cycles per sector from first beat to first beat: %0d on average",
                 (collector.first_in_cycle[count-1] - collector.first_in_cycle[0]) / (count - 1));
      end
      if (collector.errors == 0 && collector.done() && collector.beats_in == collector.beats_out)
        $display("TEST PASSED");
      else begin
        $display("%0d errors", collector.errors);
        $display("TEST FAILED");
      end
      $finish;
    endfunction
  endclass

endpackage
