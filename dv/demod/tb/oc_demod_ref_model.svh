// =============================================================================
// oc_demod_ref_model.svh : transaction-level model of the burst demodulator
// =============================================================================

// The model is fed what the ports take, in order, with the cycle of each
// transfer. It follows beats, not cycles, so outcomes that hang on the
// block's own timing (reservation drops, LLR and report drops, ring overrun,
// the superframe n + 2 close of a finished window) are left to the
// scoreboard's knobs. A record taken while the lookup of its window start is
// under way gets both of its outcomes as twins, and so does a record found by
// a lookup that may not yet have reached the table when its bank closes. A
// sample beat is held until a call of a later cycle arrives, so that a list
// beat of the same cycle is taken first whatever order the monitors report
// them in.

// ---------------------------------------------------------------------------
// One superframe bank of the burst table
// ---------------------------------------------------------------------------
class oc_demod_ref_table;

  localparam int Slots = 64 * 320;

  bit              live;
  bit       [23:0] sf;
  bit       [ 7:0] epoch;
  int              modcod_bank;
  int              last_carrier;
  int              base;
  bit              has_list     [64];
  int              class_of     [64];
  bit              valid        [Slots];
  bit              looked       [Slots];
  bit       [12:0] tid          [Slots];
  bit       [ 3:0] modcod       [Slots];
  longint          taken        [Slots];
  longint          looked_cycle [Slots];
  oc_demod_ref_group late_twin  [Slots];
  oc_demod_ref_group found      [Slots];

  function void open(bit [23:0] sf_in, bit [7:0] epoch_in, int bank);
    live         = 1;
    sf           = sf_in;
    epoch        = epoch_in;
    modcod_bank  = bank;
    last_carrier = -1;
    base         = 0;
    foreach (has_list[c]) has_list[c] = 0;
  endfunction

  function void clear();
    for (int c = 0; c < 64; c++)
      if (has_list[c])
        for (int s = 0; s < (320 >> class_of[c]); s++) begin
          valid[c*320+s]     = 0;
          looked[c*320+s]    = 0;
          late_twin[c*320+s] = null;
          found[c*320+s]     = null;
        end
    live = 0;
  endfunction

endclass

// ---------------------------------------------------------------------------
// Window start of one carrier, with the beats taken since when it found no
// record
// ---------------------------------------------------------------------------
class oc_demod_ref_start;

  longint          cycle;
  bit       [ 7:0] sf8;
  int              slot;
  int              index;
  int              w;
  bit              collecting;
  bit              broken;
  bit       [47:0] beats        [$];

endclass

// ---------------------------------------------------------------------------
// Window state of one carrier
// ---------------------------------------------------------------------------
class oc_demod_ref_window;

  bit              open;
  bit              storing;
  bit              searched;
  bit       [ 7:0] sf8;
  int              slot;
  int              w;
  int              first_index;
  int              beats;
  oc_demod_ref_group group;

  // Settings latched at the window start
  bit      [127:0] uw;
  bit      [ 15:0] pilot;
  int              threshold;
  int              kp;
  int              ki;
  bit      [ 26:0] entry;

  // Estimates
  bit              detected;
  int              metric;
  int              timing;
  int              freq;
  int              phase64;
  int              t0;
  int              gain;
  int              gain_shift;

  int              x_i          [];
  int              x_q          [];

  function new();
    x_i = new[2 * (961 + 2 * 8)];
    x_q = new[2 * (961 + 2 * 8)];
  endfunction

endclass

// ---------------------------------------------------------------------------
// Model
// ---------------------------------------------------------------------------
class oc_demod_ref_model;

  // Response codes
  localparam bit [1:0] Okay   = 2'b00;
  localparam bit [1:0] Slverr = 2'b10;

  // Reference state of a MODCOD bank
  localparam int BankFree       = 0;
  localparam int BankReferenced = 1;
  localparam int BankUnknown    = 2;

  // Counters that the model follows beat by beat
  localparam int KnownCounters  = 4;

  // Cycles from a window-start beat until its lookup reaches the burst table
  localparam longint LookupCycles = 200;

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  // Cycles after a burst's window ends within which its trailer is taken to
  // be written, and after a bank starts closing within which the close ends.
  // A test that holds m_burst for long raises trailer_margin.
  longint                     trailer_margin  = 8192;
  longint                     close_margin    = 4400 + 256;
  // Cycles a counter or STATUS bit may lag the transfer that changes it
  longint                     count_margin    = 64;
  // A LATE or bank-close group of a superframe without a MODCOD bank keeps
  // its status when set, as the datasheet requires, and may also say
  // NO_EPOCH when clear
  bit                         strict_side     = 1'b1;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  int                         window;
  int                         threshold;
  int                         kp;
  int                         ki;
  bit             [ 15:0]     pilot;
  bit             [127:0]     uw;
  bit             [ 31:0]     irq_enable;
  bit             [  7:0]     bank_first      [2];
  bit                         bank_valid      [2];
  bit             [ 26:0]     bank_entry      [2][16];

  typedef struct {
    longint    cycle;
    bit [11:0] addr;
    bit [31:0] data;
  } write_t;
  write_t                     pending_writes  [$];

  // ---------------------------------------------------------------------------
  // Counters the model predicts: BAD_BEATS, LIST_ERRORS, BANK_REFUSED, LISTS
  // ---------------------------------------------------------------------------
  int unsigned                counts          [KnownCounters];
  longint                     count_cycles    [KnownCounters][$];
  int unsigned                counter_number  [KnownCounters] = '{10, 11, 12, 13};

  // ---------------------------------------------------------------------------
  // Input state
  // ---------------------------------------------------------------------------
  bit                         cur_valid;
  bit             [  7:0]     cur;
  longint                     first_beat_cycle;
  oc_demod_ref_table          tables          [256];
  oc_demod_ref_window         windows         [64];
  bit                         prev_valid      [64];
  bit             [  7:0]     prev_sf8        [64];
  int                         prev_index      [64];
  bit                         start_seen      [64];
  bit             [  7:0]     start_sf8       [64];
  int                         start_slot      [64];
  oc_demod_ref_start          recent_starts   [64][$];

  bit                         sample_pending;
  longint                     sample_cycle;
  bit             [ 47:0]     sample_data;
  bit             [ 32:0]     sample_user;

  // List intake
  bit                         list_in_header;
  bit                         list_dropping;
  oc_demod_ref_table          list_table;
  int                         list_carrier;
  int                         list_class;
  int                         list_expected;
  int                         list_seen;
  int                         list_last_start;
  longint                     last_cycle;

  // MODCOD bank references
  int                         table_refs      [2];
  int                         burst_refs      [2];
  int                         twin_refs       [2];
  longint                     release_cycle   [2];

  // ---------------------------------------------------------------------------
  // Expected output
  // ---------------------------------------------------------------------------
  oc_demod_ref_group          in_order        [64][$];
  oc_demod_ref_group          side            [64][$];
  int unsigned                groups_made;
  int unsigned                uncertain_writes;
  int unsigned                unchecked_reads;
  int unsigned                lookup_races;
  int unsigned                close_races;

  function new();
    for (int s = 0; s < 256; s++) tables[s] = null;
    foreach (windows[c]) windows[c] = new();
    oc_demod_ref_dsp::init();
    reset(0);
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  function void reset(longint cycle);
    window     = 8;
    threshold  = 144;
    kp         = 1;
    ki         = 8;
    pilot      = 16'h4B1E;
    uw         = 128'h8E71B24D_C3A5960F_5E4D3A27_1ACFFC1D;
    irq_enable = '0;
    for (int b = 0; b < 2; b++) begin
      bank_first[b]    = '0;
      bank_valid[b]    = 0;
      table_refs[b]    = 0;
      burst_refs[b]    = 0;
      twin_refs[b]     = 0;
      release_cycle[b] = cycle;
      for (int m = 0; m < 16; m++) bank_entry[b][m] = '0;
    end
    pending_writes.delete();
    for (int n = 0; n < KnownCounters; n++) begin
      counts[n] = 0;
      count_cycles[n].delete();
    end

    cur_valid        = 0;
    cur              = '0;
    first_beat_cycle = -1;
    for (int s = 0; s < 256; s++) if (tables[s] != null && tables[s].live) tables[s].clear();
    for (int c = 0; c < 64; c++) begin
      windows[c].open = 0;
      prev_valid[c]   = 0;
      start_seen[c]   = 0;
      recent_starts[c].delete();
      in_order[c].delete();
      side[c].delete();
    end
    sample_pending  = 0;
    list_in_header  = 1;
    list_dropping   = 0;
    list_table      = null;
    last_cycle      = cycle;
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  static function bit ahead(bit [7:0] a, bit [7:0] b);
    bit [7:0] difference;
    difference = a - b;
    return difference != 0 && difference < 128;
  endfunction

  static function bit behind(bit [7:0] a, bit [7:0] b);
    bit [7:0] difference;
    difference = a - b;
    return difference >= 128;
  endfunction

  function void count(int n, longint cycle);
    counts[n]++;
    count_cycles[n].push_back(cycle);
    while (count_cycles[n].size() > 0 && count_cycles[n][0] < cycle - 4 * count_margin)
      void'(count_cycles[n].pop_front());
  endfunction

  // Bank of 8.1 for an epoch, -1 for none
  function int choose_bank(bit [7:0] epoch);
    int       chosen;
    bit [7:0] chosen_distance;
    bit [7:0] distance;
    chosen = -1;
    for (int b = 0; b < 2; b++) begin
      distance = epoch - bank_first[b];
      if (bank_valid[b] && distance < 128 && (chosen < 0 || distance < chosen_distance)) begin
        chosen          = b;
        chosen_distance = distance;
      end
    end
    return chosen;
  endfunction

  // A burst that may instead have left as LATE leaves its bank uncertain
  function int bank_state(int b, longint cycle);
    if (table_refs[b] > 0 || burst_refs[b] > twin_refs[b]) return BankReferenced;
    if (twin_refs[b] > 0 || cycle < release_cycle[b]) return BankUnknown;
    return BankFree;
  endfunction

  function void release_bank(int b, longint expiry);
    if (b < 0) return;
    if (expiry > release_cycle[b]) release_cycle[b] = expiry;
  endfunction

  // Events of earlier cycles: register writes, then a held sample beat
  function void advance(longint cycle);
    if (sample_pending && sample_cycle < cycle) begin
      apply_writes(sample_cycle);
      sample_pending = 0;
      take_sample(sample_cycle, sample_data, sample_user);
    end
    apply_writes(cycle);
    if (cycle > last_cycle) last_cycle = cycle;
  endfunction

  function void apply_writes(longint cycle);
    while (pending_writes.size() > 0 && pending_writes[0].cycle < cycle) begin
      apply_write(pending_writes[0].addr, pending_writes[0].data);
      void'(pending_writes.pop_front());
    end
  endfunction

  // End of a test: take every held event
  function void flush();
    advance(last_cycle + 1);
    advance(last_cycle + 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------
  function bit is_bank_address(bit [11:0] addr, output int b);
    b = -1;
    if (addr == 12'h040 || addr == 12'h044) b = addr[2];
    else if (addr >= 12'h100 && addr < 12'h180) b = addr[6];
    return b >= 0;
  endfunction

  // Checks the response, and applies the write from the next cycle when it
  // was OKAY. Returns 0 when the response is not the one the model expects.
  // A bank write whose reference state is uncertain accepts both responses.
  function bit axil_write(longint cycle, bit [11:0] addr, bit [31:0] data, bit [1:0] resp);
    write_t item;
    int     b;
    bit     expect_error;
    bit     uncertain;
    advance(cycle);
    addr[1:0]    = 2'b00;
    expect_error = 0;
    uncertain    = 0;

    if (addr == 12'h010 && data[3:0] > 8) expect_error = 1;
    else if (is_bank_address(addr, b)) begin
      case (bank_state(b, cycle))
        BankReferenced: expect_error = 1;
        BankUnknown: uncertain = 1;
        default: expect_error = 0;
      endcase
    end

    if (uncertain) uncertain_writes++;
    if (resp == Slverr && is_bank_address(addr, b)) count(2, cycle);
    if (resp == Okay) begin
      item.cycle = cycle;
      item.addr  = addr;
      item.data  = data;
      pending_writes.push_back(item);
    end
    if (uncertain) return resp == Okay || resp == Slverr;
    return resp == (expect_error ? Slverr : Okay);
  endfunction

  // Expected response alone, for a test that wants to know in advance
  function bit [1:0] axil_write_response(longint cycle, bit [11:0] addr, bit [31:0] data,
                                         output bit uncertain);
    int b;
    advance(cycle);
    uncertain = 0;
    if (addr == 12'h010 && data[3:0] > 8) return Slverr;
    if (is_bank_address(addr, b)) begin
      if (bank_state(b, cycle) == BankReferenced) return Slverr;
      uncertain = bank_state(b, cycle) == BankUnknown;
    end
    return Okay;
  endfunction

  function void apply_write(bit [11:0] addr, bit [31:0] data);
    case (addr)
      12'h00C: irq_enable = data & 32'h1FF;
      12'h010: window = data[3:0];
      12'h014: threshold = data[9:0];
      12'h018: begin
        kp = data[3:0];
        ki = data[11:8];
      end
      12'h01C: pilot = data[15:0];
      12'h020: uw[31:0] = data;
      12'h024: uw[63:32] = data;
      12'h028: uw[95:64] = data;
      12'h02C: uw[127:96] = data;
      12'h040, 12'h044: begin
        bank_first[addr[2]] = data[7:0];
        bank_valid[addr[2]] = data[31];
      end
      default:
        if (addr >= 12'h100 && addr < 12'h180) bank_entry[addr[6]][addr[5:2]] = data[26:0];
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Register reads
  // ---------------------------------------------------------------------------
  // Expected value of a register the model follows exactly, else 0. known
  // tells which; a counter that may lag gives the range low to high.
  function void read_range(longint cycle, bit [11:0] addr, output bit known,
                           output bit [31:0] low, output bit [31:0] high);
    int b, state;
    advance(cycle);
    addr[1:0] = 2'b00;
    known     = 1;
    low       = 0;
    high      = 0;
    case (addr)
      12'h000: low = 32'h4F43_4444;
      12'h004: begin
        // Free bits and the input-seen bit, with the uncertain ones open
        low  = 0;
        high = 0;
        for (b = 0; b < 2; b++) begin
          state = bank_state(b, cycle);
          if (state == BankFree) begin
            low[b]  = 1;
            high[b] = 1;
          end else if (state == BankUnknown) high[b] = 1;
        end
        if (first_beat_cycle >= 0 && cycle > first_beat_cycle + count_margin) low[2] = 1;
        if (first_beat_cycle >= 0 && cycle > first_beat_cycle) high[2] = 1;
        return;
      end
      12'h008: known = 0;
      12'h00C: low = irq_enable;
      12'h010: low = window;
      12'h014: low = threshold;
      12'h018: low = {20'd0, 4'(ki), 4'd0, 4'(kp)};
      12'h01C: low = pilot;
      12'h020: low = uw[31:0];
      12'h024: low = uw[63:32];
      12'h028: low = uw[95:64];
      12'h02C: low = uw[127:96];
      12'h040, 12'h044: low = {bank_valid[addr[2]], 23'd0, bank_first[addr[2]]};
      default: begin
        if (addr >= 12'h100 && addr < 12'h180) low = bank_entry[addr[6]][addr[5:2]];
        else if (addr >= 12'h080 && addr < 12'h080 + 4 * 14) begin
          known = 0;
          for (int n = 0; n < KnownCounters; n++)
            if (addr == 12'h080 + 4 * counter_number[n]) begin
              known = 1;
              high  = counts[n];
              low   = counts[n];
              for (int i = 0; i < count_cycles[n].size(); i++) if (count_cycles[n][i] >= cycle - count_margin) low--;
              return;
            end
        end
      end
    endcase
    high = low;
    if (!known) unchecked_reads++;
  endfunction

  function bit [31:0] axil_read(longint cycle, bit [11:0] addr);
    bit known;
    bit [31:0] low, high;
    read_range(cycle, addr, known, low, high);
    return high;
  endfunction

  // ---------------------------------------------------------------------------
  // Lists
  // ---------------------------------------------------------------------------
  function void list_beat(longint cycle, bit [63:0] data, bit [5:0] dest, bit last);
    advance(cycle);
    if (list_dropping) begin
      if (last) begin
        list_dropping  = 0;
        list_in_header = 1;
      end
      return;
    end
    if (list_in_header) list_header(cycle, data, dest, last);
    else list_record(cycle, data, last);
  endfunction

  function void list_fault(longint cycle, bit last);
    count(1, cycle);
    list_dropping  = !last;
    list_in_header = 1;
  endfunction

  function void list_header(longint cycle, bit [63:0] data, bit [5:0] dest, bit last);
    bit [23:0] sf;
    bit [7:0]  epoch;
    int        class_id, slots;
    oc_demod_ref_table table_bank;
    sf       = data[55:32];
    epoch    = data[31:24];
    class_id = data[18:16];

    if (data[63:60] != 4'd1 || class_id > 5) begin
      list_fault(cycle, last);
      return;
    end
    if (cur_valid && behind(sf[7:0], cur)) begin
      list_fault(cycle, last);
      return;
    end

    slots      = 320 >> class_id;
    table_bank = tables[sf[7:0]];
    if (table_bank != null && table_bank.live) begin
      if (int'(dest) <= table_bank.last_carrier || epoch != table_bank.epoch ||
          table_bank.base + slots > 4096) begin
        list_fault(cycle, last);
        return;
      end
    end else begin
      if (table_bank == null) begin
        table_bank = new();
        tables[sf[7:0]] = table_bank;
      end
      table_bank.open(sf, epoch, choose_bank(epoch));
      if (table_bank.modcod_bank >= 0) table_refs[table_bank.modcod_bank]++;
    end

    table_bank.has_list[dest] = 1;
    table_bank.class_of[dest] = class_id;
    table_bank.base += slots;
    table_bank.last_carrier = dest;
    count(3, cycle);

    list_table      = table_bank;
    list_carrier    = dest;
    list_class      = class_id;
    list_expected   = data[8:0];
    list_seen       = 0;
    list_last_start = -1;
    list_in_header  = last;
    if (last && list_expected != 0) count(1, cycle);
  endfunction

  function void list_record(longint cycle, bit [63:0] data, bit last);
    int start, slot, index;
    list_seen++;
    if (list_seen > list_expected || data[63:60] != 4'd2) begin
      list_fault(cycle, last);
      return;
    end

    start = data[24:16];
    if (start >= 320 || start % (1 << list_class) != 0 || start <= list_last_start) count(1, cycle);
    else begin
      list_last_start = start;
      slot  = start >> list_class;
      index = list_carrier * 320 + slot;
      list_table.valid[index]  = 1;
      list_table.looked[index] = 0;
      list_table.tid[index]    = data[44:32];
      list_table.modcod[index] = data[11:8];
      list_table.taken[index]  = cycle;
      if (window_started(list_carrier, list_table.sf[7:0], slot))
        late_record(cycle, list_table, list_carrier, slot);
    end

    if (last) begin
      if (list_seen < list_expected) count(1, cycle);
      list_in_header = 1;
    end
  endfunction

  function bit window_started(int carrier, bit [7:0] sf8, int slot);
    if (!start_seen[carrier]) return 0;
    if (start_sf8[carrier] == sf8) return start_slot[carrier] >= slot;
    return ahead(start_sf8[carrier], sf8);
  endfunction

  // Earliest kept window start that makes the slot started. Starts come in
  // slot order, so an older one that was dropped would count no later.
  function oc_demod_ref_start first_start(int carrier, bit [7:0] sf8, int slot);
    for (int i = 0; i < recent_starts[carrier].size(); i++) begin
      oc_demod_ref_start entry;
      entry = recent_starts[carrier][i];
      if ((entry.sf8 == sf8 && entry.slot >= slot) || ahead(entry.sf8, sf8)) return entry;
    end
    return null;
  endfunction

  // Record for a slot whose window has started. Taken within LookupCycles of
  // that start, it is LATE or found: found at its own window start, the
  // window opens from the start beat, or ends with GAP at once when a skip or
  // a later start has cut it since, and found after a later start of the
  // superframe, the record waits for the close and leaves as GAP.
  function void late_record(longint cycle, oc_demod_ref_table table_bank, int carrier, int slot);
    oc_demod_ref_start entry;
    oc_demod_ref_group late;
    oc_demod_ref_group found;
    int index;
    bit cut;
    index = carrier * 320 + slot;
    entry = first_start(carrier, table_bank.sf[7:0], slot);
    if (entry == null || cycle - entry.cycle > LookupCycles) begin
      table_bank.looked[index] = 1;
      void'(side_group(cycle, table_bank, carrier, slot, oc_demod_pkg::StatusLate));
      return;
    end

    lookup_races++;
    cut = entry.broken || entry != recent_starts[carrier][$];
    if (entry.sf8 == table_bank.sf[7:0] && entry.slot == slot && entry.beats.size() > 0 &&
        table_bank.modcod_bank >= 0 && (cut || !windows[carrier].open)) begin
      late                        = side_group(cycle, table_bank, carrier, slot,
                                               oc_demod_pkg::StatusLate);
      table_bank.late_twin[index] = late;
      if (cut) open_cut(cycle, entry, table_bank, carrier, slot);
      else open_late(entry, table_bank, carrier, slot);
    end else if (entry.sf8 == table_bank.sf[7:0] && entry.slot == slot &&
                 table_bank.modcod_bank < 0) begin
      // Found by its own lookup, the record of an unserved superframe leaves
      // as NO_EPOCH without a window
      table_bank.looked[index]    = 1;
      late                        = side_group(cycle, table_bank, carrier, slot,
                                               oc_demod_pkg::StatusLate);
      found                       = side_group(cycle, table_bank, carrier, slot,
                                               oc_demod_pkg::StatusNoEpoch);
      late.twin                   = found;
      found.twin                  = late;
      table_bank.late_twin[index] = late;
    end else if (entry.sf8 == table_bank.sf[7:0] && entry.slot > slot) begin
      late                        = side_group(cycle, table_bank, carrier, slot,
                                               oc_demod_pkg::StatusLate);
      late.twin_later             = 1;
      table_bank.late_twin[index] = late;
    end else begin
      table_bank.looked[index] = 1;
      void'(side_group(cycle, table_bank, carrier, slot, oc_demod_pkg::StatusLate));
    end
  endfunction

  // Window of a start that a skip or a later start has already cut. Found,
  // it holds the beats kept up to the cut and ends with GAP. The carrier's
  // newer window is set aside meanwhile, so that it keeps its own beats.
  function void open_cut(longint cycle, oc_demod_ref_start entry, oc_demod_ref_table table_bank,
                         int carrier, int slot);
    oc_demod_ref_window newer;
    newer            = windows[carrier];
    windows[carrier] = new();
    open_late(entry, table_bank, carrier, slot);
    if (windows[carrier].open) end_window(cycle, carrier, oc_demod_pkg::StatusGap);
    windows[carrier] = newer;
  endfunction

  // Window opened after the fact from the kept beats of its start
  function void open_late(oc_demod_ref_start entry, oc_demod_ref_table table_bank, int carrier,
                          int slot);
    void'(start_window(entry.cycle, table_bank, carrier, slot, entry.index, entry.beats[0],
                       entry.w));
    for (int i = 1; i < entry.beats.size(); i++) store_beat(entry.cycle, carrier, entry.beats[i]);
  endfunction

  // ---------------------------------------------------------------------------
  // Groups
  // ---------------------------------------------------------------------------
  function oc_demod_ref_group new_group(oc_demod_ref_table table_bank, int carrier, int slot);
    oc_demod_ref_group group;
    int index;
    group = new();
    index = carrier * 320 + slot;
    group.carrier     = carrier;
    group.sf          = table_bank.sf;
    group.class_id    = table_bank.class_of[carrier];
    group.slot        = slot;
    group.start       = slot << group.class_id;
    group.tid         = table_bank.tid[index];
    group.modcod      = table_bank.modcod[index];
    group.epoch       = table_bank.epoch;
    group.modcod_bank = table_bank.modcod_bank;
    group.llr_count   = 0;
    group.esn0        = 0;
    group.estimate    = oc_demod_pkg::pack_estimate(group.class_id[2:0], '0, 1'b0);
    groups_made++;
    return group;
  endfunction

  function void seal_header(oc_demod_ref_group group);
    oc_demod_pkg::burst_t burst;
    burst          = '0;
    burst.tid      = group.tid;
    burst.sf       = group.sf;
    burst.start    = group.start[8:0];
    burst.modcod   = group.modcod;
    burst.epoch    = group.epoch;
    burst.class_id = group.class_id[2:0];
    burst.status   = group.header_status;
    group.header   = oc_demod_pkg::pack_header(burst);
  endfunction

  // LATE, NO_EPOCH and bank-close groups leave out of slot order
  function oc_demod_ref_group side_group(longint cycle, oc_demod_ref_table table_bank, int carrier,
                                        int slot, bit [2:0] status);
    oc_demod_ref_group group;
    group = new_group(table_bank, carrier, slot);
    group.order         = GroupSide;
    group.status        = status;
    group.header_status = status;
    group.finish_cycle  = cycle;
    // A LATE or swept record of a superframe without a MODCOD bank keeps its
    // status. Unless strict_side is set, NO_EPOCH is taken as well.
    if (table_bank.modcod_bank < 0 && !strict_side)
      group.alternative[oc_demod_pkg::StatusNoEpoch] = 1;
    seal_header(group);
    side[carrier].push_back(group);
    release_bank(table_bank.modcod_bank, cycle + trailer_margin);
    return group;
  endfunction

  // ---------------------------------------------------------------------------
  // Samples
  // ---------------------------------------------------------------------------
  function void sample_beat(longint cycle, bit [47:0] data, bit [32:0] tuser);
    advance(cycle);
    if (sample_pending) take_sample(sample_cycle, sample_data, sample_user);
    sample_pending = 1;
    sample_cycle   = cycle;
    sample_data    = data;
    sample_user    = tuser;
  endfunction

  function void take_sample(longint cycle, bit [47:0] data, bit [32:0] tuser);
    int        carrier, index, offset, class_id;
    bit [7:0]  sf8, old;
    bit        has_list, in_window;
    oc_demod_ref_table table_bank;
    oc_demod_ref_window win;
    carrier = tuser[5:0];
    sf8     = tuser[13:6];
    index   = tuser[32:14];
    offset  = index % 1024;
    if (first_beat_cycle < 0) first_beat_cycle = cycle;

    // Bank close and the n + 2 end, looked for only when the superframe changes
    if (cur_valid && sf8 != cur) begin
      for (int s = 1; s < 128; s++) begin
        old = sf8 - 8'(s);
        if (tables[old] != null && tables[old].live) close_table(cycle, tables[old]);
      end
      for (int c = 0; c < 64; c++)
        if (windows[c].open && behind(windows[c].sf8, sf8) && 8'(sf8 - windows[c].sf8) >= 2)
          end_window(cycle, c, oc_demod_pkg::StatusGap);
    end
    cur_valid = 1;
    cur       = sf8;

    // Class check, then beats without a list or window
    table_bank = tables[sf8];
    has_list   = table_bank != null && table_bank.live && table_bank.has_list[carrier];
    win        = windows[carrier];
    in_window  = win.open;
    class_id   = -1;
    if (has_list) class_id = table_bank.class_of[carrier];
    else if (in_window && win.sf8 == sf8) class_id = win.group.class_id;
    if (class_id >= 0 && index >= (327680 >> class_id)) begin
      count(0, cycle);
      return;
    end
    if (!has_list && !in_window) return;

    // Skipped index inside a window
    if (in_window && !(prev_valid[carrier] && prev_sf8[carrier] == sf8 &&
                       index == prev_index[carrier] + 1)) begin
      end_window(cycle, carrier, oc_demod_pkg::StatusGap);
      in_window = 0;
    end
    prev_valid[carrier] = 1;
    prev_sf8[carrier]   = sf8;
    prev_index[carrier] = index;

    if (in_window) begin
      store_beat(cycle, carrier, data);
      return;
    end
    if (!has_list || offset != 16 - window) begin
      keep_beat(cycle, carrier, sf8, index, data);
      return;
    end

    // Window start and lookup. A beat without a list starts no window, so a
    // record comes LATE only when its list header was taken before the beats
    // of its slot and the record itself after them.
    start_seen[carrier] = 1;
    start_sf8[carrier]  = sf8;
    start_slot[carrier] = index / 1024;
    note_start(cycle, carrier, sf8, index, data,
               start_window(cycle, table_bank, carrier, index / 1024, index, data, window));
  endfunction

  // Window starts of the last LookupCycles and the newest one before them
  function void note_start(longint cycle, int carrier, bit [7:0] sf8, int index, bit [47:0] data,
                           bit found);
    oc_demod_ref_start entry;
    entry            = new();
    entry.cycle      = cycle;
    entry.sf8        = sf8;
    entry.slot       = index / 1024;
    entry.index      = index;
    entry.w          = window;
    entry.collecting = !found;
    if (!found) entry.beats.push_back(data);
    recent_starts[carrier].push_back(entry);
    while (recent_starts[carrier].size() > 1 &&
           recent_starts[carrier][1].cycle < cycle - LookupCycles)
      void'(recent_starts[carrier].pop_front());
  endfunction

  // Beats after a start that found no record, while a record can still be
  // found by its lookup
  function void keep_beat(longint cycle, int carrier, bit [7:0] sf8, int index, bit [47:0] data);
    oc_demod_ref_start entry;
    if (recent_starts[carrier].size() == 0) return;
    entry = recent_starts[carrier][$];
    if (!entry.collecting) return;
    if (cycle - entry.cycle > LookupCycles) entry.collecting = 0;
    else if (sf8 != entry.sf8 || index != entry.index + entry.beats.size()) begin
      entry.collecting = 0;
      entry.broken     = 1;
    end else entry.beats.push_back(data);
  endfunction

  // Returns whether the lookup found a record
  function bit start_window(longint cycle, oc_demod_ref_table table_bank, int carrier, int slot,
                            int index, bit [47:0] data, int w);
    oc_demod_ref_window win;
    oc_demod_ref_group  group;
    oc_demod_ref_group  late;
    int entry_index;
    win         = windows[carrier];
    entry_index = carrier * 320 + slot;
    if (!table_bank.valid[entry_index] || table_bank.looked[entry_index]) return 0;
    table_bank.looked[entry_index]       = 1;
    table_bank.looked_cycle[entry_index] = cycle;
    late = table_bank.late_twin[entry_index];
    if (late != null && late.matched) return 1;

    // A record of this cycle is taken first here, but the order of the two
    // beats is free, so it may also be LATE
    if (late == null && table_bank.taken[entry_index] == cycle) begin
      lookup_races++;
      late = side_group(cycle, table_bank, carrier, slot, oc_demod_pkg::StatusLate);
      table_bank.late_twin[entry_index] = late;
    end
    if (table_bank.modcod_bank < 0) begin
      group = side_group(cycle, table_bank, carrier, slot, oc_demod_pkg::StatusNoEpoch);
      table_bank.found[entry_index] = group;
      if (late != null) begin
        late.twin  = group;
        group.twin = late;
      end
      return 1;
    end

    group       = new_group(table_bank, carrier, slot);
    group.order = GroupInOrder;
    table_bank.found[entry_index] = group;
    burst_refs[group.modcod_bank]++;
    if (late != null) begin
      late.twin  = group;
      group.twin = late;
      twin_refs[group.modcod_bank]++;
    end

    win.open        = 1;
    win.storing     = 1;
    win.searched    = 0;
    win.sf8         = table_bank.sf[7:0];
    win.slot        = slot;
    win.w           = w;
    win.first_index = index;
    win.beats       = 0;
    win.group       = group;
    win.uw          = uw;
    win.pilot       = pilot;
    win.threshold   = threshold;
    win.kp          = kp;
    win.ki          = ki;
    win.entry       = bank_entry[group.modcod_bank][group.modcod];
    store_beat(cycle, carrier, data);
    return 1;
  endfunction

  function void store_beat(longint cycle, int carrier, bit [47:0] data);
    oc_demod_ref_window win;
    int best;
    longint metric_best, energy_best;
    win = windows[carrier];
    if (!win.storing) begin
      if (win.beats + 1 >= 961 + 2 * win.w) win.open = 0;
      win.beats++;
      return;
    end

    win.x_i[2*win.beats]   = $signed(data[11:0]);
    win.x_q[2*win.beats]   = $signed(data[23:12]);
    win.x_i[2*win.beats+1] = $signed(data[35:24]);
    win.x_q[2*win.beats+1] = $signed(data[47:36]);
    win.beats++;

    // UW region complete
    if (win.beats == 64 + 2 * win.w) begin
      oc_demod_ref_dsp::uw_search(win.x_i, win.x_q, win.w, win.uw, win.threshold, win.detected,
                                  win.metric, win.timing, win.freq, win.phase64, win.t0,
                                  win.gain, win.gain_shift, best, metric_best, energy_best);
      win.searched = 1;
      if (!win.detected) begin
        finish_group(cycle, carrier, oc_demod_pkg::StatusMissed);
        win.storing = 0;
        return;
      end
    end

    if (win.beats == 961 + 2 * win.w) begin
      finish_group(cycle, carrier, oc_demod_pkg::StatusOk);
      win.open = 0;
    end
  endfunction

  // Window cut short by a skipped index or by the n + 2 rule
  function void end_window(longint cycle, int carrier, bit [2:0] status);
    oc_demod_ref_window win;
    win      = windows[carrier];
    win.open = 0;
    if (!win.storing) begin
      // A missed burst may have met the gap before its UW was decided
      win.group.alternative[status] = 1;
      return;
    end
    finish_group(cycle, carrier, status);
  endfunction

  // Estimates, LLRs and trailer of a burst that had a window
  function void finish_group(longint cycle, int carrier, bit [2:0] status);
    oc_demod_ref_window win;
    oc_demod_ref_group  group;
    oc_demod_pkg::estimate_t estimate;
    int z_i[784], z_q[784];
    int symbols, esn0;
    win   = windows[carrier];
    group = win.group;

    group.status        = status;
    group.searched      = win.searched;
    group.detected      = win.searched && win.detected;
    group.header_status = group.detected ? oc_demod_pkg::StatusOk : status;
    group.finish_cycle  = cycle;
    if (win.searched) begin
      estimate            = '0;
      estimate.detected   = win.detected;
      estimate.metric     = win.metric[11:0];
      estimate.timing     = win.timing[9:0];
      estimate.freq       = win.freq[15:0];
      estimate.phase64    = win.phase64[19:0];
      group.estimate      = oc_demod_pkg::pack_estimate(group.class_id[2:0], estimate, 1'b1);
    end

    if (group.detected) begin
      oc_demod_ref_dsp::track_burst(win.x_i, win.x_q, win.w, win.t0, win.gain, win.gain_shift,
                                    win.phase64, win.freq, win.pilot, win.kp, win.ki,
                                    2 * win.beats, z_i, z_q, symbols, esn0);
      group.llr_count = symbols;
      group.llr       = new[symbols];
      for (int d = 0; d < symbols; d++) group.llr[d] = oc_demod_ref_dsp::demap(z_i[d], z_q[d], win.entry);
      if (status == oc_demod_pkg::StatusOk) group.esn0 = esn0;
    end

    seal_header(group);
    if (!group.withdrawn) in_order[carrier].push_back(group);
    if (group.twin != null) twin_refs[group.modcod_bank]--;
    burst_refs[group.modcod_bank]--;
    release_bank(group.modcod_bank, cycle + trailer_margin);
  endfunction

  // Records never looked up leave as GAP, then the bank is freed
  function void close_table(longint cycle, oc_demod_ref_table table_bank);
    for (int c = 0; c < 64; c++)
      if (table_bank.has_list[c])
        for (int s = 0; s < (320 >> table_bank.class_of[c]); s++)
          if (table_bank.valid[c*320+s] && !table_bank.looked[c*320+s]) begin
            oc_demod_ref_group late, gap;
            late = table_bank.late_twin[c*320+s];
            if (late != null && late.matched) continue;
            gap = side_group(cycle, table_bank, c, s, oc_demod_pkg::StatusGap);
            if (late != null) begin
              gap.twin  = late;
              late.twin = gap;
            end
          end else if (table_bank.valid[c*320+s]) close_race(cycle, table_bank, c, s);
    if (table_bank.modcod_bank >= 0) begin
      table_refs[table_bank.modcod_bank]--;
      release_bank(table_bank.modcod_bank, cycle + close_margin);
    end
    table_bank.clear();
  endfunction

  // A lookup reaches the table up to LookupCycles after its window start, so
  // a record looked up that recently may still be unlooked when the bank
  // closes and leave as GAP instead. The found group gets a GAP twin.
  function void close_race(longint cycle, oc_demod_ref_table table_bank, int carrier, int slot);
    oc_demod_ref_group found;
    oc_demod_ref_group gap;
    int index;
    index = carrier * 320 + slot;
    found = table_bank.found[index];
    if (found == null || found.twin != null || found.withdrawn || found.matched) return;
    if (cycle - table_bank.looked_cycle[index] > LookupCycles) return;
    close_races++;
    gap        = side_group(cycle, table_bank, carrier, slot, oc_demod_pkg::StatusGap);
    gap.twin   = found;
    found.twin = gap;
    if (found.order == GroupInOrder && windows[carrier].open && windows[carrier].group == found)
      twin_refs[found.modcod_bank]++;
  endfunction

  // ---------------------------------------------------------------------------
  // Queries for the scoreboard
  // ---------------------------------------------------------------------------
  // Every group of a superframe is known once the input is two ahead of it
  function bit superframe_settled(bit [23:0] sf);
    if (!cur_valid) return 0;
    return behind(sf[7:0], cur) && 8'(cur - sf[7:0]) >= 2;
  endfunction

  function int unsigned known_count(int counter);
    for (int n = 0; n < KnownCounters; n++) if (counter_number[n] == counter) return counts[n];
    return 0;
  endfunction

endclass
