// =============================================================================
// oc_demod_tests_storm.svh : window-start storms behind busy carriers
// =============================================================================

// One planned window of a storm, with the cycles of its first beat and of
// the beat that ended it
typedef struct {
  int unsigned carrier;
  int unsigned sf;
  int unsigned slot;
  int unsigned beats;
  bit          record;
  logic [63:0] record_beat;
  longint      start_cycle;
  longint      end_cycle;
} storm_window_t;

// Record held back until some beats after its window start
typedef struct {
  int unsigned window;
  int unsigned carrier;
  logic [63:0] record_beat;
  longint      taken_cycle;
} storm_late_t;

// -----------------------------------------------------------------------------
// Window-start storm
// -----------------------------------------------------------------------------
// Every carrier sends one searched burst in slot 0 and then only the first
// beats of each of the next 10 to 30 slots, so that each window is cut by the
// next slot's start and many starts of a carrier come while its earlier
// windows are still queued, searched or tracked. A storm window holds the
// beats at offsets 16 - W and 16 - W + 1. +REGION percent of the storm
// windows hold their whole UW region and up to 24 beats more, +SINGLE
// percent of the others one beat and +LONG percent 3 to 12 beats. Most
// storm slots have a record. The class-0 carriers share their window
// lengths unless a carrier draws its own, so that their regions queue
// together and the short windows after them wait.
// A searched burst in the slot after the storm ends each carrier's plan, and
// a few beats of the next superframe close the bank. W is drawn per run
// unless +WINDOW sets it.
//
// The variants add to that:
//   storm_region three storm windows in five hold their UW region
//   storm_late   in each of three superframes the last carrier's list waits
//                at one storm record until 1 to 7 or 9 to 14 beats after
//                that window's start
//   storm_stall  m_burst is ready a fifth of the time, so that bursts are
//                dropped for want of reservation while windows wait
//   storm_sweep  the storm ends on a region window of every carrier at
//                once, with records left for slots never reached. m_burst
//                is held from the start of the storm slot before the last
//                until the input has moved two superframes on, so that the
//                n + 2 close finds searched windows still waiting in their
//                carriers' lists, and at least one must end with GAP.
//   storm_reset  a reset in the storm, then clean traffic
class oc_demod_test_storm extends oc_demod_test;

  localparam real         Level       = 20.0;
  localparam int unsigned TailFirst   = 500;
  localparam int unsigned TailBeats   = 12;
  localparam int unsigned CloseBeats  = 16;
  localparam int unsigned RegionExtra = 24;
  localparam int unsigned LatencyMax  = 4096;

  string         variant;
  int unsigned   window;
  int unsigned   storm_slots;
  int unsigned   storms          = 1;
  int unsigned   record_percent  = 80;
  int unsigned   single_percent  = 0;
  int unsigned   long_percent    = 20;
  int unsigned   own_percent     = 25;
  int unsigned   region_percent  = 20;
  bit            mix;
  bit            late;
  bit            sweep;
  bit            stall;
  bit            reset_storm;
  int unsigned   tid;

  int unsigned   carriers        [$];
  storm_window_t planned         [$];
  storm_late_t   late_records    [$];
  int            first_of        [longint];
  int            last_of         [longint];
  int            waiting         [Carriers];
  bit            hold_done;

  function new(oc_demod_env env, string variant);
    super.new(env);
    this.variant = variant;
  endfunction

  // ---------------------------------------------------------------------------
  // Setup
  // ---------------------------------------------------------------------------
  virtual function void set_defaults();
    late        = variant == "storm_late";
    stall       = variant == "storm_stall";
    sweep       = variant == "storm_sweep";
    reset_storm = variant == "storm_reset";
    if (variant == "storm_region") region_percent = 60;
    window      = urand_range(0, WindowMax);
    storm_slots = urand_range(10, 30);
    if (late) storms = 3;
    if (sweep) own_percent = 0;
    void'($value$plusargs("WINDOW=%d", window));
    void'($value$plusargs("SLOTS=%d", storm_slots));
    void'($value$plusargs("REGION=%d", region_percent));
    void'($value$plusargs("LONG=%d", long_percent));
    void'($value$plusargs("MIX=%d", mix));
    void'($value$plusargs("SINGLE=%d", single_percent));
    void'($value$plusargs("RECORDS=%d", record_percent));
    void'($value$plusargs("STORMS=%d", storms));

    if (mix) carriers = '{0, 1, 2, 3, 4, 5, 6, 7, 16, 17, 24, 25, 32, 33};
    else carriers = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11};
    foreach (carriers[i]) begin
      int unsigned c;
      c                    = carriers[i];
      env.plan.class_of[c] = c < 16 ? 0 : c < 24 ? 1 : c < 32 ? 2 : 3;
      env.channel.set_level(c, Level);
    end
    env.plan.window               = window;
    env.plan.esn0_db              = '{Level};
    env.plan.span_slots           = (storm_slots + 4) << env.plan.max_class();
    env.samples.short_superframes = 1'b1;
    env.samples.aligned           = 1'b1;
    first_sf                      = 24'h0D7000;

    if (stall) begin
      burst_ready = 20;
      stall_ppm   = 200;
      stall_max   = 3000;
    end
    if (stall || sweep) begin
      env.scoreboard.allow_burst_drop  = 1'b1;
      env.scoreboard.allow_llr_drop    = 1'b1;
      env.scoreboard.allow_report_drop = 1'b1;
    end
    if (sweep) env.scoreboard.allow_late_gap = 1'b1;
    foreach (waiting[c]) waiting[c] = -1;
    tb_max_cycles = 8_000_000;
  endfunction

  // ---------------------------------------------------------------------------
  // Plan
  // ---------------------------------------------------------------------------
  static function longint beat_key(int unsigned carrier, logic [7:0] sf8, int unsigned symbol);
    return (longint'(sf8) << 32) | (longint'(carrier) << 20) | longint'(symbol);
  endfunction

  function int unsigned region_beats();
    return 64 + 2 * window;
  endfunction

  function int unsigned whole_beats();
    return 961 + 2 * window;
  endfunction

  // Length of one storm window: its UW region and more, or a cut before the
  // region of two beats, one beat or up to twelve
  function int unsigned storm_beats();
    if (chance(region_percent)) return region_beats() + urand_range(0, RegionExtra);
    if (chance(single_percent)) return 1;
    if (chance(long_percent)) return urand_range(3, 12);
    return 2;
  endfunction

  function void add_window(int unsigned carrier, int unsigned sf, int unsigned slot,
                           int unsigned beats, bit record);
    storm_window_t item;
    item.carrier     = carrier;
    item.sf          = sf & 24'hFFFFFF;
    item.slot        = slot;
    item.beats       = beats;
    item.record      = record;
    item.record_beat = '0;
    item.start_cycle = -1;
    item.end_cycle   = -1;
    if (record) begin
      oc_demod_burst_truth burst;
      burst        = env.channel.draw_burst(carrier, item.sf, slot, env.plan.class_of[carrier],
                                            window, Level);
      burst.tid    = tid;
      burst.modcod = 0;
      env.channel.add_burst(burst);
      item.record_beat = oc_demod_list::record(tid, burst.start, 0);
      tid              = (tid + 1) % 8192;
    end
    if (beats > 0) begin
      logic [7:0]  sf8;
      int unsigned first;
      sf8   = item.sf[7:0];
      first = 1024 * slot + 16 - window;
      first_of[beat_key(carrier, sf8, first)]             = planned.size();
      last_of[beat_key(carrier, sf8, first + beats - 1)]  = planned.size();
    end
    planned.push_back(item);
  endfunction

  // Windows of every carrier in one superframe. The class-0 carriers share
  // the storm's lengths except where one draws its own.
  function void plan_superframe(int unsigned sf);
    int unsigned shared[$];
    for (int unsigned slot = 1; slot <= storm_slots; slot++) shared.push_back(storm_beats());
    if (sweep) shared[$] = region_beats() + urand_range(0, RegionExtra);
    foreach (carriers[i]) begin
      int unsigned c;
      c = carriers[i];
      add_window(c, sf, 0, whole_beats(), 1'b1);
      for (int unsigned slot = 1; slot <= storm_slots; slot++) begin
        int unsigned beats;
        beats = shared[slot-1];
        if (env.plan.class_of[c] != 0 || chance(own_percent)) beats = storm_beats();
        if (sweep && slot == storm_slots) beats = shared[$];
        add_window(c, sf, slot, beats, chance(record_percent));
      end
      if (sweep) begin
        add_window(c, sf, storm_slots + 1, 0, 1'b1);
        add_window(c, sf, storm_slots + 2, 0, 1'b1);
      end else
        add_window(c, sf, storm_slots + 1, whole_beats(), 1'b1);
      plan_leaps(c, sf);
    end
  endfunction

  // Leaps from each window's last beat to the next window's first. A
  // searched burst at the end keeps the rest of its slot, and a storm that
  // ends on a region window sends a few beats outside any window, so that
  // the input moves on more than 200 cycles after the last window start.
  // storm_sweep sends no such beats: its last windows already last over
  // 1,600 cycles, and the next superframe's beat ends them, so that the
  // n + 2 close comes while their regions still wait.
  function void plan_leaps(int unsigned carrier, int unsigned sf);
    int unsigned next;
    int unsigned last_slot;
    int unsigned last_beats;
    int unsigned end_symbol;
    next       = 0;
    end_symbol = env.plan.span_symbols(carrier);
    foreach (planned[i]) begin
      int unsigned first;
      if (planned[i].carrier != carrier || planned[i].sf != (sf & 24'hFFFFFF) ||
          planned[i].beats == 0)
        continue;
      first = 1024 * planned[i].slot + 16 - window;
      if (first > next) env.samples.add_fault(carrier, sf, next, FaultLeap, first);
      next       = first + planned[i].beats;
      last_slot  = planned[i].slot;
      last_beats = planned[i].beats;
    end
    if (last_beats == whole_beats()) begin
      env.samples.add_fault(carrier, sf, 1024 * (last_slot + 1), FaultLeap, end_symbol);
    end else if (sweep) begin
      env.samples.add_fault(carrier, sf, next, FaultLeap, end_symbol);
    end else begin
      env.samples.add_fault(carrier, sf, next, FaultLeap, 1024 * last_slot + TailFirst);
      env.samples.add_fault(carrier, sf, 1024 * last_slot + TailFirst + TailBeats, FaultLeap,
                            end_symbol);
    end
  endfunction

  // A few beats of a superframe without lists, which close the bank before
  function void plan_close(int unsigned sf, int unsigned beats);
    foreach (carriers[i])
      env.samples.add_fault(carriers[i], sf, beats, FaultLeap,
                            env.plan.span_symbols(carriers[i]));
  endfunction

  function oc_demod_list make_list(int unsigned carrier, int unsigned sf);
    oc_demod_list list;
    int unsigned  count;
    list          = new();
    list.carrier  = carrier;
    list.sf       = sf & 24'hFFFFFF;
    list.epoch    = env.plan.epoch;
    list.class_id = env.plan.class_of[carrier];
    count         = 0;
    foreach (planned[i])
      if (planned[i].carrier == carrier && planned[i].sf == list.sf && planned[i].record) begin
        list.beats.push_back(planned[i].record_beat);
        count++;
      end
    list.beats.push_front(oc_demod_list::header(list.sf, list.epoch, list.class_id, count));
    return list;
  endfunction

  // The list waits at one storm record until the carrier has sent 1 to 14
  // beats after that window's start
  function void hold_list(oc_demod_list list);
    int unsigned symbols[$];
    int          chosen[$];
    int          pick;
    int          position;
    int unsigned beats_after;
    storm_late_t item;
    foreach (planned[i])
      if (planned[i].carrier == list.carrier && planned[i].sf == list.sf &&
          planned[i].record && planned[i].slot >= 1 && planned[i].slot <= storm_slots)
        chosen.push_back(i);
    if (chosen.size() == 0) return;
    pick = chosen[$urandom % chosen.size()];
    foreach (chosen[i])
      if (planned[chosen[i]-1].beats >= region_beats() && chance(50)) pick = chosen[i];
    foreach (planned[i])
      if (planned[i].carrier == list.carrier && planned[i].sf == list.sf)
        for (int unsigned b = 0; b < planned[i].beats; b++) begin
          if (i == pick && b == 0) position = symbols.size();
          symbols.push_back(1024 * planned[i].slot + 16 - window + b);
        end
    beats_after = chance(50) ? urand_range(1, 7) : urand_range(9, 14);
    foreach (list.beats[b]) if (list.beats[b] == planned[pick].record_beat) list.release_beat = b;
    list.release_symbol = symbols[position+beats_after < symbols.size() ?
                                  position + beats_after : symbols.size() - 1];
    item.window      = pick;
    item.carrier     = list.carrier;
    item.record_beat = planned[pick].record_beat;
    item.taken_cycle = -1;
    late_records.push_back(item);
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  // The window of a skip ends at the beat after its last one, because only
  // that beat shows the skip
  function void note_beat(longint cycle, logic [TuserW-1:0] user);
    int unsigned carrier;
    longint      key;
    carrier = user[5:0];
    key     = beat_key(carrier, user[13:6], user[32:14]);
    if (waiting[carrier] >= 0) begin
      planned[waiting[carrier]].end_cycle = cycle;
      waiting[carrier] = -1;
    end
    if (first_of.exists(key) && planned[first_of[key]].start_cycle < 0)
      planned[first_of[key]].start_cycle = cycle;
    if (last_of.exists(key)) begin
      if (planned[last_of[key]].beats == whole_beats()) planned[last_of[key]].end_cycle = cycle;
      else waiting[carrier] = last_of[key];
    end
  endfunction

  function void note_list(longint cycle, logic [63:0] data, int unsigned carrier);
    foreach (late_records[i])
      if (late_records[i].carrier == carrier && late_records[i].record_beat == data &&
          late_records[i].taken_cycle < 0)
        late_records[i].taken_cycle = cycle;
  endfunction

  task watch();
    forever begin
      @(posedge env.sys.clk);
      if (!env.sys.rst_n) begin
        foreach (waiting[c]) waiting[c] = -1;
        continue;
      end
      if (env.sample_vif.tvalid && env.sample_vif.tready)
        note_beat(longint'(env.sys.cycle), env.sample_vif.tuser);
      if (env.list_vif.tvalid && env.list_vif.tready)
        note_list(longint'(env.sys.cycle), env.list_vif.tdata, env.list_vif.tdest);
    end
  endtask

  // m_burst is held from the first carrier's window start in the storm slot
  // before the last until the input has moved two superframes on
  task hold_output(int unsigned sf);
    int unsigned carrier;
    carrier = carriers[0];
    env.marked_user = {SymbolW'(1024 * (storm_slots - 1) + 16 - window), SfTagW'(sf),
                       CarrierW'(carrier)};
    while (env.marked_sample < 0) @(posedge env.sys.clk);
    env.burst_sink.ready.held = 1'b1;
    while (env.samples.current_sf != ((sf + 2) & 24'hFFFFFF)) @(posedge env.sys.clk);
    repeat (200) @(posedge env.sys.clk);
    env.burst_sink.ready.held = 1'b0;
    hold_done                 = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  task run_storm();
    int unsigned  numbers[$];
    oc_demod_list built  [$];
    for (int unsigned n = 0; n < storms; n++) begin
      int unsigned sf;
      sf = (first_sf + n) & 24'hFFFFFF;
      numbers.push_back(sf);
      plan_superframe(sf);
      foreach (carriers[i]) begin
        oc_demod_list list;
        list = make_list(carriers[i], sf);
        if (late && i == carriers.size() - 1) hold_list(list);
        built.push_back(list);
      end
    end
    numbers.push_back((first_sf + storms) & 24'hFFFFFF);
    plan_close(numbers[$], sweep ? 1 : CloseBeats);
    if (sweep) begin
      numbers.push_back((first_sf + storms + 1) & 24'hFFFFFF);
      plan_close(numbers[$], 2);
      fork
        hold_output(first_sf + storms - 1);
      join_none
    end
    run_lists(numbers, built);
  endtask

  // The samples start once the first superframe's lists are in, or a held
  // list is in up to the record that it holds
  task run_lists(int unsigned numbers[$], oc_demod_list built[$]);
    int unsigned first_lists;
    int unsigned sent_before;
    first_lists = 0;
    foreach (built[i]) if (built[i].sf == numbers[0] && built[i].release_symbol < 0) first_lists++;
    if (!env.samples.busy()) env.samples.current_sf = numbers[0];
    sent_before = env.lists.lists;
    foreach (built[i]) env.lists.add(built[i]);
    while (env.lists.lists - sent_before < first_lists && env.sys.rst_n) @(posedge env.sys.clk);
    if (late)
      while (!(env.lists.current != null && env.lists.current.release_symbol >= 0 &&
               env.lists.index >= env.lists.current.release_beat) && env.sys.rst_n)
        @(posedge env.sys.clk);
    env.samples.start(numbers);
    while (env.samples.busy() && env.sys.rst_n) @(posedge env.sys.clk);
  endtask

  virtual task body();
    configure();
    fork
      watch();
    join_none
    if (!reset_storm) begin
      run_storm();
      return;
    end

    // Reset a little after the start of a storm slot of the first carrier
    fork
      begin
        fork
          run_storm();
          begin
            int unsigned slot;
            int          index;
            slot  = urand_range(1, storm_slots);
            index = -1;
            while (index < 0) begin
              @(posedge env.sys.clk);
              foreach (planned[i])
                if (planned[i].carrier == carriers[0] && planned[i].slot == slot) index = i;
            end
            while (planned[index].start_cycle < 0) @(posedge env.sys.clk);
            repeat (urand_range(0, 100)) @(posedge env.sys.clk);
          end
        join_any
        disable fork;
      end
    join
    tb_note(0, "storm", $sformatf("reset at cycle %0d", tb_cycle));
    env.reset(urand_range(1, 40));
    env.plan.span_slots = 2;
    env.plan.fill       = 100;
    configure();
    env.run_superframes(first_sf + 40, 2);
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // Every group of a window must leave within 4,096 cycles of the beat that
  // ended the window, while m_burst is always ready
  virtual function void check();
    int unsigned windows;
    int unsigned records;
    int unsigned found;
    int unsigned swept;
    longint      latency_max;
    int unsigned latency_count;
    bit          always_ready;
    windows       = 0;
    records       = 0;
    found         = 0;
    swept         = 0;
    latency_max   = 0;
    latency_count = 0;
    always_ready  = burst_ready >= 100 && stall_ppm == 0 &&
                    env.burst_sink.ready.held_cycles == 0;

    foreach (planned[i]) begin
      oc_demod_outcome_t outcome;
      if (planned[i].beats > 0) windows++;
      if (!planned[i].record) continue;
      records++;
      if (!env.measure.find_outcome(planned[i].carrier, planned[i].sf,
                                    planned[i].slot << env.plan.class_of[planned[i].carrier],
                                    outcome))
        continue;
      found++;
      if (sweep && planned[i].beats >= region_beats() && outcome.status == StatusGap) swept++;
      if (outcome.status == StatusLate || planned[i].end_cycle < 0) continue;
      if (outcome.cycle - planned[i].end_cycle > latency_max) begin
        latency_max = outcome.cycle - planned[i].end_cycle;
      end
      latency_count++;
    end

    tb_figure({tb_test_name, "_plan"},
              $sformatf("W %0d, %0d storm slots, %0d carriers, %0d windows, %0d records, %0d groups found",
                        window, storm_slots, carriers.size(), windows, records, found));
    tb_figure({tb_test_name, "_window_trailer_latency_max"},
              $sformatf("%0d cycles over %0d windows", latency_max, latency_count));
    if (always_ready && latency_max > LatencyMax)
      tb_error("storm", $sformatf("a trailer left %0d cycles after the end of its window",
                                  latency_max));

    foreach (late_records[i]) begin
      longint delay;
      delay = late_records[i].taken_cycle - planned[late_records[i].window].start_cycle;
      tb_figure($sformatf("%s_late_record_%0d", tb_test_name, i),
                $sformatf("carrier %0d slot %0d record taken %0d cycles after its window start",
                          late_records[i].carrier, planned[late_records[i].window].slot, delay));
    end

    if (stall) begin
      tb_figure({tb_test_name, "_bursts_dropped"}, $sformatf("%0d", env.scoreboard.bursts_dropped));
      if (env.scoreboard.bursts_dropped == 0)
        tb_error("storm", "no burst was dropped for want of reservation");
    end
    if (sweep) begin
      tb_figure({tb_test_name, "_region_windows_swept"}, $sformatf("%0d", swept));
      if (!hold_done) tb_error("storm", "m_burst was never held across the superframe change");
      if (swept == 0)
        tb_error("storm", "the n + 2 close ended no searched window with GAP");
    end
    if (env.scoreboard.groups_matched == 0) tb_error("storm", "no group was compared");
  endfunction

endclass
