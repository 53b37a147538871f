// =============================================================================
// oc_demod_tests_jitter.svh : window starts at uneven spacing
// =============================================================================

// -----------------------------------------------------------------------------
// Common steps
// -----------------------------------------------------------------------------
// The carriers of the pool tests, with the spacing of single beats set
// instead of the class rate. The ring of one carrier is watched through the
// ring monitor, for the figures only.
class oc_demod_jitter_test extends oc_demod_pool_test;

  int unsigned watched_carrier;
  int unsigned watched_slot;
  int          ring_at_start = -1;
  int unsigned ring_peak;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  // Cycles from the carrier's beat before to the beat at an offset of a slot
  function void space(int unsigned carrier, int unsigned slot, int unsigned offset,
                      int unsigned gap);
    env.samples.beat_gap[oc_demod_sample_source::fault_key(carrier, first_sf,
                                                           1024 * slot + offset)] = gap;
  endfunction

  // Most beats the ring held before the window start of a slot, and the
  // beats it held at that start
  task watch_ring(int unsigned carrier, int unsigned slot);
    logic [TuserW-1:0] start_user;
    watched_carrier = carrier;
    watched_slot    = slot;
    start_user      = {SymbolW'(1024 * slot + 16 - Window), SfTagW'(first_sf), CarrierW'(carrier)};
    while (tb_ring_monitor && ring_at_start < 0) begin
      @(posedge env.sys.clk);
      if (tb_ring_behind[carrier] > ring_peak) ring_peak = tb_ring_behind[carrier];
      if (env.sample_vif.tvalid && env.sample_vif.tready && env.sample_vif.tuser == start_user)
        ring_at_start = tb_ring_behind[carrier];
    end
  endtask

  function void report_watch();
    string name;
    name = $sformatf("%s_carrier_%0d_ring", tb_test_name, watched_carrier);
    if (!tb_ring_monitor) tb_figure(name, "not measured, no ring monitor in the build");
    else
      tb_figure(name, $sformatf("%0d beats at the slot-%0d start, at most %0d before it",
                                ring_at_start, watched_slot, ring_peak));
  endfunction

  function void expect_no_overrun();
    int unsigned count;
    string       first;
    count = 0;
    foreach (env.measure.outcomes[i]) begin
      oc_demod_outcome_t outcome;
      outcome = env.measure.outcomes[i];
      if (outcome.status != StatusOverrun && outcome.header_status != StatusOverrun) continue;
      if (count == 0)
        first = $sformatf("carrier %0d slot %0d", outcome.carrier,
                          outcome.start >> class_of(outcome.carrier));
      count++;
    end
    if (count != 0)
      tb_error(tb_test_name, $sformatf("%0d groups with OVERRUN, the first on %s", count, first));
  endfunction

endclass

// -----------------------------------------------------------------------------
// Window starts in pairs at full grid load
// -----------------------------------------------------------------------------
// Carriers 0 to 11 (class 0), 12 (class 1), 13 (class 2) and 14 (class 5)
// fill the burst table with 4,090 slots. Each sends only the beat at offset
// 8 of its slots up to class-0 slot 189, two slots' beats one cycle apart
// and the pairs 50 x 2^class cycles apart, so every carrier keeps its class
// rate. Each carrier has its own two cycles of the 50, which keeps every pair
// whole on the port and leaves at most about 2,100 beats in 4,096 cycles. A
// beat at offset 500 of the last slot ends the last window. Every carrier
// but 11 has a record in slot j when j mod 3 = c mod 3. Carrier 11's list
// holds slot 190 alone, which it sends whole at its class rate after the
// pairs, a QPSK burst at 25 dB without timing or frequency offset. Its 190
// windows without a record store no beat, so the burst must leave OK with
// every LLR beat.
class oc_demod_test_jitter_pairs extends oc_demod_jitter_test;

  localparam int unsigned Target     = 11;
  localparam int unsigned TargetSlot = 190;
  localparam int unsigned PairPeriod = 50;
  localparam int unsigned TailOffset = 500;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    super.set_defaults();
    first_sf = 24'h5C2000;
  endfunction

  // Beats of a carrier's slots in pairs, then the beat that ends the last
  // window
  function void plan_pairs(int unsigned carrier);
    int unsigned period;
    int unsigned slots;
    period = PairPeriod << class_of(carrier);
    slots  = (TargetSlot + (1 << class_of(carrier)) - 1) >> class_of(carrier);
    for (int unsigned slot = 0; slot < slots; slot++) begin
      send(carrier, slot, 16 - Window, 16 - Window);
      if (slot > 0) space(carrier, slot, 16 - Window, slot % 2 == 1 ? 1 : period - 1);
      if (carrier != Target && slot % 3 == carrier % 3) record_slot(carrier, slot);
    end
    if (carrier == Target) return;
    send(carrier, slots - 1, TailOffset, TailOffset);
    space(carrier, slots - 1, TailOffset, period - 1);
  endfunction

  virtual task body();
    int unsigned positions[$];
    for (int unsigned c = 0; c <= 14; c++)
      use_carrier(c, c < 12 ? 0 : c == 12 ? 1 : c == 13 ? 2 : 5);

    // Two cycles of the 50 per carrier
    for (int unsigned p = 0; p < PairPeriod / 2; p++) positions.push_back(2 * p);
    positions.shuffle();
    foreach (used[i]) env.samples.carrier_delay[used[i]] = positions[i];

    foreach (used[i]) plan_pairs(used[i]);
    whole(Target, TargetSlot);
    space(Target, TargetSlot, 16 - Window, PairPeriod - 1);
    record_slot(Target, TargetSlot);

    fork
      watch_ring(Target, TargetSlot);
    join_none
    run_traffic();
  endtask

  virtual function void check();
    oc_demod_outcome_t outcome;
    tb_figure("jitter_pairs_input", $sformatf("peak %0d beats in 4,096 cycles",
                                              env.samples.peak_count));
    report_watch();
    expect_slot(Target, TargetSlot, StatusOk, StatusOk, DataSymbols, outcome);
    expect_no_overrun();
    foreach (used[i]) expect_record_order(used[i]);
    expect_latency();
    expect_model();
  endfunction

endclass

// -----------------------------------------------------------------------------
// One carrier starting a window every two cycles
// -----------------------------------------------------------------------------
// Carrier 9 (class 0) is alone and sends a beat every two cycles, as in
// fast_input: the beat at offset 8 of slots 0 to 199, which have no record,
// and then slot 200, which has one. The ring is sized for the class rate,
// and at this rate a window can fill it with its own beats, so slot 200 is
// cut after 112 beats by the start of slot 201. That is fewer than the
// ring's 128 beats, so slot 200 can overrun only on beats that earlier
// windows left in the ring, and windows without a record store none. It
// must leave detected with GAP and the LLR beats that its 112 beats allow.
// With +WHOLE=1 slot 200 is sent whole at the class rate after the fast
// starts and must leave OK with every LLR beat.
class oc_demod_test_jitter_fast extends oc_demod_jitter_test;

  localparam int unsigned Fast       = 9;
  localparam int unsigned StormSlots = 200;
  localparam int unsigned FastGap    = 2;
  localparam int unsigned CutBeats   = 112;

  bit whole_slot;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    super.set_defaults();
    first_sf = 24'h5C3000;
    void'($value$plusargs("WHOLE=%d", whole_slot));
  endfunction

  function int unsigned last_offset();
    return 16 - Window + CutBeats - 1;
  endfunction

  virtual task body();
    use_carrier(Fast, 0);
    for (int unsigned slot = 0; slot < StormSlots; slot++) begin
      send(Fast, slot, 16 - Window, 16 - Window);
      if (slot > 0) space(Fast, slot, 16 - Window, FastGap);
    end
    record_slot(Fast, StormSlots);

    if (whole_slot) begin
      whole(Fast, StormSlots);
      space(Fast, StormSlots, 16 - Window, FastGap);
    end else begin
      send(Fast, StormSlots, 16 - Window, last_offset());
      for (int unsigned offset = 16 - Window; offset <= last_offset(); offset++)
        space(Fast, StormSlots, offset, FastGap);
      send(Fast, StormSlots + 1, 16 - Window, 16 - Window);
      space(Fast, StormSlots + 1, 16 - Window, FastGap);
    end

    fork
      watch_ring(Fast, StormSlots);
    join_none
    run_traffic();
  endtask

  virtual function void check();
    oc_demod_outcome_t outcome;
    tb_figure("jitter_fast_plan", whole_slot ? "slot 200 whole at the class rate" :
                                               $sformatf("slot 200 cut after %0d beats", CutBeats));
    report_watch();
    if (whole_slot) expect_searched(Fast, StormSlots);
    else begin
      if (find_slot(Fast, StormSlots, outcome) && outcome.header_status != StatusOk)
        tb_error(tb_test_name, $sformatf("carrier %0d slot %0d: header %s, want OK", Fast,
                                         StormSlots, status_name(outcome.header_status)));
      expect_cut(Fast, StormSlots, last_offset());
    end
    expect_no_overrun();
    expect_latency();
    expect_model();
  endfunction

endclass

// -----------------------------------------------------------------------------
// Random spacing over three superframes
// -----------------------------------------------------------------------------
// The carriers of jitter_pairs storm every slot of three superframes, with W
// drawn per superframe and written while the input waits 4,100 cycles
// between superframes. Most windows hold the beat at offset 16 - W alone,
// some 2 to 12 beats, some their UW region and up to 24 beats more, and one
// in two superframes of a class-0 carrier has one whole slot. The last slot
// of each carrier is a window with a record that holds its region (classes
// 0 to 2) or a few beats, and a beat at offset 600 ends it. A carrier has
// records in none of its other slots in +QUIET percent of its superframes,
// and otherwise in 5 to 60 percent of its short windows and three in four of
// its longer ones.
//
// A beat comes 1 to 5 cycles after the carrier's beat before a third of the
// time, 6 cycles to one class period (25 x 2^class) a tenth of the time and
// otherwise one to 2.4 class periods, 1 to 60 cycles at class 0 and near
// the class rate on average. A carrier never sends more than its class rate
// allows in 4,096 cycles, which holds the sum to about 2,100 beats in any
// 4,096 cycles. Whole slots go at the class rate.
//
// Every window but the whole ones holds at most 128 beats, the ring's size,
// and a whole window at the class rate fits the ring at full load, so no
// window may overrun. Every record gives one group, in slot order per
// carrier, with GAP and no LLR beat for a window cut before its UW region's
// last beat, GAP and the LLR beats its stored beats allow for a longer cut
// window, and OK with every LLR beat for a whole one.
class oc_demod_test_jitter_mix extends oc_demod_test;

  localparam real         Level       = 25.0;
  localparam int unsigned Rounds      = 3;
  localparam int unsigned RateSpan    = 4096;
  localparam int unsigned RoundDelay  = 4100;
  localparam int unsigned ShortMax    = 12;
  localparam int unsigned RegionExtra = 24;
  localparam int unsigned TailOffset  = 600;

  typedef enum int {
    PieceStart,
    PieceShort,
    PieceRegion,
    PieceWhole
  } piece_e;

  typedef struct {
    int unsigned carrier;
    int unsigned sf;
    int unsigned slot;
    int unsigned window;
    piece_e      kind;
    int unsigned beats;
    bit          record;
  } jitter_window_t;

  int unsigned    carriers      [$] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14};
  int unsigned    window_of     [Rounds];
  int unsigned    quiet_percent = 30;
  int unsigned    numbers       [$];
  jitter_window_t planned       [$];
  int             first_of      [longint];
  int             record_of     [longint];
  int unsigned    tid;
  int unsigned    quiet_rounds;
  int unsigned    kinds         [4];
  int unsigned    record_kinds  [4];

  // Ring at the window start of each record, for the figures
  int unsigned    ring_max;
  int             ring_window   = -1;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  // ---------------------------------------------------------------------------
  // Setup
  // ---------------------------------------------------------------------------
  virtual function void set_defaults();
    int unsigned window;
    foreach (window_of[n]) window_of[n] = urand_range(0, WindowMax);
    if ($value$plusargs("WINDOW=%d", window)) foreach (window_of[n]) window_of[n] = window;
    void'($value$plusargs("QUIET=%d", quiet_percent));

    foreach (carriers[i]) begin
      int unsigned c;
      c                    = carriers[i];
      env.plan.class_of[c] = c < 12 ? 0 : c == 12 ? 1 : c == 13 ? 2 : 5;
      env.channel.set_level(c, Level);
      env.samples.carrier_delay[c] = urand_range(0, 49);
    end
    foreach (env.samples.class_delay[k]) env.samples.class_delay[k] = RoundDelay;
    env.plan.window               = window_of[0];
    env.plan.esn0_db              = '{Level};
    env.plan.span_slots           = SlotsPerSf;
    env.samples.short_superframes = 1'b1;
    env.samples.aligned           = 1'b1;
    first_sf                      = 24'h61A000;
    list_gap                      = 0;
  endfunction

  virtual task configure();
    env.set_window(window_of[0]);
    env.set_modcod(0, 0, modcod_word(0, 12));
    env.write(RegBank0Epoch, 32'h8000_0000);
  endtask

  // ---------------------------------------------------------------------------
  // Plan
  // ---------------------------------------------------------------------------
  static function longint beat_key(int unsigned carrier, logic [7:0] sf8, int unsigned symbol);
    return (longint'(sf8) << 32) | (longint'(carrier) << 20) | longint'(symbol);
  endfunction

  function int unsigned class_of(int unsigned carrier);
    return env.plan.class_of[carrier];
  endfunction

  static function int unsigned region_beats(int unsigned window);
    return 64 + 2 * window;
  endfunction

  static function int unsigned whole_beats(int unsigned window);
    return 961 + 2 * window;
  endfunction

  function int unsigned draw_gap(int unsigned class_id);
    int unsigned pick;
    pick = $urandom % 100;
    if (pick < 35) return urand_range(1, 5);
    if (pick < 45) return urand_range(6, (25 << class_id) - 1);
    return urand_range(25 << class_id, 60 << class_id);
  endfunction

  // Windows of one carrier in one superframe, in slot order
  function void plan_windows(int unsigned carrier, int unsigned round);
    int unsigned slots;
    int unsigned window;
    int unsigned percent;
    int          whole_slot;
    bit          quiet;
    slots      = SlotsPerSf >> class_of(carrier);
    window     = window_of[round];
    quiet      = chance(quiet_percent);
    percent    = urand_range(5, 60);
    whole_slot = class_of(carrier) == 0 && chance(50) ? int'(urand_range(0, slots - 2)) : -1;
    if (quiet) quiet_rounds++;

    for (int unsigned slot = 0; slot < slots; slot++) begin
      jitter_window_t item;
      item.carrier = carrier;
      item.sf      = numbers[round];
      item.slot    = slot;
      item.window  = window;
      item.kind    = PieceStart;
      if (slot == slots - 1) item.kind = class_of(carrier) <= 2 ? PieceRegion : PieceShort;
      else if (int'(slot) == whole_slot) item.kind = PieceWhole;
      else if (class_of(carrier) <= 2 && chance(2)) item.kind = PieceRegion;
      else if (chance(5)) item.kind = PieceShort;

      case (item.kind)
        PieceStart:  item.beats = 1;
        PieceShort:  item.beats = urand_range(2, ShortMax);
        PieceRegion: item.beats = region_beats(window) + urand_range(0, RegionExtra);
        default:     item.beats = whole_beats(window);
      endcase
      if (slot == slots - 1) item.record = 1'b1;
      else if (quiet) item.record = 1'b0;
      else item.record = chance(item.kind inside {PieceStart, PieceShort} ? percent : 75);

      kinds[item.kind]++;
      if (item.record) begin
        record_kinds[item.kind]++;
        record_of[beat_key(carrier, item.sf[7:0], slot)] = planned.size();
      end
      first_of[beat_key(carrier, item.sf[7:0], 1024 * slot + 16 - window)] = planned.size();
      planned.push_back(item);
    end
  endfunction

  // Leaps between the windows and the spacing of every beat after the
  // first. The times of the carrier's beats are kept to hold it to its
  // class rate over any RateSpan cycles.
  function void plan_beats(int unsigned carrier, int unsigned sf);
    longint      times[$];
    int unsigned limit;
    int unsigned period;
    int unsigned next;
    int unsigned tail;
    period = 25 << class_of(carrier);
    limit  = (RateSpan + period - 1) / period;
    next   = 0;
    tail   = 1024 * ((SlotsPerSf >> class_of(carrier)) - 1) + TailOffset;

    foreach (planned[i]) begin
      int unsigned first;
      if (planned[i].carrier != carrier || planned[i].sf != sf) continue;
      first = 1024 * planned[i].slot + 16 - planned[i].window;
      env.samples.add_fault(carrier, sf, next, FaultLeap, first);
      for (int unsigned b = 0; b < planned[i].beats; b++) begin
        int unsigned gap;
        gap = planned[i].kind == PieceWhole && b > 0 ? period : draw_gap(class_of(carrier));
        if (times.size() == 0) times.push_back(0);
        else space(carrier, sf, first + b, gap, limit, times);
      end
      next = first + planned[i].beats;
    end

    // Offset 600 of the last slot ends its window
    env.samples.add_fault(carrier, sf, next, FaultLeap, tail);
    space(carrier, sf, tail, draw_gap(class_of(carrier)), limit, times);
    env.samples.add_fault(carrier, sf, tail + 1, FaultLeap, env.plan.span_symbols(carrier));
  endfunction

  // Gap before one beat, lengthened where the carrier would pass its class
  // rate. The times hold the carrier's last beats, at most limit of them.
  function void space(int unsigned carrier, int unsigned sf, int unsigned symbol,
                      int unsigned gap, int unsigned limit, ref longint times[$]);
    longint at;
    at = times[$] + gap;
    if (times.size() == limit && times[0] + RateSpan > at) at = times[0] + RateSpan;
    env.samples.beat_gap[oc_demod_sample_source::fault_key(carrier, sf, symbol)] =
        int'(at - times[$]);
    times.push_back(at);
    if (times.size() > limit) void'(times.pop_front());
  endfunction

  function oc_demod_list make_list(int unsigned carrier, int unsigned sf);
    oc_demod_list list;
    int unsigned  count;
    list          = new();
    list.carrier  = carrier;
    list.sf       = sf;
    list.epoch    = 0;
    list.class_id = class_of(carrier);
    count         = 0;
    foreach (planned[i]) begin
      oc_demod_burst_truth burst;
      if (planned[i].carrier != carrier || planned[i].sf != sf || !planned[i].record) continue;
      burst        = env.channel.draw_burst(carrier, sf, planned[i].slot, list.class_id,
                                            planned[i].window, Level);
      burst.tid    = tid;
      burst.modcod = 0;
      env.channel.add_burst(burst);
      list.beats.push_back(oc_demod_list::record(tid, planned[i].slot << list.class_id, 0));
      tid = (tid + 1) % 8192;
      count++;
    end
    list.beats.push_front(oc_demod_list::header(sf, 0, list.class_id, count));
    return list;
  endfunction

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  // W of the next superframe is written as soon as the input has moved to
  // it, in the 4,100 cycles before its first beat
  task write_windows();
    for (int unsigned round = 1; round < Rounds; round++) begin
      while (env.samples.current_sf != numbers[round] && env.sys.rst_n) @(posedge env.sys.clk);
      env.set_window(window_of[round]);
    end
  endtask

  task watch_ring();
    forever begin
      logic [TuserW-1:0] user;
      longint            key;
      @(posedge env.sys.clk);
      if (!tb_ring_monitor) return;
      if (!(env.sample_vif.tvalid && env.sample_vif.tready)) continue;
      user = env.sample_vif.tuser;
      key  = beat_key(user[5:0], user[13:6], user[32:14]);
      if (!first_of.exists(key) || !planned[first_of[key]].record) continue;
      if (ring_window < 0 || tb_ring_behind[user[5:0]] > ring_max) begin
        ring_max    = tb_ring_behind[user[5:0]];
        ring_window = first_of[key];
      end
    end
  endtask

  // Every list is in before the first beat
  virtual task body();
    oc_demod_list built[$];
    int unsigned  sent_before;
    for (int unsigned round = 0; round <= Rounds; round++)
      numbers.push_back((first_sf + round) & 24'hFFFFFF);
    for (int unsigned round = 0; round < Rounds; round++)
      foreach (carriers[i]) begin
        plan_windows(carriers[i], round);
        plan_beats(carriers[i], numbers[round]);
        built.push_back(make_list(carriers[i], numbers[round]));
      end
    foreach (carriers[i])
      env.samples.add_fault(carriers[i], numbers[Rounds], 1, FaultLeap,
                            env.plan.span_symbols(carriers[i]));

    configure();
    env.samples.current_sf = numbers[0];
    sent_before            = env.lists.lists;
    foreach (built[i]) env.lists.add(built[i]);
    while (env.lists.lists - sent_before < built.size() && env.sys.rst_n) @(posedge env.sys.clk);
    fork
      write_windows();
      watch_ring();
    join_none
    env.samples.start(numbers);
    while (env.samples.busy() && env.sys.rst_n) @(posedge env.sys.clk);
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function string window_name(jitter_window_t item);
    return $sformatf("carrier %0d sf %06h slot %0d", item.carrier, item.sf, item.slot);
  endfunction

  // Windows of the carrier since its last searched one
  function string history(int index);
    int unsigned windows;
    int unsigned empty;
    windows = 0;
    empty   = 0;
    for (int i = index - 1; i >= 0; i--) begin
      if (planned[i].carrier != planned[index].carrier) continue;
      if (planned[i].record && planned[i].kind inside {PieceRegion, PieceWhole}) break;
      windows++;
      if (!planned[i].record) empty++;
    end
    return $sformatf("%0d windows since the carrier's last searched one, %0d without a record",
                     windows, empty);
  endfunction

  // Outcome of one record against its window
  function void check_window(jitter_window_t item, oc_demod_outcome_t outcome);
    int unsigned header;
    int unsigned status;
    int unsigned llrs;
    status = StatusGap;
    header = StatusOk;
    llrs   = 0;
    case (item.kind)
      PieceWhole: begin
        status = StatusOk;
        llrs   = DataSymbols;
      end
      PieceRegion:
        llrs = oc_demod_pool_test::kept_symbols(outcome.timing, 16 - item.window + item.beats - 1);
      default: header = StatusGap;
    endcase
    if (outcome.header_status != header || outcome.status != status || outcome.written != llrs)
      tb_error(tb_test_name, $sformatf(
               "%s (%0d beats): header %s, trailer %s, %0d LLR beats, want %s, %s and %0d",
               window_name(item), item.beats, status_name(outcome.header_status),
               status_name(outcome.status), outcome.written, status_name(header),
               status_name(status), llrs));
  endfunction

  virtual function void check();
    int unsigned records;
    int unsigned missing;
    int unsigned overrun;
    string       text;

    text = "";
    foreach (window_of[n]) text = {text, $sformatf("%s%0d", n == 0 ? "" : ", ", window_of[n])};
    tb_figure("jitter_mix_windows", $sformatf("W %s, %0d single, %0d short, %0d region, %0d whole",
                                              text, kinds[PieceStart], kinds[PieceShort],
                                              kinds[PieceRegion], kinds[PieceWhole]));
    tb_figure("jitter_mix_records", $sformatf("%0d single, %0d short, %0d region, %0d whole",
                                              record_kinds[PieceStart], record_kinds[PieceShort],
                                              record_kinds[PieceRegion], record_kinds[PieceWhole]));
    tb_figure("jitter_mix_quiet", $sformatf("%0d carrier superframes with no record %s",
                                            quiet_rounds, "before the last slot"));
    tb_figure("jitter_mix_input_peak", $sformatf("%0d beats in 4,096 cycles",
                                                 env.samples.peak_count));
    if (!tb_ring_monitor)
      tb_figure("jitter_mix_ring_at_record", "not measured, no ring monitor in the build");
    else if (ring_window >= 0)
      tb_figure("jitter_mix_ring_at_record",
                $sformatf("at most %0d beats, at the start of %s", ring_max,
                          window_name(planned[ring_window])));

    // Statuses and LLR beats
    records = 0;
    missing = 0;
    overrun = 0;
    foreach (planned[i]) begin
      oc_demod_outcome_t outcome;
      if (!planned[i].record) continue;
      records++;
      if (!env.measure.find_outcome(planned[i].carrier, planned[i].sf,
                                    planned[i].slot << class_of(planned[i].carrier), outcome))
      begin
        missing++;
        if (missing <= 5)
          tb_error(tb_test_name, $sformatf("%s: no group", window_name(planned[i])));
        continue;
      end
      if (outcome.status == StatusOverrun || outcome.header_status == StatusOverrun) begin
        overrun++;
        if (overrun <= 5)
          tb_error(tb_test_name, $sformatf("%s (%0d beats): OVERRUN, %s", window_name(planned[i]),
                                           planned[i].beats, history(i)));
        continue;
      end
      check_window(planned[i], outcome);
    end
    if (overrun > 1)
      tb_error(tb_test_name, $sformatf("%0d groups with OVERRUN in all", overrun));

    // Slot order per carrier
    foreach (carriers[i]) begin
      int unsigned carrier;
      int unsigned wrong;
      int          want[$];
      int          seen[$];
      carrier = carriers[i];
      foreach (planned[w])
        if (planned[w].carrier == carrier && planned[w].record) want.push_back(w);
      foreach (env.measure.outcomes[o])
        if (env.measure.outcomes[o].carrier == carrier) begin
          longint key;
          key = beat_key(carrier, env.measure.outcomes[o].sf[7:0],
                         env.measure.outcomes[o].start >> class_of(carrier));
          seen.push_back(record_of.exists(key) ? record_of[key] : -1);
        end
      wrong = 0;
      foreach (want[n]) if (n >= seen.size() || seen[n] != want[n]) wrong++;
      if (wrong != 0 || seen.size() != want.size())
        tb_error(tb_test_name, $sformatf(
                 "carrier %0d: %0d groups for %0d records, %0d out of place in slot order",
                 carrier, seen.size(), want.size(), wrong));
    end

    if (env.measure.groups != records || env.scoreboard.groups_matched != records ||
        env.scoreboard.groups_relaxed != 0)
      tb_error(tb_test_name, $sformatf("%0d groups, %0d compared (%0d relaxed), want %0d",
                                       env.measure.groups, env.scoreboard.groups_matched,
                                       env.scoreboard.groups_relaxed, records));
  endfunction

endclass
