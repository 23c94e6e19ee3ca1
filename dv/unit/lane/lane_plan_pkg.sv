// Lane test plan

package lane_plan_pkg;

  import bhr_pkg::*;
  import bhr_model_pkg::bhr_snapshot;
  import bhr_model_pkg::bhr_detector;
  import bhr_model_pkg::bhr_detect_result;
  import bhr_model_pkg::metric_vec_t;
  import bhr_model_pkg::gamma_vec_t;
  import bhr_model_pkg::COST_MAX;
  import bhr_model_pkg::APRI_CAP;
  import unit_tb_pkg::*;

  localparam int WindowBits = int'(WIN_BITS);
  localparam int FlatSpan = 5;

  // Stimulus shape of one test
  typedef struct {
    string name;
    int sectors;
    int min_windows;
    int max_windows;
    int one_window_percent;
    int short_last_percent;
    int back_to_back_percent;
    int max_spacing;
    int wild_snapshot_percent;
    int apri_extreme_percent;
    int edge_burst_percent;
    int exact_release_percent;
    int resets;
    int idle_start_period;
  } profile_t;

  function automatic profile_t profile_of(string name);
    profile_t profile;
    profile.name = name;
    profile.sectors = 300;
    profile.min_windows = 1;
    profile.max_windows = 8;
    profile.one_window_percent = 20;
    profile.short_last_percent = 50;
    profile.back_to_back_percent = 40;
    profile.max_spacing = 200;
    profile.wild_snapshot_percent = 15;
    profile.apri_extreme_percent = 20;
    profile.edge_burst_percent = 30;
    profile.exact_release_percent = 50;
    profile.resets = 0;
    profile.idle_start_period = 0;
    case (name)
      "back_to_back": begin
        profile.sectors = 60;
        profile.min_windows = 10;
        profile.max_windows = 30;
        profile.one_window_percent = 0;
        profile.back_to_back_percent = 100;
      end
      "reset": begin
        profile.sectors = 40;
        profile.resets = 3;
        profile.idle_start_period = 2;
      end
      "corners": begin
        profile.sectors = 500;
        profile.max_windows = 5;
        profile.one_window_percent = 50;
        profile.short_last_percent = 80;
        profile.back_to_back_percent = 60;
        profile.max_spacing = 40;
        profile.wild_snapshot_percent = 30;
        profile.apri_extreme_percent = 60;
        profile.edge_burst_percent = 80;
        profile.exact_release_percent = 80;
      end
      "random": begin
        profile.idle_start_period = 1;
      end
      default: ;
    endcase
    return profile;
  endfunction

  // One sector, its records and the expected results of every bit
  class lane_sector;
    int index;
    int count;
    int windows;
    int tag;
    bit training;
    bit parity;
    bhr_snap_t snap;
    bhr_snapshot model;

    // Per bit, padding included
    int y[];
    int apri[];
    bit erase[];
    bit known[];
    int gap[];

    // Largest metric and metric spread of the windowed recursions
    int peak;
    int spread;

    // Steps with a branch cost at its maximum, C + L + A
    bit gamma_max[];

    // Expected per bit, padding included
    int app[];
    int ext[];
    bit dec[];
    int appmag[];

    function int padded();
      return windows * WindowBits;
    endfunction

    function bit flat_at(int bit_index);
      if (bit_index >= count) return 1;
      for (int age = 0; age < FlatSpan; age++) begin
        if (bit_index - age >= 0 && erase[bit_index-age]) return 1;
      end
      return 0;
    endfunction

    // Record of one step; pass-through fields only where the stream carries them
    function bhr_rec_t record(int bit_index, bit pass_through, unit_random rng);
      bhr_rec_t value;
      bit in_sector = bit_index < count;
      value.y0   = SAMPLE_W'(y[bit_index]);
      value.ctx1 = !in_sector ? rng.range(0, 1) : bit_index >= 1;
      value.ctx2 = value.ctx1 && (!in_sector ? rng.range(0, 1) : bit_index >= 2);
      value.y1   = SAMPLE_W'((bit_index >= 1) ? y[bit_index-1] : rng.range(SampleMin, SampleMax));
      value.y2   = SAMPLE_W'((bit_index >= 2) ? y[bit_index-2] : rng.range(SampleMin, SampleMax));
      value.flat = flat_at(bit_index);
      value.apri = LLR_W'(in_sector ? apri[bit_index] : 0);
      if (pass_through) begin
        value.erase = erase[bit_index];
        value.known = known[bit_index];
        value.gap   = DIST_W'(gap[bit_index]);
      end else begin
        value.erase = rng.range(0, 1);
        value.known = rng.range(0, 1);
        value.gap   = DIST_W'(rng.range(0, DIST_SAT));
      end
      return value;
    endfunction

    // Windowed detection of every bit, padding included
    // Track the largest metric and the largest spread of one metric vector
    function void note(metric_vec_t metrics);
      int low = metrics[0];
      int high = metrics[0];
      foreach (metrics[state]) begin
        if (metrics[state] < low) low = metrics[state];
        if (metrics[state] > high) high = metrics[state];
      end
      if (high > peak) peak = high;
      if (high - low > spread) spread = high - low;
    endfunction

    function void predict();
      int steps = padded();
      gamma_vec_t gamma[] = new[steps];
      metric_vec_t alpha_store[] = new[WindowBits];
      metric_vec_t alpha;
      metric_vec_t beta;
      metric_vec_t next;

      for (int bit_index = 0; bit_index < steps; bit_index++) begin
        bit in_sector = bit_index < count;
        int y1 = (bit_index >= 1) ? y[bit_index-1] : 0;
        int y2 = (bit_index >= 2) ? y[bit_index-2] : 0;
        int lambda = in_sector ? apri[bit_index] : 0;
        bhr_detector::step_gammas(model, y[bit_index], y1, y2, in_sector && bit_index >= 1,
                                  in_sector && bit_index >= 2, flat_at(bit_index), lambda,
                                  gamma[bit_index]);
      end
      gamma_max = new[steps];
      for (int bit_index = 0; bit_index < steps; bit_index++) begin
        for (int pattern = 0; pattern < NPAT; pattern++) begin
          if (gamma[bit_index][pattern] == COST_MAX + APRI_CAP) gamma_max[bit_index] = 1;
        end
      end

      app = new[steps];
      peak = 0;
      spread = 0;
      for (int window = 0; window < windows; window++) begin
        int start = window * WindowBits;

        // Forward acquisition over the window before
        alpha = '{default: 0};
        if (window > 0) begin
          for (int step = start - WindowBits; step < start; step++) begin
            bhr_detector::forward_step(alpha, gamma[step], next);
            alpha = next;
            note(alpha);
          end
        end
        for (int step = start; step < start + WindowBits; step++) begin
          alpha_store[step-start] = alpha;
          bhr_detector::forward_step(alpha, gamma[step], next);
          alpha = next;
          note(alpha);
        end

        // Backward acquisition over the window after
        beta = '{default: 0};
        if (window < windows - 1) begin
          for (int step = start + 2 * WindowBits - 1; step >= start + WindowBits; step--) begin
            bhr_detector::backward_step(beta, gamma[step], next);
            beta = next;
            note(beta);
          end
        end
        for (int step = start + WindowBits - 1; step >= start; step--) begin
          app[step] = bhr_detector::app_of(alpha_store[step-start], gamma[step], beta);
          bhr_detector::backward_step(beta, gamma[step], next);
          beta = next;
          note(beta);
        end
      end

      ext = new[steps];
      dec = new[steps];
      appmag = new[steps];
      for (int bit_index = 0; bit_index < steps; bit_index++) begin
        int lambda = (bit_index < count) ? apri[bit_index] : 0;
        ext[bit_index] = bhr_detector::llr_of(app[bit_index], lambda, model.sa, model.so);
        dec[bit_index] = app[bit_index] < 0;
        appmag[bit_index] = bhr_detector::app_magnitude_of(app[bit_index], model.so);
      end
    endfunction

    // Compare the sector bits with the model's own sector detection
    function int cross_check();
      int y_list[$];
      int apri_list[$];
      bit erase_list[$];
      bhr_detect_result result;
      int differences = 0;
      for (int bit_index = 0; bit_index < count; bit_index++) begin
        y_list.push_back(y[bit_index]);
        apri_list.push_back(apri[bit_index]);
        erase_list.push_back(erase[bit_index]);
      end
      result = bhr_detector::detect(model, y_list, apri_list, erase_list);
      for (int bit_index = 0; bit_index < count; bit_index++) begin
        if (result.app[bit_index] != app[bit_index] || result.llr[bit_index] != ext[bit_index] ||
            result.decision[bit_index] != dec[bit_index] ||
            result.app_magnitude[bit_index] != appmag[bit_index]) begin
          differences++;
        end
      end
      return differences;
    endfunction
  endclass

  // Jobs and records of one slot of the lane
  class lane_slot;
    int position;
    int start;
    int extra;
    bhr_slot_t slot;

    // Sector and window read by each stream; sector -1 feeds junk
    int stream_sector[NSTREAM];
    int stream_window[NSTREAM];
    bit stream_reverse[NSTREAM];
    bit job_valid[NSTREAM];
  endclass

  // Value of one snapshot copy over a run of cycles; sector -1 is junk
  typedef struct {
    int first;
    int last;
    int sector;
    bit exact_release;
  } snap_span_t;

  // Sectors, positions, slots and snapshot spans of one lane
  class lane_plan;
    profile_t profile;
    int lane;
    unit_random rng;
    lane_sector sectors[$];
    int position_sector[$];
    int position_window[$];
    lane_slot slots[$];
    snap_span_t spans[2][$];
    int back_to_back_run;
    int longest_back_to_back_run;

    function new(profile_t profile_value, int lane_value, unit_random rng_value);
      profile = profile_value;
      lane = lane_value;
      rng = rng_value;
      longest_back_to_back_run = 0;
      back_to_back_run = 0;
    endfunction

    // Sector length in bits: two per beat
    function int draw_length();
      int windows;
      int tail;
      if (rng.chance(profile.one_window_percent)) begin
        return rng.chance(50) ? rng.pick('{2, 4, 62, WindowBits}) :
            2 * rng.range(1, WindowBits / 2);
      end
      windows = rng.range((profile.min_windows > 2) ? profile.min_windows : 2, profile.max_windows);
      tail = rng.chance(profile.short_last_percent) ? 2 * rng.range(1, WindowBits / 2 - 1) :
          WindowBits;
      return (windows - 1) * WindowBits + tail;
    endfunction

    // Noise roughly normal, from the sum of four uniform draws
    function int noise_of(int sigma);
      int sum = 0;
      repeat (4) sum += rng.range(-sigma, sigma);
      return sum / 2;
    endfunction

    // Erase a run of sector bits
    function void erase_run(lane_sector sector, int first, int length);
      for (int bit_index = first; bit_index < first + length; bit_index++) begin
        if (bit_index >= 0 && bit_index < sector.count) sector.erase[bit_index] = 1;
      end
    endfunction

    function lane_sector make_sector(int index, bit parity);
      lane_sector sector = new();
      int target_kind;
      int target[3];
      int sigma;
      int prior[2];
      bit apri_burst;
      sector.index = index;
      sector.count = draw_length();
      sector.windows = (sector.count + WindowBits - 1) / WindowBits;
      sector.tag = rng.range(0, (1 << TAG_W) - 1);
      sector.training = rng.range(0, 1);
      sector.parity = parity;

      // Channel target and noise
      target_kind = rng.range(0, 2);
      case (target_kind)
        0: target = '{16, 32, 16};
        1: target = '{24, 36, 8};
        default: target = '{rng.range(4, 30), rng.range(0, 40), rng.range(-10, 20)};
      endcase
      sigma = rng.range(1, 20);
      if (rng.chance(profile.wild_snapshot_percent)) sector.snap = rng.snapshot();
      else sector.snap = rng.channel_snapshot(target, (sigma * sigma) << 8);
      if (rng.chance(profile.apri_extreme_percent)) sector.snap.ctl.sa = SA_W'(SaMax);
      sector.model = unit_math::model_snapshot(sector.snap);

      // Bits, samples and side information
      sector.y = new[sector.padded()];
      sector.apri = new[sector.padded()];
      sector.erase = new[sector.padded()];
      sector.known = new[sector.padded()];
      sector.gap = new[sector.padded()];
      prior = '{rng.range(0, 1), rng.range(0, 1)};
      apri_burst = 0;
      for (int bit_index = 0; bit_index < sector.padded(); bit_index++) begin
        bit data = rng.range(0, 1);
        int level = target[0] * (data ? 1 : -1) + target[1] * (prior[0] ? 1 : -1) +
            target[2] * (prior[1] ? 1 : -1);
        int noise = noise_of(sigma);
        int sample = level + noise;
        prior[1] = prior[0];
        prior[0] = data;
        if (sample < SampleMin) sample = SampleMin;
        if (sample > SampleMax) sample = SampleMax;
        if (bit_index >= sector.count || rng.chance(2)) sample = rng.range(SampleMin, SampleMax);
        sector.y[bit_index] = sample;
        sector.erase[bit_index] = rng.chance(2);
        sector.known[bit_index] = rng.range(0, 1);
        sector.gap[bit_index] = rng.range(0, DIST_SAT);

        // A-priori LLRs: none, small, or bursts at the extremes
        if (rng.chance(5)) apri_burst = rng.chance(profile.apri_extreme_percent);
        if (apri_burst) sector.apri[bit_index] = rng.pick('{ApriMin, ApriMax, ApriMin, 0});
        else if (rng.chance(30)) sector.apri[bit_index] = rng.range(-8, 8);
        else sector.apri[bit_index] = 0;
      end

      // Erasure bursts that cross window edges, and at both sector ends
      for (int window = 1; window < sector.windows; window++) begin
        if (rng.chance(profile.edge_burst_percent)) begin
          erase_run(sector, window * WindowBits - rng.range(1, 8), rng.range(2, 16));
        end
      end
      if (rng.chance(profile.edge_burst_percent)) erase_run(sector, 0, rng.range(1, 6));
      if (rng.chance(profile.edge_burst_percent)) begin
        erase_run(sector, sector.count - rng.range(1, 6), 6);
      end

      sector.predict();
      return sector;
    endfunction

    // Position helpers; positions before 0 and past the list are empty
    function int sector_at(int position);
      if (position < 0 || position >= position_sector.size()) return -1;
      return position_sector[position];
    endfunction

    function bit holds(int position);
      return sector_at(position) >= 0;
    endfunction

    function bit is_first(int position);
      return holds(position) && position_window[position] == 0;
    endfunction

    function bit is_last(int position);
      return holds(position) &&
          position_window[position] == sectors[sector_at(position)].windows - 1;
    endfunction

    function bit parity_at(int position);
      return holds(position) ? sectors[sector_at(position)].parity : rng.range(0, 1);
    endfunction

    // Jobs of the slot of one position, as the window schedule defines them
    function lane_slot make_slot(int position);
      lane_slot entry = new();
      int fa_window = position - 1;
      int f_window = position - 2;
      int ba_window = position - 1;
      int b_window = position - 4;
      bhr_slot_t value;
      entry.position = position;

      value.fa_valid = holds(fa_window) && !is_last(fa_window);
      value.fa_parity = parity_at(fa_window);
      value.f_valid = holds(f_window);
      value.f_parity = parity_at(f_window);
      value.f_from_acq = value.f_valid ? !is_first(f_window) : 1'b0;
      value.ba_valid = holds(ba_window) && !is_first(ba_window);
      value.ba_parity = parity_at(ba_window);
      value.b_valid = holds(b_window);
      value.b_parity = parity_at(b_window);
      value.b_from_acq = value.b_valid ? !is_last(b_window) : 1'b0;
      value.b_win.empty = !value.b_valid;
      if (value.b_valid) begin
        lane_sector sector = sectors[sector_at(b_window)];
        int window = position_window[b_window];
        value.b_win.tag = TAG_W'(sector.tag);
        value.b_win.training = sector.training;
        value.b_win.first = window == 0;
        value.b_win.last = window == sector.windows - 1;
        value.b_win.len = WIN_LEN_W'((window == sector.windows - 1) ?
                                     sector.count - window * WindowBits : WindowBits);
      end else begin
        value.b_win.tag = TAG_W'(rng.range(0, (1 << TAG_W) - 1));
        value.b_win.training = rng.range(0, 1);
        value.b_win.first = rng.range(0, 1);
        value.b_win.last = rng.range(0, 1);
        value.b_win.len = WIN_LEN_W'(rng.range(1, WindowBits));
      end
      entry.slot = value;

      entry.job_valid[STR_FA] = value.fa_valid;
      entry.job_valid[STR_F] = value.f_valid;
      entry.job_valid[STR_BA] = value.ba_valid;
      entry.job_valid[STR_B] = value.b_valid;
      entry.stream_sector[STR_FA] = value.fa_valid ? sector_at(fa_window) : -1;
      entry.stream_window[STR_FA] = holds(fa_window) ? position_window[fa_window] : 0;
      entry.stream_reverse[STR_FA] = 0;
      entry.stream_sector[STR_F] = value.f_valid ? sector_at(f_window) : -1;
      entry.stream_window[STR_F] = holds(f_window) ? position_window[f_window] : 0;
      entry.stream_reverse[STR_F] = 0;
      entry.stream_sector[STR_BA] = value.ba_valid ? sector_at(ba_window) : -1;
      entry.stream_window[STR_BA] = holds(ba_window) ? position_window[ba_window] : 0;
      entry.stream_reverse[STR_BA] = 1;
      entry.stream_sector[STR_B] = value.b_valid ? sector_at(b_window) : -1;
      entry.stream_window[STR_B] = holds(b_window) ? position_window[b_window] : 0;
      entry.stream_reverse[STR_B] = 1;
      return entry;
    endfunction

    // Record of step c of one stream of a slot
    function bhr_rec_t record_of(lane_slot entry, int stream, int step);
      int sector_index = entry.stream_sector[stream];
      int bit_index;
      if (sector_index < 0) return junk_record();
      bit_index = entry.stream_window[stream] * WindowBits +
          (entry.stream_reverse[stream] ? WindowBits - 1 - step : step);
      return sectors[sector_index].record(bit_index, stream == STR_B, rng);
    endfunction

    function bhr_rec_t junk_record();
      bhr_rec_t value;
      value.y0 = SAMPLE_W'(rng.range(SampleMin, SampleMax));
      value.y1 = SAMPLE_W'(rng.range(SampleMin, SampleMax));
      value.y2 = SAMPLE_W'(rng.range(SampleMin, SampleMax));
      value.ctx1 = rng.range(0, 1);
      value.ctx2 = value.ctx1 && rng.range(0, 1);
      value.flat = rng.range(0, 1);
      value.apri = LLR_W'(rng.range(ApriMin, ApriMax));
      value.erase = rng.range(0, 1);
      value.known = rng.range(0, 1);
      value.gap = DIST_W'(rng.range(0, DIST_SAT));
      return value;
    endfunction

    function bhr_slot_t junk_slot();
      lane_slot  entry = make_slot(-100);
      bhr_slot_t value = entry.slot;
      value.fa_valid = rng.range(0, 1);
      value.f_valid  = rng.range(0, 1);
      value.ba_valid = rng.range(0, 1);
      value.b_valid  = rng.range(0, 1);
      return value;
    endfunction

    // Build sectors, positions, slots and snapshot spans
    function void build(int first_start, bit first_parity);
      int start;
      int last_position;
      int uses_first[$];
      int uses_last[$];

      // Sectors, each followed by its empty positions
      for (int index = 0; index < profile.sectors; index++) begin
        lane_sector sector = make_sector(index, first_parity ^ index[0]);
        sectors.push_back(sector);
        for (int window = 0; window < sector.windows; window++) begin
          position_sector.push_back(index);
          position_window.push_back(window);
        end
        repeat (PAD_POSITIONS) begin
          position_sector.push_back(-1);
          position_window.push_back(0);
        end
      end
      last_position = position_sector.size() + 1;

      // Slots of this lane with their start cycles
      start = first_start;
      for (int position = lane; position <= last_position; position += 2) begin
        lane_slot entry = make_slot(position);
        entry.start = start;
        if (rng.chance(profile.back_to_back_percent)) entry.extra = 0;
        else if (rng.chance(70)) entry.extra = rng.range(1, 16);
        else if (rng.chance(95)) entry.extra = rng.range(17, profile.max_spacing);
        else entry.extra = rng.range(profile.max_spacing, 20 * profile.max_spacing);
        if (entry.extra == 0 && slots.size() > 0) begin
          back_to_back_run++;
          if (back_to_back_run > longest_back_to_back_run) begin
            longest_back_to_back_run = back_to_back_run;
          end
        end else begin
          back_to_back_run = 0;
        end
        slots.push_back(entry);
        start += SLOT_CYCLES + entry.extra;
      end

      // Cycles in which each sector's snapshot is in use on this lane
      foreach (sectors[index]) begin
        uses_first.push_back(-1);
        uses_last.push_back(-1);
      end
      foreach (slots[index]) begin
        for (int stream = 0; stream < NSTREAM; stream++) begin
          int sector_index = slots[index].stream_sector[stream];
          if (sector_index >= 0) begin
            if (uses_first[sector_index] < 0) uses_first[sector_index] = slots[index].start;
            uses_last[sector_index] = slots[index].start + SLOT_SPAN - 1;
          end
        end
      end
      build_spans(uses_first, uses_last);
    endfunction

    // Snapshot spans: each sector's value around its use, junk in the gaps
    function void build_spans(int uses_first[$], int uses_last[$]);
      for (int copy = 0; copy < 2; copy++) begin
        int free_from = 0;
        foreach (sectors[index]) begin
          snap_span_t span;
          int lead;
          if (sectors[index].parity != copy || uses_first[index] < 0) continue;
          if (uses_first[index] < free_from) begin
            $fatal(1, "plan: snapshot %0d of sector %0d overlaps the one before", copy, index);
          end
          lead = rng.chance(30) ? 0 : rng.range(0, uses_first[index] - free_from);
          if (uses_first[index] - lead > free_from) begin
            span.first = free_from;
            span.last = uses_first[index] - lead - 1;
            span.sector = -1;
            span.exact_release = 0;
            spans[copy].push_back(span);
          end
          span.first = uses_first[index] - lead;
          span.exact_release = rng.chance(profile.exact_release_percent);
          span.last = uses_last[index] + (span.exact_release ? 0 : rng.range(1, 40));
          span.sector = index;
          spans[copy].push_back(span);
          free_from = span.last + 1;
        end
      end
    endfunction

    // A cycle in the middle third of the run while a B job forms LLRs
    function int reset_cycle();
      int first = slots.size() / 3;
      for (int index = first + rng.range(0, first); index < slots.size(); index++) begin
        if (slots[index].slot.b_valid)
          return slots[index].start + REC_LAT + BMU_LAT + rng.range(0, 70);
      end
      return slots[first].start + REC_LAT + BMU_LAT;
    endfunction

    function int end_cycle();
      return slots[slots.size()-1].start + SLOT_CYCLES;
    endfunction
  endclass

endpackage
