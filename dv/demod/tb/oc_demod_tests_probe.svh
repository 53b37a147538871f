// =============================================================================
// oc_demod_tests_probe.svh : bank close and unwritten slot lookups
// =============================================================================

typedef struct {
  int unsigned carrier;
  int unsigned sf;
  int unsigned start;
  int unsigned tid;
  int unsigned modcod;
} oc_demod_probe_record_t;

typedef struct {
  longint      cycle;
  int unsigned carrier;
  int unsigned sf;
  int unsigned start;
  int unsigned tid;
  int unsigned modcod;
  int unsigned status;
} oc_demod_probe_header_t;

// -----------------------------------------------------------------------------
// Common steps
// -----------------------------------------------------------------------------
class oc_demod_probe_test extends oc_demod_test;

  localparam real Level = 15.0;

  oc_demod_probe_record_t records [$];
  oc_demod_probe_header_t headers [$];
  int unsigned            tid;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  // Header beats as they leave, with the terminal and MODCOD of each
  task watch_headers();
    forever begin
      @(posedge env.sys.clk);
      if (env.sys.rst_n && env.burst_vif.tvalid && env.burst_vif.tready &&
          env.burst_vif.tdata[63:62] == 2'd0) begin
        oc_demod_probe_header_t header;
        header.cycle   = longint'(env.sys.cycle);
        header.carrier = env.burst_vif.tdest;
        header.status  = env.burst_vif.tdata[61:59];
        header.tid     = env.burst_vif.tdata[58:46];
        header.sf      = env.burst_vif.tdata[45:22];
        header.start   = env.burst_vif.tdata[21:13];
        header.modcod  = env.burst_vif.tdata[12:9];
        headers.push_back(header);
      end
    end
  endtask

  function oc_demod_list new_list(int unsigned carrier, int unsigned sf, int unsigned class_id);
    oc_demod_list list;
    list          = new();
    list.carrier  = carrier;
    list.sf       = sf & 24'hFFFFFF;
    list.epoch    = env.plan.epoch;
    list.class_id = class_id;
    return list;
  endfunction

  // Record of a slot, with a burst in the channel when signal is set
  function void add_record(oc_demod_list list, int unsigned slot, int unsigned modcod,
                           bit signal);
    oc_demod_probe_record_t record;
    if (signal) begin
      oc_demod_burst_truth burst;
      burst        = env.channel.draw_burst(list.carrier, list.sf, slot, list.class_id,
                                            env.plan.window, Level);
      burst.tid    = tid;
      burst.modcod = modcod;
      env.channel.add_burst(burst);
    end
    record.carrier = list.carrier;
    record.sf      = list.sf;
    record.start   = slot << list.class_id;
    record.tid     = tid;
    record.modcod  = modcod;
    records.push_back(record);
    list.beats.push_back(oc_demod_list::record(tid, slot << list.class_id, modcod));
    tid = (tid + 1) % 8192;
  endfunction

  function void seal(oc_demod_list list);
    list.beats.push_front(oc_demod_list::header(list.sf, list.epoch, list.class_id,
                                                list.beats.size()));
  endfunction

  function int unsigned groups_of(int unsigned carrier, int unsigned sf, int unsigned start);
    int unsigned count;
    count = 0;
    foreach (env.measure.outcomes[i])
      if (env.measure.outcomes[i].carrier == carrier && env.measure.outcomes[i].sf == sf &&
          env.measure.outcomes[i].start == start)
        count++;
    return count;
  endfunction

  function bit is_record(int unsigned carrier, int unsigned sf, int unsigned start);
    foreach (records[i])
      if (records[i].carrier == carrier && records[i].sf == sf && records[i].start == start)
        return 1'b1;
    return 1'b0;
  endfunction

  // Exactly one group for every record of the superframes closed, and none
  // for a slot without a record
  function void check_records(string source, int unsigned closed[$]);
    int unsigned checked;
    checked = 0;
    foreach (records[i]) begin
      int unsigned count;
      if (!(records[i].sf inside {closed})) continue;
      checked++;
      count = groups_of(records[i].carrier, records[i].sf, records[i].start);
      if (count != 1)
        tb_error(source, $sformatf("carrier %0d sf %06h start %0d: %0d groups, want 1",
                                   records[i].carrier, records[i].sf, records[i].start, count));
    end
    foreach (env.measure.outcomes[i])
      if (!is_record(env.measure.outcomes[i].carrier, env.measure.outcomes[i].sf,
                     env.measure.outcomes[i].start))
        tb_error(source, $sformatf("carrier %0d sf %06h start %0d: group %s without a record",
                                   env.measure.outcomes[i].carrier, env.measure.outcomes[i].sf,
                                   env.measure.outcomes[i].start,
                                   status_name(env.measure.outcomes[i].status)));
    tb_figure({source, "_records"}, $sformatf("%0d records checked, %0d groups", checked,
                                              env.measure.groups));
    if (checked == 0) tb_error(source, "no record checked");
  endfunction

endclass

// -----------------------------------------------------------------------------
// Bank close against queued lookups
// -----------------------------------------------------------------------------
// Fifty-nine carriers of all classes send the window start of a slot of
// superframe n one a cycle, so that the lookup queue holds about thirty
// requests, and carrier 63 then sends its first beat of n + 1, which closes
// the bank of n. The gap between the last start and that beat grows from
// superframe to superframe. Every carrier also has a record in the next
// slot, which leaves at the close. Carriers above class 0 end their windows
// early with a skip, so that every superframe takes about as long as a class-0
// window. Lists of eighteen superframes are taken before the first beat, so
// that the list of n + 18 waits for the bank that the close frees.
class oc_demod_test_close_queue extends oc_demod_probe_test;

  localparam int unsigned Mover      = 63;
  localparam int unsigned MoverClass = 5;
  localparam int unsigned Settle     = 5000;
  localparam int unsigned Delay      = 6500;
  localparam int unsigned Banks      = 18;

  int unsigned counts       [6] = '{3, 6, 8, 12, 14, 16};
  int unsigned window_beats [6] = '{0, 400, 200, 100, 50, 25};
  int unsigned gaps         [$] = '{0, 1, 2, 3, 5, 8, 13, 21, 34, 55, 89, 144};
  int unsigned members      [$];
  int unsigned burst_order  [$];

  // Start slot of each carrier in each superframe, by superframe * 64 + carrier
  int unsigned start_slot   [$];
  int unsigned numbers      [$];

  // Cycles of the last start of each run and of the beat that closes it
  longint      last_start   [$];
  longint      mover_beat   [$];

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    int unsigned order[$];
    int unsigned index;
    for (int c = 0; c < Mover; c++) order.push_back(c);
    order.shuffle();
    env.plan.clear();
    index = 0;
    for (int k = 0; k < 6; k++)
      for (int n = 0; n < int'(counts[k]); n++) begin
        env.plan.class_of[order[index]] = k;
        members.push_back(order[index]);
        index++;
      end
    members.sort();
    burst_order = members;
    burst_order.shuffle();
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, Level);
    env.plan.span_slots           = SlotsPerSf;
    env.samples.short_superframes = 1'b1;
    foreach (env.samples.class_delay[k]) env.samples.class_delay[k] = Delay;
    first_sf      = 24'h0001F8;
    lead          = Banks;
    tb_max_cycles = 3_000_000;
  endfunction

  function int unsigned start_symbol(int unsigned slot);
    return slot * 1024 + BurstStart - env.plan.window;
  endfunction

  // Beats of one carrier in one run: its window start goes on the train, the
  // source sends from the beat after it and ends the window with a skip
  function void plan_beats(int unsigned carrier, int unsigned sf, int unsigned slot);
    int unsigned k;
    int unsigned first;
    int unsigned last;
    int unsigned stop;
    k     = env.plan.class_of[carrier];
    first = start_symbol(slot);
    stop  = env.plan.span_symbols(carrier);
    env.samples.add_fault(carrier, sf, 0, FaultLeap, first + 1);
    if (k == 0) begin
      last = first + 960 + 2 * env.plan.window;
      env.samples.add_fault(carrier, sf, last + 1, FaultLeap, stop);
    end else begin
      last = first + window_beats[k];
      env.samples.add_fault(carrier, sf, last, FaultLeap, last + 3);
      env.samples.add_fault(carrier, sf, last + 4, FaultLeap, stop);
    end
  endfunction

  function void build(ref oc_demod_list built[$]);
    int unsigned runs;
    runs = gaps.size();
    for (int unsigned n = 0; n < runs + Banks; n++) begin
      int unsigned sf;
      sf = (first_sf + n) & 24'hFFFFFF;
      numbers.push_back(sf);
      for (int c = 0; c < Carriers; c++) start_slot.push_back(0);
      foreach (members[i]) begin
        oc_demod_list list;
        int unsigned  carrier;
        int unsigned  k;
        int unsigned  slot;
        carrier = members[i];
        k       = env.plan.class_of[carrier];
        slot    = urand_range(0, 3);
        start_slot[n*Carriers+carrier] = slot;
        list = new_list(carrier, sf, k);
        add_record(list, slot, $urandom % 3, n < runs);
        add_record(list, slot + 1, $urandom % 3, n < runs);
        seal(list);
        built.push_back(list);
        if (n < runs) plan_beats(carrier, sf, slot);
      end
      if (n > 0) begin
        oc_demod_list list;
        list = new_list(Mover, sf, MoverClass);
        seal(list);
        built.push_back(list);
      end
    end
  endfunction

  // Start beats of each run one a cycle, then the first beat of the next
  // superframe after the run's gap
  task drive_runs();
    for (int unsigned n = 0; n < gaps.size(); n++) begin
      int unsigned sf;
      sf = numbers[n];
      while (!env.samples.started || env.samples.current_sf != sf) @(posedge env.sys.clk);
      repeat (Settle) @(posedge env.sys.clk);
      foreach (burst_order[i]) begin
        int unsigned carrier;
        int unsigned symbol;
        carrier = burst_order[i];
        symbol  = start_symbol(start_slot[n*Carriers+carrier]);
        env.samples.train_data.push_back(env.channel.beat(carrier, sf, symbol));
        env.samples.train_user.push_back({SymbolW'(symbol), SfTagW'(sf), CarrierW'(carrier)});
      end
      if (gaps[n] > 0) begin
        while (env.samples.train_data.size() > 0) @(posedge env.sys.clk);
        repeat (gaps[n]) @(posedge env.sys.clk);
      end
      env.samples.train_data.push_back(env.channel.beat(Mover, numbers[n+1], 0));
      env.samples.train_user.push_back({SymbolW'(0), SfTagW'(numbers[n+1]), CarrierW'(Mover)});
    end
  endtask

  task watch_starts();
    forever begin
      @(posedge env.sys.clk);
      if (env.sample_vif.tvalid && env.sample_vif.tready) begin
        int unsigned carrier;
        int unsigned sf;
        int unsigned symbol;
        carrier = env.sample_vif.tuser[5:0];
        sf      = env.sample_vif.tuser[13:6];
        symbol  = env.sample_vif.tuser[32:14];
        for (int n = 0; n < gaps.size(); n++) begin
          if (carrier == Mover && sf == 8'(numbers[n+1]) && symbol == 0)
            mover_beat[n] = longint'(env.sys.cycle);
          if (carrier != Mover && sf == 8'(numbers[n]) &&
              symbol == start_symbol(start_slot[n*Carriers+carrier]))
            last_start[n] = longint'(env.sys.cycle);
        end
      end
    end
  endtask

  virtual task body();
    oc_demod_list built[$];
    int unsigned  runs[$];
    int unsigned  early;
    configure();
    build(built);
    for (int n = 0; n < gaps.size(); n++) begin
      last_start.push_back(-1);
      mover_beat.push_back(-1);
      runs.push_back(numbers[n]);
    end

    // Every bank is taken before the first beat
    early = 0;
    foreach (built[i]) if (sf_ahead(built[i].sf[7:0], first_sf[7:0]) < int'(Banks)) early++;
    env.samples.current_sf = first_sf;
    foreach (built[i]) env.lists.add(built[i]);
    while (env.lists.lists < early && env.sys.rst_n) @(posedge env.sys.clk);

    fork
      watch_starts();
      drive_runs();
    join_none
    env.samples.start(runs);
    while (env.samples.busy() && env.sys.rst_n) @(posedge env.sys.clk);

    // The last windows took the input back to the last run's superframe, which
    // holds the list of the superframe 18 ahead of it
    env.samples.queue_train(Mover, numbers[runs.size()], 1, 1);
    env.samples.send_train();
  endtask

  // Start slots of classes 0 to 3 that left at the close. The others were
  // searched, because their windows end after the UW region.
  function int unsigned swept(int unsigned n, output int unsigned slots);
    int unsigned count;
    count = 0;
    slots = 0;
    foreach (members[i]) begin
      oc_demod_outcome_t outcome;
      int unsigned       carrier;
      int unsigned       k;
      carrier = members[i];
      k       = env.plan.class_of[carrier];
      if (k > 3) continue;
      slots++;
      if (env.measure.find_outcome(carrier, numbers[n], start_slot[n*Carriers+carrier] << k,
                                   outcome) &&
          outcome.header_status == StatusGap && outcome.written == 0)
        count++;
    end
    return count;
  endfunction

  virtual function void check();
    int unsigned closed[$];
    for (int n = 0; n < gaps.size(); n++) begin
      int unsigned slots;
      int unsigned count;
      closed.push_back(numbers[n]);
      count = swept(n, slots);
      tb_figure($sformatf("close_queue_run_%0d", n),
                $sformatf("sf %06h closed %0d cycles after the last of %0d starts, %0d of %0d start slots of classes 0 to 3 left at the close",
                          numbers[n], mover_beat[n] - last_start[n], members.size(), count, slots));
      if (last_start[n] < 0 || mover_beat[n] < 0 || mover_beat[n] <= last_start[n])
        tb_error("close_queue", $sformatf("sf %06h: last start at %0d, closing beat at %0d",
                                          numbers[n], last_start[n], mover_beat[n]));
    end
    tb_figure("close_queue_model_races", $sformatf("%0d records found within %0d cycles of their bank close",
                                                   env.model.close_races,
                                                   oc_demod_ref_model::LookupCycles));
    check_records("close_queue", closed);
  endfunction

endclass

// -----------------------------------------------------------------------------
// Lookup of a slot that its list has not reached
// -----------------------------------------------------------------------------
// Carriers 5, 20 and 40 have the same classes and list order in every
// superframe, so their slots sit at the same addresses in every bank.
// Eighteen superframes with records in slots 0 to 7 of carrier 40 take every
// bank of the pool once, and the probe superframes after them reuse banks
// that held those records. Carrier 40's records in slots 0 to 3 are looked
// up, by a start whose window a skip ends at once, and those in slots 4 to 7
// leave at the close. A probe superframe's list of carrier 40 holds slots 0,
// j and j + 1, and everything after its slot 0 record is held until 20 beats
// after the window start of slot j. Slot j must end LATE, slots 1 to j - 1
// must give nothing, and no group may carry an earlier superframe's terminal
// or MODCOD.
class oc_demod_test_unwritten_slot extends oc_demod_probe_test;

  localparam int unsigned Carrier     = 40;
  localparam int unsigned Fillers     = 18;
  localparam int unsigned Closers     = 2;
  localparam int unsigned OldModcod   = 2;
  localparam int unsigned NewModcod   = 0;
  localparam int unsigned ReleaseBeat = 20;

  int unsigned probe_slots [$] = '{2, 4, 6};
  int unsigned others      [$] = '{5, 20};
  int unsigned numbers     [$];
  int unsigned old_tids    [$];

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[5]       = 0;
    env.plan.class_of[20]      = 1;
    env.plan.class_of[Carrier] = 0;
    env.channel.set_level(5, Level);
    env.channel.set_level(20, Level);
    env.channel.set_level(Carrier, Level);
    env.plan.span_slots           = SlotsPerSf;
    env.samples.short_superframes = 1'b1;
    foreach (env.samples.class_delay[k]) env.samples.class_delay[k] = 3000;
    first_sf      = 24'h000200;
    tb_max_cycles = 3_000_000;
  endfunction

  function int unsigned start_symbol(int unsigned slot);
    return slot * 1024 + BurstStart - env.plan.window;
  endfunction

  function bit is_probe(int unsigned n);
    return n >= Fillers && n < Fillers + probe_slots.size();
  endfunction

  // Carrier 40 of a filler superframe: a start in slots 0 to 3, each window
  // ended at once by a skip, then 20 beats before the next start
  function void filler_beats(int unsigned sf);
    env.samples.add_fault(Carrier, sf, 0, FaultLeap, start_symbol(0));
    for (int unsigned slot = 0; slot < 4; slot++) begin
      int unsigned first;
      first = start_symbol(slot);
      env.samples.add_fault(Carrier, sf, first + 1, FaultLeap, first + 4);
      env.samples.add_fault(Carrier, sf, first + 24, FaultLeap,
                            slot < 3 ? start_symbol(slot + 1) : env.plan.span_symbols(Carrier));
    end
  endfunction

  // Carrier 40 of a probe superframe: a full window in slot 0, a few beats
  // from each start of slots 1 to j, then a full window in slot j + 1
  function void probe_beats(int unsigned sf, int unsigned probe);
    int unsigned full;
    full = 961 + 2 * env.plan.window;
    env.samples.add_fault(Carrier, sf, 0, FaultLeap, start_symbol(0));
    env.samples.add_fault(Carrier, sf, start_symbol(0) + full, FaultLeap, start_symbol(1));
    for (int unsigned slot = 1; slot <= probe; slot++) begin
      int unsigned beats;
      beats = slot == probe ? 3 * ReleaseBeat : 30;
      env.samples.add_fault(Carrier, sf, start_symbol(slot) + beats, FaultLeap,
                            start_symbol(slot + 1));
    end
    env.samples.add_fault(Carrier, sf, start_symbol(probe + 1) + full, FaultLeap,
                          env.plan.span_symbols(Carrier));
  endfunction

  virtual task body();
    oc_demod_list built[$];
    int unsigned  total;
    configure();
    total = Fillers + probe_slots.size() + Closers;
    for (int unsigned n = 0; n < total; n++) begin
      int unsigned  sf;
      oc_demod_list list;
      sf = (first_sf + n) & 24'hFFFFFF;
      numbers.push_back(sf);

      foreach (others[i]) begin
        list = new_list(others[i], sf, env.plan.class_of[others[i]]);
        for (int unsigned slot = 0; slot < 4; slot++) add_record(list, slot, NewModcod, 1'b0);
        seal(list);
        built.push_back(list);
        env.samples.add_fault(others[i], sf, 1, FaultLeap, env.plan.span_symbols(others[i]));
      end

      list = new_list(Carrier, sf, 0);
      if (is_probe(n)) begin
        int unsigned probe;
        probe = probe_slots[n-Fillers];
        add_record(list, 0, NewModcod, 1'b1);
        add_record(list, probe, NewModcod, 1'b1);
        add_record(list, probe + 1, NewModcod, 1'b1);
        seal(list);
        list.release_beat   = 2;
        list.release_symbol = start_symbol(probe) + ReleaseBeat;
        probe_beats(sf, probe);
      end else begin
        for (int unsigned slot = 0; slot < 8; slot++) begin
          old_tids.push_back(tid);
          add_record(list, slot, OldModcod, 1'b0);
        end
        seal(list);
        if (n < Fillers) filler_beats(sf);
        else env.samples.add_fault(Carrier, sf, 1, FaultLeap, env.plan.span_symbols(Carrier));
      end
      built.push_back(list);
    end

    fork
      watch_headers();
    join_none
    env.run_built(numbers, built);
  endtask

  virtual function void check();
    int unsigned closed[$];
    for (int n = 0; n < Fillers + probe_slots.size() + Closers - 1; n++) closed.push_back(numbers[n]);
    check_records("unwritten_slot", closed);

    foreach (probe_slots[p]) begin
      int unsigned       sf;
      int unsigned       slot;
      oc_demod_outcome_t outcome;
      sf   = numbers[Fillers+p];
      slot = probe_slots[p];
      if (!env.measure.find_outcome(Carrier, sf, slot, outcome)) begin
        tb_error("unwritten_slot", $sformatf("sf %06h slot %0d: no group", sf, slot));
        continue;
      end
      tb_figure($sformatf("unwritten_slot_sf_%06h_slot_%0d", sf, slot),
                $sformatf("header %s, trailer %s", status_name(outcome.header_status),
                          status_name(outcome.status)));
      if (outcome.header_status != StatusLate || outcome.status != StatusLate)
        tb_error("unwritten_slot", $sformatf("sf %06h slot %0d: header %s, trailer %s, want LATE",
                                             sf, slot, status_name(outcome.header_status),
                                             status_name(outcome.status)));
    end

    foreach (headers[i]) begin
      bit probe_sf;
      probe_sf = 1'b0;
      foreach (probe_slots[p]) if (headers[i].sf == numbers[Fillers+p]) probe_sf = 1'b1;
      if (!probe_sf || headers[i].carrier != Carrier) continue;
      if (headers[i].modcod == OldModcod || headers[i].tid inside {old_tids})
        tb_error("unwritten_slot", $sformatf(
                 "sf %06h start %0d: header with terminal %0d and MODCOD %0d of an earlier superframe",
                 headers[i].sf, headers[i].start, headers[i].tid, headers[i].modcod));
    end
  endfunction

endclass
