// Register block reference models

package csr_tb_pkg;

  import bhr_pkg::*;

  // Header as compiled from the C register header
  import "DPI-C" function int hdr_register_count();
  import "DPI-C" function string hdr_register_name(int index);
  import "DPI-C" function int unsigned hdr_register_offset(int index);
  import "DPI-C" function int unsigned hdr_register_access(int index);
  import "DPI-C" function int hdr_register_has_reset(int index);
  import "DPI-C" function int unsigned hdr_register_reset(int index);
  import "DPI-C" function int hdr_field_count();
  import "DPI-C" function string hdr_field_register(int index);
  import "DPI-C" function string hdr_field_name(int index);
  import "DPI-C" function int unsigned hdr_field_shift(int index);
  import "DPI-C" function int unsigned hdr_field_width(int index);
  import "DPI-C" function int unsigned hdr_field_mask(int index);
  import "DPI-C" function int unsigned hdr_access_code(string access);
  import "DPI-C" function int unsigned hdr_update_count_offset(int pattern);
  import "DPI-C" function int unsigned hdr_skip_count_offset(int pattern);
  import "DPI-C" function int unsigned hdr_shadow_offset(
    int pattern,
    int field
  );
  import "DPI-C" function int unsigned hdr_active_offset(
    int pattern,
    int field
  );
  import "DPI-C" function int unsigned hdr_entry_state_offset(int pattern);
  import "DPI-C" function int unsigned hdr_pattern_count();
  import "DPI-C" function int unsigned hdr_field_index_count();
  import "DPI-C" function int unsigned hdr_entry_state_mask();
  import "DPI-C" function int unsigned hdr_bank_field(int index);

  // Counter events by event cycle, and the clears by completing cycle
  // A read completing in cycle r sees the events of cycles up to r - COUNT_LAT that are not older
  // than the last clear before r allows (cycles from that clear - 3 on).
  class counter_model;
    typedef struct {
      int unsigned cycle;
      longint unsigned amount;
    } event_t;

    event_t events[int unsigned][$];
    int unsigned clears[$];

    function void add(int unsigned address, int unsigned cycle, longint unsigned amount);
      if (amount != 0) events[address].push_back('{cycle: cycle, amount: amount});
    endfunction

    function void clear(int unsigned cycle);
      clears.push_back(cycle);
    endfunction

    function int unsigned expected(int unsigned address, int unsigned read_cycle);
      longint unsigned total = 0;
      longint signed   oldest = -1000000;
      foreach (clears[index]) begin
        if (clears[index] < read_cycle) oldest = longint'(clears[index]) - 3;
      end
      if (events.exists(address)) begin
        event_t list[$] = events[address];
        foreach (list[index]) begin
          if (list[index].cycle + COUNT_LAT <= read_cycle && longint'(list[index].cycle) >= oldest)
          begin
            total += list[index].amount;
          end
        end
      end
      return total > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : 32'(total);
    endfunction
  endclass

  // Sector quality figures
  class quality_model;
    typedef struct {
      int unsigned first_cycle;
      int unsigned last_cycle;
      logic [TAG_W-1:0] tag;
      int unsigned appmag[$];
    } sector_t;

    typedef struct {
      logic valid;
      logic [TAG_W-1:0] tag;
      int unsigned mean;
      int unsigned low;
      int unsigned bits;
    } figures_t;

    sector_t sectors[$];
    sector_t open;
    bit in_sector;
    // QUALITY_CTRL writes: value and completing cycle
    int unsigned thresh_value[$];
    int unsigned thresh_cycle[$];

    function void write_thresh(int unsigned value, int unsigned cycle);
      thresh_value.push_back(value);
      thresh_cycle.push_back(cycle);
    endfunction

    function int unsigned thresh_at(int unsigned cycle);
      int unsigned value = LOW_THRESH_RESET;
      foreach (thresh_cycle[index]) begin
        if (thresh_cycle[index] < cycle) value = thresh_value[index];
      end
      return value;
    endfunction

    function void transfer(int unsigned cycle, bit first, bit last, logic [TAG_W-1:0] tag,
                           int unsigned appmag0, int unsigned appmag1);
      if (first) begin
        open.first_cycle = cycle;
        open.last_cycle = 0;
        open.tag = tag;
        open.appmag.delete();
        in_sector = 1;
      end
      open.appmag.push_back(appmag0);
      open.appmag.push_back(appmag1);
      if (last) begin
        open.last_cycle = cycle;
        sectors.push_back(open);
        in_sector = 0;
      end
    endfunction

    // Figures a read completing in this cycle sees, with a bit cap of 2^count_w - 1
    function figures_t expected(int unsigned read_cycle, int unsigned count_w);
      figures_t figures = '{valid: 0, tag: '0, mean: 0, low: 0, bits: 0};
      int unsigned cap = (1 << count_w) - 1;
      for (int index = sectors.size() - 1; index >= 0; index--) begin
        if (sectors[index].last_cycle + QUALITY_LAT <= read_cycle) begin
          longint unsigned sum = 0;
          int unsigned low = 0;
          int unsigned bits = 0;
          int unsigned thresh = thresh_at(sectors[index].first_cycle);
          foreach (sectors[index].appmag[bit_index]) begin
            if (bits < cap) begin
              bits++;
              sum += sectors[index].appmag[bit_index];
              if (sectors[index].appmag[bit_index] < thresh) low++;
            end
          end
          figures = '{
              valid: 1,
              tag: sectors[index].tag,
              mean: int'((16 * sum) / bits),
              low: low,
              bits: bits
          };
          break;
        end
      end
      return figures;
    endfunction
  endclass

endpackage
