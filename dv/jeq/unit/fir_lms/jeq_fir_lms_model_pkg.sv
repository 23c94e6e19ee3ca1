// Joint FIR and LMS reference

package jeq_fir_lms_model_pkg;

  localparam int Lanes = 4;
  localparam int Readers = 2;
  localparam int Taps = 10;
  localparam int TapsTotal = Readers * Taps;
  localparam int DelayLms = 20;
  localparam int MainReset = 4;
  localparam int MainTapReset = 262144;
  localparam int Captures = 4;

  typedef longint taps_t[TapsTotal];

  // Tap values captured at a first beat
  typedef struct {
    int slot;
    bit mask[TapsTotal];
    longint value[TapsTotal];
  } capture_t;

  // Settings of a sector
  typedef struct {
    int slot;
    int mu;
    int main_tap;
    bit freeze;
  } settings_t;

  // Filter output of one symbol
  typedef struct {
    int y;
    int out;
  } output_t;

  function automatic longint saturate(longint value, int width);
    longint high;
    high = (longint'(1) << (width - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  // Floor division by a power of two
  function automatic longint shift_down(longint value, int shift);
    return value >>> shift;
  endfunction

  // Group by group from the specification
  class fir_lms_model;
    taps_t start;
    bit pending[TapsTotal];
    longint pending_value[TapsTotal];
    capture_t captured[$];

    function new();
      reset();
    endfunction

    function void reset();
      foreach (start[tap]) start[tap] = 0;
      start[MainReset] = MainTapReset;
      foreach (pending[tap]) pending[tap] = 1'b0;
      captured.delete();
    endfunction

    function void write(int index, longint value);
      pending[index] = 1'b1;
      pending_value[index] = value;
    endfunction

    // A first beat that takes a slot captures what is pending, if anything
    function bit take(int slot);
      capture_t set;
      bit any;
      any = 1'b0;
      foreach (pending[tap]) any |= pending[tap];
      if (!any) return 1'b0;
      set.slot = slot;
      foreach (pending[tap]) begin
        set.mask[tap]  = pending[tap];
        set.value[tap] = pending_value[tap];
        pending[tap]   = 1'b0;
      end
      captured.push_back(set);
      return 1'b1;
    endfunction

    function bit waiting();
      return captured.size() == Captures;
    endfunction

    // The sector's first record reaches the taps: captured values replace their taps
    function void begin_sector(int slot);
      if (captured.size() != 0 && captured[0].slot == slot) begin
        foreach (start[tap]) begin
          if (captured[0].mask[tap]) start[tap] = captured[0].value[tap];
        end
        void'(captured.pop_front());
      end
    endfunction

    function int coefficient(longint tap);
      return int'(saturate(shift_down(tap + 512, 10), 10));
    endfunction

    function longint symbol(int u[], int index);
      return index < 0 ? 0 : longint'(u[index]);
    endfunction

    // Filter a sector and adapt its taps; err and data hold every decided symbol's error
    function void run_sector(settings_t settings, int u1[], int u2[], int err[], bit data[],
                             output output_t result[]);
      int groups;
      taps_t taps;
      groups = u1.size() / Lanes;
      result = new[u1.size()];
      taps   = start;
      for (int group = 0; group < groups; group++) begin
        int coef[TapsTotal];
        // Update of group g - 20, before group g is filtered
        if (group >= DelayLms) begin
          int update;
          update = group - DelayLms;
          for (int reader = 0; reader < Readers; reader++) begin
            for (int tap = 0; tap < Taps; tap++) begin
              longint gradient;
              int index;
              index = reader * Taps + tap;
              gradient = 0;
              for (int lane = 0; lane < Lanes; lane++) begin
                int position;
                position = Lanes * update + lane;
                if (data[position]) begin
                  longint history;
                  history = reader == 0 ? symbol(u1, position - tap) : symbol(u2, position - tap);
                  gradient += longint'(err[position]) * history;
                end
              end
              if (settings.freeze || (reader == 0 && tap == settings.main_tap)) continue;
              if (settings.mu == 0) begin
                taps[index] = saturate(taps[index] - gradient, 20);
              end else begin
                taps[index] = saturate(
                    taps[index] - shift_down(
                        gradient + (longint'(1) << (settings.mu - 1)), settings.mu
                    ),
                    20
                );
              end
            end
          end
        end
        foreach (coef[tap]) coef[tap] = coefficient(taps[tap]);
        for (int lane = 0; lane < Lanes; lane++) begin
          longint total;
          int position;
          position = Lanes * group + lane;
          total = 0;
          for (int tap = 0; tap < Taps; tap++) begin
            total += longint'(coef[tap]) * symbol(u1, position - tap);
            total += longint'(coef[Taps+tap]) * symbol(u2, position - tap);
          end
          result[position].y   = int'(saturate(shift_down(total + 32, 6), 16));
          result[position].out = int'(saturate(shift_down(result[position].y + 8, 4), 8));
        end
      end
      start = taps;
    endfunction
  endclass

endpackage
