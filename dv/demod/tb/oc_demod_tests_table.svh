// =============================================================================
// oc_demod_tests_table.svh : burst-table pairs, bank close, reuse and reset
// =============================================================================

// Beats of one carrier in one slot of a storm
typedef enum int {
  SlotStart,
  SlotBefore,
  SlotAfter,
  SlotAround,
  SlotMiddle,
  SlotSilent
} table_slot_e;

// Window start seen at the sample port. It is uncertain when the carrier's
// list header was taken in the same cycle, because the order of the two is
// free.
typedef struct {
  int unsigned era;
  int unsigned carrier;
  logic [7:0]  sf8;
  int unsigned slot;
  longint      cycle;
  bit          certain;
} table_start_t;

// Burst group as it left
typedef struct {
  int unsigned era;
  int unsigned carrier;
  int unsigned sf;
  int unsigned start;
  int unsigned tid;
  int unsigned header_status;
  int unsigned status;
  int unsigned llrs;
  longint      cycle;
} table_group_t;

// Record as it was taken
typedef struct {
  int unsigned era;
  int unsigned carrier;
  int unsigned sf;
  int unsigned class_id;
  int unsigned slot;
  int unsigned tid;
  longint      cycle;
} table_record_t;

// What the datasheet allows for a record, from the window starts before it
typedef enum int {
  RecordEarly,
  RecordMargin,
  RecordLate,
  RecordUnsure
} table_timing_e;

// -----------------------------------------------------------------------------
// Storm of one carrier in one superframe
// -----------------------------------------------------------------------------
class oc_demod_table_storm;

  int unsigned carrier;
  int unsigned sf;
  int unsigned class_id;
  table_slot_e kinds      [$];
  int          start_beat [$];

  function int unsigned period();
    return 25 << class_id;
  endfunction

  // Cycles from the carrier's first beat of the superframe to the start of a
  // slot, -1 when the slot has no start
  function longint start_offset(int unsigned slot);
    if (slot >= start_beat.size() || start_beat[slot] < 0) return -1;
    return longint'(start_beat[slot]) * period();
  endfunction

endclass

// -----------------------------------------------------------------------------
// List beats held back until set cycles after the carrier's first beat
// -----------------------------------------------------------------------------
class oc_demod_table_gate;

  oc_demod_list list;
  int unsigned  beats   [$];
  longint       offsets [$];

  function void add(int unsigned beat, longint offset);
    if (offsets.size() > 0 && offset < offsets[$]) offset = offsets[$];
    beats.push_back(beat);
    offsets.push_back(offset);
  endfunction

endclass

// -----------------------------------------------------------------------------
// Common steps
// -----------------------------------------------------------------------------
// Carriers send only chosen beats of every slot, each one at its class rate,
// and a skipped index takes no time. A storm slot holds the beat at offset
// 16 - W. Other slots jump over it: a beat one before or one after it, both,
// a beat at offset 500, or no beat. The test watches the ports for window
// starts, list records and burst groups, and checks every record against the
// window starts of its carrier before it.
class oc_demod_table_test extends oc_demod_test;

  localparam longint      LookupMargin = 200;
  localparam int unsigned CloseBeats   = 4;
  localparam int unsigned MiddleOffset = 500;

  int unsigned         window;
  int unsigned         tid;
  int unsigned         era;
  int unsigned         numbers   [$];
  oc_demod_table_storm storms    [longint];
  oc_demod_list        planned   [$];
  oc_demod_table_gate  gates     [$];
  bit                  unserved  [longint];

  // Port state
  bit                  in_reset  = 1'b1;
  bit                  cur_known;
  logic [7:0]          cur;
  bit                  expect_header = 1'b1;
  bit                  list_dropped;
  bit                  list_before;
  int unsigned         list_carrier;
  int unsigned         list_sf;
  int unsigned         list_class;
  bit                  group_open [Carriers];
  table_group_t        group_now  [Carriers];

  // Port records, by era
  table_start_t        starts     [$];
  table_record_t       records    [$];
  table_group_t        groups     [$];
  longint              header_at  [longint];
  longint              first_beat [longint];

  // Cycle that moved the input past each superframe, by its 8-bit number
  longint              closed_at  [longint];
  longint              held       [longint];
  longint              share      [longint];
  int unsigned         lists_in   [longint];
  longint              reset_at   [$];

  // Figures
  int unsigned         timing_count [4];
  int unsigned         margin_late;
  int unsigned         near_early;
  int unsigned         near_late;
  int unsigned         swept;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    window = urand_range(0, WindowMax);
    void'($value$plusargs("WINDOW=%d", window));
    env.plan.window               = window;
    env.plan.span_slots           = SlotsPerSf;
    env.samples.short_superframes = 1'b1;
    list_gap                      = 0;
    tb_max_cycles                 = 3_000_000;
  endfunction

  virtual task configure();
    env.set_modcods();
    env.set_window(window);
  endtask

  function void use_carrier(int unsigned carrier, int unsigned class_id);
    env.plan.class_of[carrier] = class_id;
    env.channel.set_level(carrier, 15.0);
  endfunction

  function int unsigned slots_of(int unsigned carrier);
    return SlotsPerSf >> env.plan.class_of[carrier];
  endfunction

  // ---------------------------------------------------------------------------
  // Keys
  // ---------------------------------------------------------------------------
  static function longint carrier_key(int unsigned era, logic [7:0] sf8, int unsigned carrier);
    return (longint'(era) << 16) | (longint'(sf8) << 8) | longint'(carrier);
  endfunction

  static function longint sf_key(int unsigned era, int unsigned sf);
    return (longint'(era) << 32) | longint'(sf & 24'hFFFFFF);
  endfunction

  static function string slot_key(int unsigned era, int unsigned carrier, int unsigned sf,
                                  int unsigned start);
    return $sformatf("%0d/%0d/%06h/%0d", era, carrier, sf, start);
  endfunction

  // ---------------------------------------------------------------------------
  // Storms
  // ---------------------------------------------------------------------------
  function oc_demod_table_storm plan_storm(int unsigned carrier, int unsigned sf,
                                           table_slot_e kinds[$]);
    oc_demod_table_storm storm;
    int unsigned         symbols[$];
    int unsigned         next;
    int unsigned         first;
    first               = BurstStart - window;
    storm               = new();
    storm.carrier       = carrier;
    storm.sf            = sf & 24'hFFFFFF;
    storm.class_id      = env.plan.class_of[carrier];
    storm.kinds         = kinds;
    foreach (kinds[j]) begin
      int unsigned base;
      base = 1024 * j;
      storm.start_beat.push_back(-1);
      case (kinds[j])
        SlotStart: begin
          storm.start_beat[j] = symbols.size();
          symbols.push_back(base + first);
        end
        SlotBefore: symbols.push_back(base + first - 1);
        SlotAfter:  symbols.push_back(base + first + 1);
        SlotAround: begin
          symbols.push_back(base + first - 1);
          symbols.push_back(base + first + 1);
        end
        SlotMiddle: symbols.push_back(base + MiddleOffset);
        default: ;
      endcase
    end

    next = 0;
    foreach (symbols[i]) begin
      if (symbols[i] > next) env.samples.add_fault(carrier, sf, next, FaultLeap, symbols[i]);
      next = symbols[i] + 1;
    end
    env.samples.add_fault(carrier, sf, next, FaultLeap, env.plan.span_symbols(carrier));
    storms[carrier_key(0, sf[7:0], carrier)] = storm;
    return storm;
  endfunction

  function void storm_all(int unsigned carrier, int unsigned sf, table_slot_e kind = SlotStart);
    table_slot_e kinds[$];
    repeat (slots_of(carrier)) kinds.push_back(kind);
    void'(plan_storm(carrier, sf, kinds));
  endfunction

  function table_slot_e skip_kind();
    case (urand_range(0, 4))
      0:       return SlotBefore;
      1:       return SlotAfter;
      2:       return SlotAround;
      3:       return SlotMiddle;
      default: return SlotSilent;
    endcase
  endfunction

  // A few beats of a superframe without lists move the input on
  function void plan_close(int unsigned sf, int unsigned carriers[$]);
    foreach (carriers[i])
      env.samples.add_fault(carriers[i], sf, CloseBeats, FaultLeap,
                            env.plan.span_symbols(carriers[i]));
  endfunction

  // ---------------------------------------------------------------------------
  // Lists
  // ---------------------------------------------------------------------------
  function oc_demod_list new_list(int unsigned carrier, int unsigned sf);
    oc_demod_list list;
    list          = new();
    list.carrier  = carrier;
    list.sf       = sf & 24'hFFFFFF;
    list.epoch    = env.plan.epoch;
    list.class_id = env.plan.class_of[carrier];
    list.beats.push_back(oc_demod_list::header(list.sf, list.epoch, list.class_id, 0));
    return list;
  endfunction

  // Returns the beat index of the record
  function int unsigned add_record(oc_demod_list list, int unsigned slot);
    list.beats.push_back(oc_demod_list::record(tid, slot << list.class_id, $urandom % 3));
    tid = (tid + 1) % 8192;
    return list.beats.size() - 1;
  endfunction

  function void seal(oc_demod_list list);
    list.beats[0] = oc_demod_list::header(list.sf, list.epoch, list.class_id,
                                          list.beats.size() - 1);
  endfunction

  // Records in distinct slots drawn from first to last, ascending
  function oc_demod_list random_list(int unsigned carrier, int unsigned sf, int unsigned count,
                                     int unsigned first = 0, int last = -1);
    oc_demod_list list;
    int unsigned  slots[$];
    if (last < 0) last = slots_of(carrier) - 1;
    if (count > last - first + 1) count = last - first + 1;
    list = new_list(carrier, sf);
    while (slots.size() < count) begin
      int unsigned slot;
      slot = urand_range(first, last);
      if (!(slot inside {slots})) slots.push_back(slot);
    end
    slots.sort();
    foreach (slots[i]) void'(add_record(list, slots[i]));
    seal(list);
    return list;
  endfunction

  function void queue_list(oc_demod_list list);
    planned.push_back(list);
    env.lists.add(list);
  endfunction

  function bit lists_taken(int unsigned sf);
    foreach (planned[i])
      if (planned[i].sf == (sf & 24'hFFFFFF) && planned[i].taken_cycle < 0) return 1'b0;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Lists taken while their carriers' windows start
  // ---------------------------------------------------------------------------
  // Cycles of a record after or before the start of its slot: just before,
  // within a few cycles, inside the lookup margin, after it, or well before
  function longint draw_delta();
    case (urand_range(0, 19))
      0, 1, 2, 3, 4:  return -longint'(urand_range(1, 6));
      5, 6, 7:        return urand_range(0, 2);
      8, 9, 10, 11, 12: return urand_range(3, LookupMargin);
      13, 14:         return urand_range(LookupMargin + 1, 2 * LookupMargin);
      default:        return -longint'(urand_range(7, 2 * LookupMargin));
    endcase
  endfunction

  // The list's header goes at band_first cycles after the carrier's first
  // beat and its records at moments around the starts of their slots, up to
  // band_last. Records come in pairs 2i and 2i + 1 or alone in either slot of
  // a pair. A pair's second record goes right after the first, around its own
  // slot's start, or at a random moment later. A few pairs after the band
  // follow the last gated record.
  function oc_demod_table_gate gated_list(oc_demod_table_storm storm, longint band_first,
                                          longint band_last);
    oc_demod_table_gate gate;
    oc_demod_list       list;
    longint             cursor;
    int unsigned        pair;
    int unsigned        pairs;
    longint             period;
    pairs  = storm.kinds.size() / 2;
    period = storm.period();
    list   = new_list(storm.carrier, storm.sf);
    gate   = new();
    gate.list = list;
    gate.add(0, band_first);
    cursor = band_first + 20;
    pair   = 0;

    forever begin
      int unsigned kind;
      longint      first;
      longint      second;
      longint      low;
      longint      base;
      kind   = urand_range(0, 3);
      first  = draw_delta();
      case (urand_range(0, 9))
        0, 1, 2: second = first + urand_range(0, 2);
        3, 4, 5, 6: second = period + draw_delta();
        default: second = first + urand_range(3, 300);
      endcase
      if (second < first) second = first;
      low = kind == 3 ? second : first;

      // First pair whose moments fall after the cursor and whose starts come
      // after the header
      pair += urand_range(0, 2);
      while (pair < pairs &&
             (storm.start_offset(2 * pair) < 0 || storm.start_offset(2 * pair) + low < cursor ||
              storm.start_offset(2 * pair) < band_first + 10))
        pair++;
      if (pair >= pairs) break;
      base = storm.start_offset(2 * pair);
      if (base + low > band_last) break;

      // kind 0 and 1: both records, 2: first alone, 3: second alone
      if (kind <= 1) begin
        gate.add(add_record(list, 2 * pair), base + first);
        gate.add(add_record(list, 2 * pair + 1), base + second);
        cursor = base + second;
      end else if (kind == 2) begin
        gate.add(add_record(list, 2 * pair), base + first);
        cursor = base + first;
      end else begin
        gate.add(add_record(list, 2 * pair + 1), base + second);
        cursor = base + second;
      end
      pair++;
    end

    for (int n = urand_range(1, 3); n > 0 && pair < pairs; n--) begin
      pair += urand_range(0, 3);
      if (pair >= pairs) break;
      case (urand_range(0, 2))
        0: begin
          void'(add_record(list, 2 * pair));
          void'(add_record(list, 2 * pair + 1));
        end
        1: void'(add_record(list, 2 * pair));
        default: void'(add_record(list, 2 * pair + 1));
      endcase
      pair++;
    end
    seal(list);

    list.release_beat   = 0;
    list.release_symbol = 1 << 30;
    gates.push_back(gate);
    return gate;
  endfunction

  // Releases each gated beat at its moment, list by list. A moment already
  // past releases the beat at once.
  task run_gates(int unsigned gate_era);
    foreach (gates[g]) begin
      oc_demod_table_gate gate;
      longint             key;
      gate = gates[g];
      key  = carrier_key(gate_era, gate.list.sf[7:0], gate.list.carrier);
      while (!first_beat.exists(key)) @(posedge env.sys.clk);
      foreach (gate.beats[i]) begin
        while (longint'(env.sys.cycle) < first_beat[key] + gate.offsets[i])
          @(posedge env.sys.clk);
        if (i + 1 < gate.beats.size()) gate.list.release_beat = gate.beats[i+1];
        else gate.list.release_symbol = -1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sample runs
  // ---------------------------------------------------------------------------
  // Each superframe starts once its queued lists are in
  task run_each(int unsigned sfs[$]);
    foreach (sfs[n]) begin
      int unsigned one[$];
      one.push_back(sfs[n]);
      while (!lists_taken(sfs[n]) && env.sys.rst_n) @(posedge env.sys.clk);
      env.samples.start(one);
      @(posedge env.sys.clk);
      while (env.samples.busy() && env.sys.rst_n) @(posedge env.sys.clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Port monitor
  // ---------------------------------------------------------------------------
  // A header waits while the empty slots after the last record of the list
  // before it are written, so its hold counts against that list's
  // superframe
  function void watch_list(longint cycle);
    logic [63:0] data;
    data = env.list_vif.tdata;
    if (env.list_vif.tvalid && !env.list_vif.tready) begin
      longint key;
      key = sf_key(era, expect_header && !list_before ? int'(data[55:32]) : list_sf);
      if (!held.exists(key)) held[key] = 0;
      held[key]++;
    end
    if (!(env.list_vif.tvalid && env.list_vif.tready)) return;

    if (expect_header) begin
      longint key;
      list_before  = 1'b1;
      list_carrier = env.list_vif.tdest;
      list_sf      = data[55:32];
      list_class   = data[18:16];
      list_dropped = cur_known && sf_ahead(list_sf[7:0], cur) < 0;
      if (list_dropped)
        tb_error(tb_test_name, $sformatf("list carrier %0d sf %06h taken after the input moved on",
                                         list_carrier, list_sf));
      header_at[carrier_key(era, list_sf[7:0], list_carrier)] = cycle;
      key = sf_key(era, list_sf);
      if (!share.exists(key)) begin
        share[key]    = 0;
        lists_in[key] = 0;
      end
      share[key] += SlotsPerSf >> list_class;
      lists_in[key]++;
    end else if (!list_dropped) begin
      table_record_t record;
      record.era      = era;
      record.carrier  = list_carrier;
      record.sf       = list_sf;
      record.class_id = list_class;
      record.slot     = data[24:16] >> list_class;
      record.tid      = data[44:32];
      record.cycle    = cycle;
      records.push_back(record);
    end
    expect_header = env.list_vif.tlast;
  endfunction

  function void watch_sample(longint cycle);
    logic [TuserW-1:0] user;
    int unsigned       carrier;
    logic [7:0]        sf8;
    int unsigned       symbol;
    longint            key;
    if (!(env.sample_vif.tvalid && env.sample_vif.tready)) return;
    user    = env.sample_vif.tuser;
    carrier = user[5:0];
    sf8     = user[13:6];
    symbol  = user[32:14];
    key     = carrier_key(era, sf8, carrier);
    if (!first_beat.exists(key)) first_beat[key] = cycle;

    // Every superframe behind the new one closes
    if (cur_known && sf_ahead(sf8, cur) > 0)
      foreach (header_at[k]) begin
        logic [7:0] old;
        old = k[15:8];
        if (k[47:16] == era && sf_ahead(sf8, old) > 0 && !closed_at.exists(sf_key(era, old)))
          closed_at[sf_key(era, old)] = cycle;
      end
    cur       = sf8;
    cur_known = 1'b1;

    if (symbol % 1024 == BurstStart - window && header_at.exists(key)) begin
      table_start_t start;
      start.era     = era;
      start.carrier = carrier;
      start.sf8     = sf8;
      start.slot    = symbol / 1024;
      start.cycle   = cycle;
      start.certain = header_at[key] < cycle;
      starts.push_back(start);
    end
  endfunction

  function void watch_burst(longint cycle);
    logic [63:0] data;
    int unsigned carrier;
    if (!(env.burst_vif.tvalid && env.burst_vif.tready)) return;
    data    = env.burst_vif.tdata;
    carrier = env.burst_vif.tdest;
    case (data[63:62])
      2'd0: begin
        group_open[carrier]              = 1'b1;
        group_now[carrier].era           = era;
        group_now[carrier].carrier       = carrier;
        group_now[carrier].sf            = data[45:22];
        group_now[carrier].start         = data[21:13];
        group_now[carrier].tid           = data[58:46];
        group_now[carrier].header_status = data[61:59];
        group_now[carrier].llrs          = 0;
      end
      2'd2: group_now[carrier].llrs++;
      2'd3: if (group_open[carrier]) begin
        group_now[carrier].status = data[61:59];
        group_now[carrier].cycle  = cycle;
        groups.push_back(group_now[carrier]);
        group_open[carrier] = 1'b0;
      end
      default: ;
    endcase
  endfunction

  task watch();
    forever begin
      longint cycle;
      @(posedge env.sys.clk);
      cycle = longint'(env.sys.cycle);
      if (!env.sys.rst_n) begin
        if (!in_reset) begin
          era++;
          reset_at.push_back(cycle);
          cur_known     = 1'b0;
          expect_header = 1'b1;
          list_before   = 1'b0;
          foreach (group_open[c]) group_open[c] = 1'b0;
        end
        in_reset = 1'b1;
        continue;
      end
      in_reset = 1'b0;
      watch_list(cycle);
      watch_sample(cycle);
      watch_burst(cycle);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  static function table_timing_e timing_after(longint first, longint cycle);
    if (first < 0 || first > cycle) return RecordEarly;
    if (cycle - first <= LookupMargin) return RecordMargin;
    return RecordLate;
  endfunction

  // The first window start of the carrier that makes the record's slot
  // started: one at its slot or later in its superframe, or one of a later
  // superframe. A record is unsure when an uncertain start would change that.
  function table_timing_e record_timing(table_record_t record, output bit own);
    longint      first;
    longint      first_certain;
    bit          own_unsure;
    logic [7:0]  sf8;
    sf8           = record.sf[7:0];
    first         = -1;
    first_certain = -1;
    own           = 1'b0;
    own_unsure    = 1'b0;
    foreach (starts[i]) begin
      table_start_t start;
      bit           at_slot;
      start = starts[i];
      if (start.era != record.era || start.carrier != record.carrier) continue;
      if (!((start.sf8 == sf8 && start.slot >= record.slot) || sf_ahead(start.sf8, sf8) > 0))
        continue;
      at_slot = start.sf8 == sf8 && start.slot == record.slot;
      if (start.certain) begin
        if (at_slot) own = 1'b1;
        if (first_certain < 0 || start.cycle < first_certain) first_certain = start.cycle;
      end else if (at_slot) own_unsure = 1'b1;
      if (first < 0 || start.cycle < first) first = start.cycle;
    end
    if (own_unsure || timing_after(first, record.cycle) != timing_after(first_certain, record.cycle))
      return RecordUnsure;
    return timing_after(first, record.cycle);
  endfunction

  // Outcome of a record taken before its window start: GAP in header and
  // trailer, or NO_EPOCH when its own start found it in a superframe without
  // a MODCOD bank. A start within the lookup margin of the close may not
  // have looked it up yet, so the close's GAP stands in.
  function bit early_status(table_record_t record, bit own, table_group_t group);
    bit     no_bank;
    longint closed;
    no_bank = unserved.exists(sf_key(record.era, record.sf));
    closed  = closed_at.exists(sf_key(record.era, record.sf[7:0])) ?
              closed_at[sf_key(record.era, record.sf[7:0])] : -1;
    if (group.header_status != group.status || group.llrs != 0) return 1'b0;
    if (!(no_bank && own)) return group.status == StatusGap;
    if (group.status == StatusNoEpoch) return 1'b1;
    return group.status == StatusGap && closed >= 0 &&
           closed - own_start(record) <= LookupMargin;
  endfunction

  // Every record of the eras from first_era on leaves exactly once, LATE
  // when taken over 200 cycles after the start that made its slot started,
  // not LATE when taken before it, and either way in between. A record whose
  // slot never had a start of its own leaves at the close of its bank.
  // Records of earlier eras leave at most once, and no group leaves without
  // a record of its era.
  function void check_records(int unsigned first_era = 0);
    int unsigned count [string];
    int          index [string];
    int unsigned checked;
    checked = 0;
    foreach (groups[i]) begin
      string key;
      key = slot_key(groups[i].era, groups[i].carrier, groups[i].sf, groups[i].start);
      if (!count.exists(key)) count[key] = 0;
      count[key]++;
      index[key] = i;
    end

    foreach (records[r]) begin
      table_record_t record;
      table_group_t  group;
      table_timing_e timing;
      string         key;
      string         name;
      bit            own;
      bit            late;
      bit            early;
      record = records[r];
      key    = slot_key(record.era, record.carrier, record.sf, record.slot << record.class_id);
      name   = $sformatf("carrier %0d sf %06h slot %0d (terminal %0d)", record.carrier,
                         record.sf, record.slot, record.tid);
      if (!count.exists(key)) begin
        if (record.era >= first_era)
          tb_error(tb_test_name, $sformatf("%s: no group", name));
        continue;
      end
      if (count[key] > 1 || (record.era >= first_era && count[key] != 1)) begin
        tb_error(tb_test_name, $sformatf("%s: %0d groups, want 1", name, count[key]));
        continue;
      end
      group = groups[index[key]];
      checked++;

      timing = record_timing(record, own);
      timing_count[timing]++;
      tb_note(1, tb_test_name, $sformatf("%s taken at %0d, timing %0d, header %s", name,
                                         record.cycle, timing, status_name(group.header_status)));
      if (own) begin
        longint after;
        after = record.cycle - own_start(record);
        if (after >= -8 && after < 0) near_early++;
        if (after >= 0 && after <= 8) near_late++;
      end
      late  = group.header_status == StatusLate && group.status == StatusLate &&
              group.llrs == 0;
      early = early_status(record, own, group);
      case (timing)
        RecordEarly: begin
          if (!early)
            tb_error(tb_test_name, $sformatf(
                     "%s taken before its window start: header %s, trailer %s, %0d LLR beats",
                     name, status_name(group.header_status), status_name(group.status),
                     group.llrs));
          if (!own && closed_at.exists(sf_key(record.era, record.sf[7:0]))) begin
            swept++;
            if (group.cycle <= closed_at[sf_key(record.era, record.sf[7:0])])
              tb_error(tb_test_name, $sformatf("%s, never looked up, left before its bank closed",
                                               name));
          end
        end
        RecordMargin: begin
          if (!late && !early)
            tb_error(tb_test_name, $sformatf(
                     "%s taken within %0d cycles of its window start: header %s, trailer %s",
                     name, LookupMargin, status_name(group.header_status),
                     status_name(group.status)));
          if (late) margin_late++;
        end
        RecordLate:
          if (!late)
            tb_error(tb_test_name, $sformatf(
                     "%s taken %0d cycles or more after its window start: header %s, trailer %s",
                     name, LookupMargin + 1, status_name(group.header_status),
                     status_name(group.status)));
        default: ;
      endcase
    end

    foreach (groups[i]) begin
      bit known;
      known = 1'b0;
      foreach (records[r])
        if (records[r].era == groups[i].era && records[r].carrier == groups[i].carrier &&
            records[r].sf == groups[i].sf &&
            (records[r].slot << records[r].class_id) == groups[i].start) begin
          known = 1'b1;
          if (records[r].tid != groups[i].tid)
            tb_error(tb_test_name, $sformatf(
                     "carrier %0d sf %06h start %0d: terminal %0d, the record holds %0d",
                     groups[i].carrier, groups[i].sf, groups[i].start, groups[i].tid,
                     records[r].tid));
        end
      if (!known)
        tb_error(tb_test_name, $sformatf("carrier %0d sf %06h start %0d: group %s without a record",
                                         groups[i].carrier, groups[i].sf, groups[i].start,
                                         status_name(groups[i].status)));
    end

    tb_figure({tb_test_name, "_records"},
              $sformatf("%0d records, %0d groups, %0d taken before their window start (%0d within 8 cycles of their own), %0d within %0d cycles after it (%0d within 8 cycles of their own, %0d LATE), %0d later, %0d unsure, %0d left at a bank close",
                        records.size(), groups.size(), timing_count[RecordEarly], near_early,
                        timing_count[RecordMargin], LookupMargin, near_late, margin_late,
                        timing_count[RecordLate], timing_count[RecordUnsure], swept));
    if (checked == 0) tb_error(tb_test_name, "no record checked");
  endfunction

  // Cycle of the start of the record's own slot
  function longint own_start(table_record_t record);
    foreach (starts[i])
      if (starts[i].era == record.era && starts[i].carrier == record.carrier &&
          starts[i].sf8 == record.sf[7:0] && starts[i].slot == record.slot)
        return starts[i].cycle;
    return record.cycle;
  endfunction

  // s_list_tready low while a list of the superframe is written, against the
  // sum of 320 / 2^class over its lists
  function void check_holds(int unsigned check_era, int unsigned sfs[$]);
    foreach (sfs[n]) begin
      longint key;
      longint low;
      longint limit;
      key   = sf_key(check_era, sfs[n]);
      low   = held.exists(key) ? held[key] : 0;
      limit = share.exists(key) ? share[key] : 0;
      tb_figure($sformatf("%s_sf_%06h_held", tb_test_name, sfs[n]),
                $sformatf("%0d lists, s_list_tready low %0d cycles of %0d allowed",
                          lists_in.exists(key) ? lists_in[key] : 0, low, limit));
      if (low > limit)
        tb_error(tb_test_name, $sformatf("sf %06h: s_list_tready low %0d cycles, more than %0d",
                                         sfs[n], low, limit));
    end
  endfunction

  function void check_lists();
    int unsigned missing;
    missing = 0;
    foreach (planned[i]) if (planned[i].taken_cycle < 0) missing++;
    if (missing != 0)
      tb_error(tb_test_name, $sformatf("%0d lists of %0d never taken", missing, planned.size()));
    if (env.model.known_count(11) != 0)
      tb_error(tb_test_name, $sformatf("%0d lists or records dropped", env.model.known_count(11)));
  endfunction

endclass

// -----------------------------------------------------------------------------
// Records in slot pairs taken around their window starts
// -----------------------------------------------------------------------------
// Carriers 0 and 1 (class 0) have lists of a few records taken before each
// superframe. Carriers 2 to 8 (three of class 0, two of class 1 and two of
// class 5, in a random order) have their lists taken during it, one after the
// other, each over its own band of the superframe. Every carrier sends the
// beat at offset 16 - W of each of its slots, so that every beat starts a
// window and cuts the one before. Records sit in both slots of a pair or in
// either alone, and each is taken just before its slot's start, within a
// few cycles of it, inside the 200-cycle lookup margin, after it, or well
// before it. +SF sets the number of superframes.
class oc_demod_test_table_pairs extends oc_demod_table_test;

  localparam int unsigned Background = 2;
  localparam int unsigned Gated      = 7;
  localparam longint      BandStart  = 150;

  int unsigned gated_classes [$] = '{0, 0, 0, 1, 1, 5, 5};

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    super.set_defaults();
    superframes = 3;
    first_sf    = 24'h5C1000;
    gated_classes.shuffle();
    for (int c = 0; c < int'(Background); c++) use_carrier(c, 0);
    foreach (gated_classes[i]) use_carrier(Background + i, gated_classes[i]);
    env.samples.aligned        = 1'b1;
    env.samples.class_delay[1] = 12;
    env.samples.class_delay[5] = 6;
  endfunction

  function longint band_length(int unsigned class_id);
    longint length;
    length = class_id == 0 ? 550 : class_id == 1 ? 850 : 1700;
    return length * urand_range(90, 110) / 100;
  endfunction

  // Lists of one superframe: the background first, then the gated ones
  function void plan_superframe(int unsigned sf);
    longint band;
    for (int c = 0; c < int'(Background); c++) begin
      storm_all(c, sf);
      queue_list(random_list(c, sf, urand_range(0, 6)));
    end
    band = BandStart;
    for (int c = Background; c < int'(Background + Gated); c++) begin
      oc_demod_table_storm storm;
      oc_demod_table_gate  gate;
      longint              length;
      storm_all(c, sf);
      storm  = storms[carrier_key(0, sf[7:0], c)];
      length = band_length(env.plan.class_of[c]);
      gate   = gated_list(storm, band, band + length);
      queue_list(gate.list);
      band += length;
    end
  endfunction

  virtual task body();
    configure();
    fork
      watch();
    join_none
    run_pairs();
  endtask

  task run_pairs();
    int unsigned carriers[$];
    for (int c = 0; c < int'(Background + Gated); c++) carriers.push_back(c);
    env.samples.current_sf = first_sf;
    for (int unsigned n = 0; n < superframes; n++) begin
      numbers.push_back((first_sf + n) & 24'hFFFFFF);
      plan_superframe(numbers[n]);
    end
    numbers.push_back((first_sf + superframes) & 24'hFFFFFF);
    plan_close(numbers[$], carriers);

    fork
      run_gates(0);
    join_none
    while (!lists_taken_before(first_sf) && env.sys.rst_n) @(posedge env.sys.clk);
    env.samples.start(numbers);
    while ((env.samples.busy() || env.lists.busy()) && env.sys.rst_n) @(posedge env.sys.clk);
  endtask

  // Background lists of a superframe, which go before its first beat
  function bit lists_taken_before(int unsigned sf);
    foreach (planned[i])
      if (planned[i].sf == sf && planned[i].carrier < Background && planned[i].taken_cycle < 0)
        return 1'b0;
    return 1'b1;
  endfunction

  virtual function void check();
    string order;
    order = "";
    foreach (gated_classes[i]) order = {order, $sformatf("%0d", gated_classes[i])};
    tb_figure({tb_test_name, "_plan"}, $sformatf("W %0d, %0d superframes, classes of carriers 2 to 8: %s",
                                                 window, superframes, order));
    check_records();
    check_lists();
    for (int n = 0; n < int'(superframes); n++) begin
      longint key;
      key = sf_key(0, numbers[n]);
      tb_figure($sformatf("%s_sf_%06h_held", tb_test_name, numbers[n]),
                $sformatf("s_list_tready low %0d cycles, %0d allowed",
                          held.exists(key) ? held[key] : 0, share.exists(key) ? share[key] : 0));
    end
    if (near_early + near_late == 0)
      tb_error(tb_test_name, "no record taken within 8 cycles of its own window start");
    if (timing_count[RecordMargin] == 0)
      tb_error(tb_test_name, "no record taken within the lookup margin");
    if (timing_count[RecordLate] == 0) tb_error(tb_test_name, "no record taken after the margin");
  endfunction

endclass

// -----------------------------------------------------------------------------
// Bank close after slots whose window start was jumped over
// -----------------------------------------------------------------------------
// Ten carriers of every class have their lists taken before each superframe.
// In about one pair of slots in eight, one or both slots have no beat at
// offset 16 - W: the carrier sends the beat one before it, one after it,
// both, one at offset 500, or nothing in that slot. Every other slot has its
// start. The records of a pair are in both slots, in either, or in neither.
// A few beats of the next superframe close the bank. Records of skipped
// slots must leave once each with GAP after the close, and records of
// started slots exactly once.
class oc_demod_test_table_close extends oc_demod_table_test;

  int unsigned classes [10] = '{0, 0, 0, 0, 1, 1, 2, 3, 4, 5};
  int unsigned skip_percent = 12;
  int unsigned combos  [4][4];

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    super.set_defaults();
    superframes = 2;
    first_sf    = 24'h22A0F0;
    void'($value$plusargs("SKIP=%d", skip_percent));
    foreach (classes[c]) use_carrier(c, classes[c]);
  endfunction

  // Kinds and records pair by pair. combos counts pairs by which slots are
  // skipped (none, first, second, both) and which hold records.
  function oc_demod_list plan_carrier(int unsigned carrier, int unsigned sf);
    table_slot_e  kinds[$];
    oc_demod_list list;
    list = new_list(carrier, sf);
    for (int unsigned pair = 0; pair < slots_of(carrier) / 2; pair++) begin
      int unsigned skips;
      int unsigned filled;
      skips  = chance(skip_percent) ? urand_range(1, 3) : 0;
      filled = urand_range(0, 3);
      kinds.push_back(skips[0] ? skip_kind() : SlotStart);
      kinds.push_back(skips[1] ? skip_kind() : SlotStart);
      if (filled[0]) void'(add_record(list, 2 * pair));
      if (filled[1]) void'(add_record(list, 2 * pair + 1));
      combos[skips][filled]++;
    end
    void'(plan_storm(carrier, sf, kinds));
    seal(list);
    return list;
  endfunction

  virtual task body();
    int unsigned carriers[$];
    configure();
    fork
      watch();
    join_none
    foreach (classes[c]) carriers.push_back(c);
    env.samples.current_sf = first_sf;
    for (int unsigned n = 0; n < superframes; n++) begin
      numbers.push_back((first_sf + n) & 24'hFFFFFF);
      foreach (classes[c]) queue_list(plan_carrier(c, numbers[n]));
    end
    numbers.push_back((first_sf + superframes) & 24'hFFFFFF);
    plan_close(numbers[$], carriers);
    run_each(numbers);
  endtask

  virtual function void check();
    tb_figure({tb_test_name, "_plan"}, $sformatf("W %0d, %0d superframes, %0d percent of pairs skipped",
                                                 window, superframes, skip_percent));
    tb_figure({tb_test_name, "_pairs"},
              $sformatf("skipped none/first/second/both with records in both: %0d %0d %0d %0d, first only: %0d %0d %0d %0d, second only: %0d %0d %0d %0d",
                        combos[0][3], combos[1][3], combos[2][3], combos[3][3],
                        combos[0][1], combos[1][1], combos[2][1], combos[3][1],
                        combos[0][2], combos[1][2], combos[2][2], combos[3][2]));
    check_records();
    check_lists();
    if (swept == 0) tb_error(tb_test_name, "no record left at a bank close");
  endfunction

endclass

// -----------------------------------------------------------------------------
// Table banks used again
// -----------------------------------------------------------------------------
// Four carriers with the same classes and list order in every superframe, so
// that their slots sit at the same table addresses in every bank: 0 and 1 of
// class 0, 2 of class 1 and 3 of class 5. In each superframe the
// carriers storm the first +SLOTS class-0 slots' time, each slot started or
// skipped at random, and send nothing after. Every slot there holds a record
// at random, and a few records lie in the slots never reached. Lists go up
// to 17 superframes ahead, so all 18 banks are taken before the first beat,
// and each later superframe's lists wait for the bank that the close of the
// superframe 18 before frees. Against that earlier use of the bank, slots
// that were looked up then are empty now and the reverse, at random.
class oc_demod_test_table_reuse extends oc_demod_table_test;

  localparam int unsigned Beyond = 4;

  int unsigned reach = 40;
  int unsigned classes [4] = '{0, 0, 1, 5};

  // Slots with a record and slots started, by superframe index and carrier
  bit          has_record [int unsigned][int unsigned][int unsigned];
  bit          started    [int unsigned][int unsigned][int unsigned];

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    super.set_defaults();
    superframes = 40;
    lead        = 17;
    first_sf    = 24'h7FFFF2;
    void'($value$plusargs("SLOTS=%d", reach));
    foreach (classes[c]) use_carrier(c, classes[c]);
  endfunction

  function oc_demod_list plan_carrier(int unsigned n, int unsigned carrier, int unsigned sf);
    table_slot_e  kinds[$];
    oc_demod_list list;
    int unsigned  reached;
    int unsigned  beyond[$];
    reached = (reach + (1 << classes[carrier]) - 1) >> classes[carrier];
    list    = new_list(carrier, sf);
    while (beyond.size() < Beyond) begin
      int unsigned slot;
      slot = urand_range(reached, slots_of(carrier) - 1);
      if (!(slot inside {beyond})) beyond.push_back(slot);
    end
    for (int unsigned slot = 0; slot < slots_of(carrier); slot++) begin
      bit record;
      if (slot < reached) begin
        kinds.push_back(chance(60) ? SlotStart : skip_kind());
        record = chance(50);
      end else begin
        kinds.push_back(SlotSilent);
        record = slot inside {beyond};
      end
      started[n][carrier][slot] = kinds[slot] == SlotStart;
      has_record[n][carrier][slot] = record;
      if (record) void'(add_record(list, slot));
    end
    void'(plan_storm(carrier, sf, kinds));
    seal(list);
    return list;
  endfunction

  virtual task body();
    int unsigned carriers[$];
    configure();
    fork
      watch();
    join_none
    foreach (classes[c]) carriers.push_back(c);
    env.samples.current_sf = first_sf;
    for (int unsigned n = 0; n < superframes; n++) begin
      numbers.push_back((first_sf + n) & 24'hFFFFFF);
      foreach (classes[c]) queue_list(plan_carrier(n, c, numbers[n]));
    end
    numbers.push_back((first_sf + superframes) & 24'hFFFFFF);
    plan_close(numbers[$], carriers);
    run_each(numbers);
  endtask

  // Slots of each superframe against the last one in its bank
  virtual function void check();
    int unsigned looked_now_empty;
    int unsigned empty_now_record;
    int unsigned looked_now_unlooked;
    looked_now_empty    = 0;
    empty_now_record    = 0;
    looked_now_unlooked = 0;
    for (int unsigned n = 18; n < superframes; n++)
      foreach (classes[c])
        for (int unsigned slot = 0; slot < slots_of(c); slot++) begin
          bit looked_before;
          looked_before = started[n-18][c][slot];
          if (looked_before && !has_record[n][c][slot]) looked_now_empty++;
          if (!has_record[n-18][c][slot] && has_record[n][c][slot]) empty_now_record++;
          if (looked_before && has_record[n][c][slot] && !started[n][c][slot])
            looked_now_unlooked++;
        end
    tb_figure({tb_test_name, "_plan"}, $sformatf("W %0d, %0d superframes, %0d class-0 slots reached",
                                                 window, superframes, reach));
    tb_figure({tb_test_name, "_against_18_before"},
              $sformatf("%0d slots started then and empty now, %0d empty then with a record now, %0d started then with a record now never looked up",
                        looked_now_empty, empty_now_record, looked_now_unlooked));
    check_records();
    check_lists();
    if (swept == 0) tb_error(tb_test_name, "no record left at a bank close");
  endfunction

endclass

// -----------------------------------------------------------------------------
// Small full lists during a storm
// -----------------------------------------------------------------------------
// Twelve class-0 carriers 0 to 11 send the beat at offset 16 - W of every
// slot of each superframe, and their lists, with zero to four records, are
// taken before it. Carriers 12 to 19 (four of class 4 and four of class 5)
// send no beats, and their lists, with a record in every slot, are sent back
// to back from +DELAY cycles after the superframe's first beat. Their
// records leave at the bank close. The cycles with s_list_tvalid high and
// s_list_tready low are summed per superframe and held to the sum of
// 320 / 2^class over its lists.
class oc_demod_test_table_small extends oc_demod_table_test;

  localparam int unsigned Storming = 12;
  localparam int unsigned Small    = 8;

  int unsigned  delay;
  oc_demod_list small_lists [$];

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    int unsigned order[$];
    super.set_defaults();
    superframes = 2;
    first_sf    = 24'h0B3300;
    delay       = urand_range(0, 400);
    void'($value$plusargs("DELAY=%d", delay));
    for (int c = 0; c < int'(Storming); c++) use_carrier(c, 0);
    order = '{4, 4, 4, 4, 5, 5, 5, 5};
    order.shuffle();
    foreach (order[i]) use_carrier(Storming + i, order[i]);
  endfunction

  function oc_demod_list full_list(int unsigned carrier, int unsigned sf);
    oc_demod_list list;
    list = new_list(carrier, sf);
    for (int unsigned slot = 0; slot < slots_of(carrier); slot++) void'(add_record(list, slot));
    seal(list);
    return list;
  endfunction

  function void queue_storming(int unsigned sf);
    for (int c = 0; c < int'(Storming); c++) queue_list(random_list(c, sf, urand_range(0, 4)));
  endfunction

  // Small lists of each superframe from its first beat on, and the storming
  // lists of the next one behind them
  task feed(int unsigned sfs[$]);
    foreach (sfs[n]) begin
      while (!first_beat.exists(carrier_key(0, sfs[n][7:0], 0))) @(posedge env.sys.clk);
      repeat (delay) @(posedge env.sys.clk);
      foreach (small_lists[i]) if (small_lists[i].sf == sfs[n]) queue_list(small_lists[i]);
      if (n + 1 < sfs.size()) queue_storming(sfs[n+1]);
    end
  endtask

  virtual task body();
    int unsigned carriers[$];
    int unsigned storming[$];
    configure();
    fork
      watch();
    join_none
    for (int c = 0; c < int'(Storming + Small); c++) carriers.push_back(c);
    for (int unsigned n = 0; n < superframes; n++) begin
      int unsigned sf;
      sf = (first_sf + n) & 24'hFFFFFF;
      numbers.push_back(sf);
      storming.push_back(sf);
      for (int c = 0; c < int'(Storming); c++) storm_all(c, sf);
      for (int c = Storming; c < int'(Storming + Small); c++) begin
        storm_all(c, sf, SlotSilent);
        small_lists.push_back(full_list(c, sf));
      end
    end
    numbers.push_back((first_sf + superframes) & 24'hFFFFFF);
    plan_close(numbers[$], carriers);

    env.samples.current_sf = first_sf;
    queue_storming(first_sf);
    fork
      feed(storming);
    join_none
    run_each(numbers);
  endtask

  function string small_text(int unsigned sf);
    string text;
    text = "";
    foreach (small_lists[i])
      if (small_lists[i].sf == sf)
        text = {text, text == "" ? "" : ", ",
                $sformatf("%0d:%0d", small_lists[i].carrier, small_lists[i].held_cycles)};
    return text;
  endfunction

  virtual function void check();
    int unsigned storming[$];
    tb_figure({tb_test_name, "_plan"}, $sformatf("W %0d, small lists %0d cycles after the first beat",
                                                 window, delay));
    for (int n = 0; n < int'(superframes); n++) begin
      storming.push_back(numbers[n]);
      tb_figure($sformatf("%s_sf_%06h_small", tb_test_name, numbers[n]),
                $sformatf("carrier:held %s", small_text(numbers[n])));
    end
    check_holds(0, storming);
    check_records();
    check_lists();
  endfunction

endclass

// -----------------------------------------------------------------------------
// Reset in a storm with a list half taken
// -----------------------------------------------------------------------------
// The input of table_pairs, reset while one of the gated lists of the first
// superframe is half taken. Right after the reset, lists of the same
// superframe number go in, the first in the first cycle after reset, before
// any register is written, so that the superframe has no MODCOD bank. The
// registers are set once that list is in, and the lists of the next
// superframe follow. Once all are in, the carriers storm the first
// superframe with skipped slots as in table_close and the second with every
// start. Nothing
// taken before the reset may leave after it, and every record taken after
// it must leave as the datasheet says.
class oc_demod_test_table_reset extends oc_demod_test_table_pairs;

  localparam int unsigned SkipPercent = 12;

  int unsigned reset_list;
  int unsigned reset_after;
  int unsigned reset_cycles;
  int unsigned reset_carrier;
  int unsigned reset_beat;
  bit          held_at_reset;
  bit          first_taken;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    super.set_defaults();
    superframes  = 2;
    first_sf     = 24'h3C0010;
    reset_list   = urand_range(1, Gated - 2);
    reset_after  = urand_range(1, 5);
    reset_cycles = urand_range(1, 40);
  endfunction

  // A gated list of the first superframe with its header and up to four
  // records in and beats left
  function bit half_taken();
    oc_demod_list list;
    int unsigned  taken;
    list = env.lists.current;
    if (list == null || list.sf != first_sf || list.carrier < Background + reset_list) return 1'b0;
    taken = env.lists.index;
    return taken < list.beats.size() && (taken >= reset_after || taken + 1 == list.beats.size());
  endfunction

  task storm_until_reset();
    fork
      begin
        fork
          run_pairs();
          begin
            while (!half_taken()) @(posedge env.sys.clk);
            repeat (urand_range(0, 30)) @(posedge env.sys.clk);
          end
        join_any
        disable fork;
      end
    join
    if (env.lists.current != null) begin
      reset_carrier = env.lists.current.carrier;
      reset_beat    = env.lists.index;
    end
    held_at_reset = env.list_vif.tvalid && !env.list_vif.tready;
  endtask

  // Lists after the reset: the first goes in the first cycle after it
  function void plan_after(int unsigned sf, bit skips);
    for (int c = 0; c < int'(Background + Gated); c++) begin
      table_slot_e kinds[$];
      for (int unsigned slot = 0; slot < slots_of(c); slot++)
        kinds.push_back(skips && chance(SkipPercent) ? skip_kind() : SlotStart);
      void'(plan_storm(c, sf, kinds));
      planned.push_back(random_list(c, sf, urand_range(2, 10)));
    end
  endfunction

  task reset_with_lists();
    env.sys.rst_n <= 1'b0;
    repeat (reset_cycles) @(posedge env.sys.clk);
    @(negedge env.sys.clk);
    planned.delete();
    gates.delete();
    env.samples.fault_kind.delete();
    env.samples.fault_value.delete();
    env.samples.current_sf = first_sf;
    plan_after(first_sf, 1'b1);
    foreach (planned[i]) env.lists.add(planned[i]);
    env.lists.release_next = 1'b1;
    @(posedge env.sys.clk);
    @(negedge env.sys.clk);
    env.sys.rst_n <= 1'b1;
    env.resets++;
    @(posedge env.sys.clk);
    first_taken = env.list_vif.tvalid && env.list_vif.tready;
  endtask

  virtual task body();
    int unsigned carriers[$];
    int unsigned after[$];
    configure();
    fork
      watch();
    join_none
    storm_until_reset();
    tb_note(0, tb_test_name, $sformatf("reset at cycle %0d", tb_cycle));
    reset_with_lists();
    unserved[sf_key(1, first_sf)] = 1'b1;

    // Registers once the first list has chosen its bank
    while (!header_at.exists(carrier_key(1, first_sf[7:0], 0))) @(posedge env.sys.clk);
    configure();
    plan_after(first_sf + 1, 1'b0);
    for (int i = Background + Gated; i < planned.size(); i++) env.lists.add(planned[i]);

    for (int c = 0; c < int'(Background + Gated); c++) carriers.push_back(c);
    after = '{first_sf, (first_sf + 1) & 24'hFFFFFF, (first_sf + 2) & 24'hFFFFFF};
    plan_close(after[2], carriers);
    while (!lists_taken(after[1]) && env.sys.rst_n) @(posedge env.sys.clk);
    run_each(after);
  endtask

  virtual function void check();
    tb_figure({tb_test_name, "_plan"},
              $sformatf("W %0d, reset of %0d cycles at cycle %0d with beat %0d of carrier %0d's list on the port, %s",
                        window, reset_cycles, reset_at.size() > 0 ? reset_at[0] : -1, reset_beat,
                        reset_carrier, held_at_reset ? "held" : "not held"));
    if (era != 1) tb_error(tb_test_name, $sformatf("%0d resets seen, want 1", era));
    if (!first_taken)
      tb_error(tb_test_name, "list beat not taken in the first cycle after reset");
    check_holds(1, '{first_sf, (first_sf + 1) & 24'hFFFFFF});
    check_records(1);
    check_lists();
  endfunction

endclass
