// Equalizer measurement sectors

package bhr_jeq_acc_pkg;

  localparam int unsigned ConfigKeys = 20;
  localparam int unsigned TapCount = 20;
  localparam int unsigned BeatSamples = 8;

  localparam string ConfigNames[ConfigKeys] = '{
      "ratio",
      "r1_delay",
      "r2_delay",
      "r2_frac",
      "g0",
      "g1",
      "g2",
      "acq_groups",
      "sync_pattern",
      "sync_len",
      "sync_tol",
      "sync_window",
      "data_len",
      "kp_acq",
      "ki_acq",
      "kp_trk",
      "ki_trk",
      "mu",
      "main",
      "freeze"
  };

  // Register addresses
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrTarget = 12'h008;
  localparam logic [11:0] AddrRatio = 12'h00C;
  localparam logic [11:0] AddrSkew = 12'h010;
  localparam logic [11:0] AddrLoopGain = 12'h014;
  localparam logic [11:0] AddrLoopLen = 12'h018;
  localparam logic [11:0] AddrLms = 12'h01C;
  localparam logic [11:0] AddrSyncPattern = 12'h020;
  localparam logic [11:0] AddrSyncCtrl = 12'h024;
  localparam logic [11:0] AddrDataLen = 12'h028;
  localparam logic [11:0] AddrStatus = 12'h02C;
  localparam logic [11:0] AddrSectorCount = 12'h040;
  localparam logic [11:0] AddrLostCount = 12'h050;
  localparam logic [11:0] AddrOverflowCount = 12'h04C;
  localparam logic [11:0] AddrLastTag = 12'h060;
  localparam logic [11:0] AddrSyncPos = 12'h064;
  localparam logic [11:0] AddrSse = 12'h068;
  localparam logic [11:0] AddrFinalFreq = 12'h06C;
  localparam logic [11:0] AddrFinalPhase = 12'h070;
  localparam logic [11:0] AddrTap = 12'h100;

  // One read gate of a sector file
  class jeq_acc_sector;
    string name;
    string path;
    int tag;
    longint config_value[string];
    bit has_taps;
    int taps[TapCount];
    logic [63:0] beats[$];

    // Report a malformed file and stop
    static function void fail(string path, int number, string message);
      $fatal(1, "%s:%0d: %s", path, number, message);
    endfunction

    // Split a line on white space
    static function void split(string line, ref string words[$]);
      string word;
      words.delete();
      word = "";
      for (int index = 0; index < line.len(); index++) begin
        byte character = line[index];
        if (character == 8'd32 || character == 8'd9 || character == 8'd10 || character == 8'd13) begin
          if (word.len() > 0) words.push_back(word);
          word = "";
        end else begin
          word = {word, string'(character)};
        end
      end
      if (word.len() > 0) words.push_back(word);
    endfunction

    // Read a decimal integer, signed, and nothing else
    static function bit to_int(string word, output longint value);
      int start;
      value = 0;
      start = (word.len() > 1 && word[0] == "-") ? 1 : 0;
      if (word.len() == start || word.len() > 19) return 0;
      for (int index = start; index < word.len(); index++) begin
        if (word[index] < "0" || word[index] > "9") return 0;
        value = value * 10 + (word[index] - "0");
      end
      if (start == 1) value = -value;
      return 1;
    endfunction

    // Read the next line that holds more than a comment
    static function bit next_line(int file, ref int number, ref string words[$]);
      string line;
      int hash;
      while (!$feof(
          file
      )) begin
        line = "";
        if ($fgets(line, file) == 0) break;
        number++;
        hash = -1;
        for (int index = 0; index < line.len(); index++) begin
          if (line[index] == "#") begin
            hash = index;
            break;
          end
        end
        if (hash >= 0) line = line.substr(0, hash - 1);
        split(line, words);
        if (words.size() > 0) return 1;
      end
      return 0;
    endfunction

    function new(string name, string path);
      this.name = name;
      this.path = path;
    endfunction

    // Read the whole file, or stop on its first fault
    function void read();
      int file;
      int number;
      string words[$];
      longint value;
      longint count;

      // Open and check the header
      number = 0;
      file   = $fopen(path, "r");
      if (file == 0) fail(path, 0, "cannot open the sector file");
      if (!next_line(
              file, number, words
          ) || words.size() != 2 || words[0] != "jeq-sector" || words[1] != "1") begin
        fail(path, number, "not a sector file of version 1");
      end

      // Read the tag
      if (!next_line(
              file, number, words
          ) || words.size() != 2 || words[0] != "tag" || !to_int(
              words[1], value
          ) || value < 0 || value > 15) begin
        fail(path, number, "expected a tag of 0 to 15");
      end
      tag = int'(value);

      // Read the configuration, every key once
      if (!next_line(file, number, words) || words[0] != "config") begin
        fail(path, number, "expected the config line");
      end
      for (int index = 1; index < words.size(); index++) begin
        int equals;
        string key;
        bit known;
        equals = -1;
        for (int position = 0; position < words[index].len(); position++) begin
          if (words[index][position] == "=") begin
            equals = position;
            break;
          end
        end
        if (equals <= 0) fail(path, number, {"not key=value: ", words[index]});
        key   = words[index].substr(0, equals - 1);
        known = 0;
        foreach (ConfigNames[name_index]) if (ConfigNames[name_index] == key) known = 1;
        if (!known) fail(path, number, {"unknown configuration field ", key});
        if (config_value.exists(key))
          fail(path, number, {"configuration field given twice: ", key});
        if (!to_int(words[index].substr(equals + 1, words[index].len() - 1), value)) begin
          fail(path, number, {"not a decimal value: ", words[index]});
        end
        config_value[key] = value;
      end
      foreach (ConfigNames[name_index]) begin
        if (!config_value.exists(ConfigNames[name_index])) begin
          fail(path, number, {"configuration lacks ", ConfigNames[name_index]});
        end
      end

      // Read the optional taps
      if (!next_line(file, number, words)) fail(path, number, "file ends before the beats line");
      has_taps = 0;
      if (words[0] == "taps") begin
        if (words.size() != TapCount + 1) fail(path, number, "taps takes 20 values");
        for (int index = 0; index < TapCount; index++) begin
          if (!to_int(words[index+1], value) || value < -(1 << 19) || value >= (1 << 19)) begin
            fail(path, number, "a tap is a signed 20-bit value");
          end
          taps[index] = int'(value);
        end
        has_taps = 1;
        if (!next_line(file, number, words)) fail(path, number, "file ends before the beats line");
      end

      // Read the beats
      if (words.size() != 2 || words[0] != "beats" || !to_int(words[1], count) || count < 1) begin
        fail(path, number, "expected the beats line");
      end
      for (longint beat = 0; beat < count; beat++) begin
        logic [63:0] data;
        if (!next_line(file, number, words)) fail(path, number, "file ends inside the beats");
        if (words.size() != BeatSamples) fail(path, number, "a beat holds eight samples");
        for (int sample = 0; sample < BeatSamples; sample ++) begin
          if (!to_int(words[sample], value) || value < -128 || value > 127) begin
            fail(path, number, "expected a sample in -128..127");
          end
          data[8*sample+:8] = value[7:0];
        end
        beats.push_back(data);
      end
      if (next_line(file, number, words)) fail(path, number, "unexpected line after the beats");
      $fclose(file);
      check_ranges();
    endfunction

    // Refuse a value that its register field cannot hold
    function void check_range(string key, longint low, longint high);
      if (config_value[key] < low || config_value[key] > high) begin
        fail(path, 3, $sformatf("%s=%0d lies outside %0d..%0d", key, config_value[key], low, high));
      end
    endfunction

    function void check_ranges();
      check_range("ratio", 0, (1 << 23) - 1);
      check_range("r1_delay", 0, 63);
      check_range("r2_delay", 0, 63);
      check_range("r2_frac", 0, 63);
      check_range("g0", -128, 127);
      check_range("g1", -128, 127);
      check_range("g2", -128, 127);
      check_range("acq_groups", 0, 255);
      check_range("sync_pattern", 0, (64'd1 << 32) - 1);
      check_range("sync_len", 0, 63);
      check_range("sync_tol", 0, 3);
      check_range("sync_window", 0, 1023);
      check_range("data_len", 0, 65535);
      check_range("kp_acq", 0, 31);
      check_range("ki_acq", 0, 31);
      check_range("kp_trk", 0, 31);
      check_range("ki_trk", 0, 31);
      check_range("mu", 0, 31);
      check_range("main", 0, 15);
      check_range("freeze", 0, 1);
    endfunction

    function logic [31:0] field(string key);
      return 32'(config_value[key]);
    endfunction

    function logic [31:0] target_word();
      logic [31:0] g0, g1, g2;
      g0 = field("g0");
      g1 = field("g1");
      g2 = field("g2");
      return {8'h00, g2[7:0], g1[7:0], g0[7:0]};
    endfunction

  endclass

endpackage
