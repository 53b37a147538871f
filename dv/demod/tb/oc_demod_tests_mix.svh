// =============================================================================
// oc_demod_tests_mix.svh : random mix of error cases
// =============================================================================

// -----------------------------------------------------------------------------
// Error mix: every superframe draws its own set of input, list, register and
// output faults on a random carrier plan, and a run may be cut by a reset
// -----------------------------------------------------------------------------
// The reference model and the scoreboard judge every group, report, register
// response and counter. IRQ_STATUS is never cleared before the end, so its
// bits must only ever rise, and at the end it must hold exactly the causes
// seen since the last reset.
class oc_demod_test_error_mix extends oc_demod_test;

  // Carriers from here up send no samples and take only extra lists
  localparam int unsigned SpareCarrier = 48;
  localparam int unsigned SlotCycles   = 1024 * 25;

  // List faults
  typedef enum int {
    ListDuplicate,
    ListEpoch,
    ListClass,
    ListNoHeader,
    ListStart,
    ListRepeat,
    ListKind,
    ListLong,
    ListShort,
    ListFaults
  } list_fault_e;

  // Output holds of a superframe
  localparam int unsigned HoldBurst  = 1;
  localparam int unsigned HoldReport = 2;

  // Draws of the run
  bit          heavy_stalls;
  bit          with_reset;
  int unsigned level = 1;
  int unsigned irq_enable;
  int unsigned epoch_base;

  // Draws of each superframe of the phase being run
  int unsigned sf_window       [$];
  int unsigned sf_epoch        [$];
  bit          sf_bank_change  [$];
  bit          sf_stale_list   [$];
  int unsigned sf_window_writes[$];
  int unsigned sf_burst_ready  [$];
  int unsigned sf_report_ready [$];
  int unsigned sf_hold         [$];

  // Side processes of a phase
  bit          live;
  int unsigned side_running;
  int unsigned newest_bank;
  logic [31:0] bank_epoch_word [2];
  semaphore    bank_lock;

  // Interrupt causes seen so far and at the end
  logic [31:0] irq_seen;
  logic [31:0] final_irq;
  logic        final_pin;
  bit          irq_read;

  int unsigned drawn           [string];
  oc_demod_list broken_lists   [$];
  bit          unserved        [int unsigned];

  function new(oc_demod_env env);
    super.new(env);
    bank_lock = new(1);
  endfunction

  function void tally(string name, int unsigned count = 1);
    if (!drawn.exists(name)) drawn[name] = 0;
    drawn[name] += count;
  endfunction

  virtual function void set_defaults();
    int unsigned counts[6];
    int unsigned order[$];
    int unsigned index;
    int          forced;

    counts = '{urand_range(2, 4), urand_range(1, 3), urand_range(0, 2), urand_range(0, 1),
              urand_range(0, 1), urand_range(0, 1)};
    for (int c = 0; c < int'(SpareCarrier); c++) order.push_back(c);
    order.shuffle();
    env.plan.clear();
    index = 0;
    for (int k = 0; k < 6; k++)
      for (int n = 0; n < int'(counts[k]); n++) begin
        env.plan.class_of[order[index]] = k;
        index++;
      end

    // A carrier that sends samples without ever having a list
    if (chance(50)) begin
      env.plan.class_of[order[index]] = urand_range(0, 2);
      env.plan.no_list[order[index]]  = 1'b1;
    end

    env.plan.span_slots = 4;
    env.plan.fill       = 85;
    env.plan.empty      = 10;
    env.plan.esn0_db    = '{10.0, 14.0, 18.0};
    env.plan.modcods    = '{0, 1, 2};
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 18.0);

    epoch_base      = urand_range(0, 255);
    env.plan.epoch  = epoch_base;
    irq_enable      = urand_range(1, 511);
    superframes     = 4;
    lead            = urand_range(2, 4);

    // Carriers of a class in phase, so that their window starts queue for
    // the burst table and a held record can meet a slower lookup
    env.samples.aligned = chance(25);
    if (chance(20)) first_sf = 24'hFFFFFE;

    // m_burst never always ready, so the latency bound of an always-ready
    // output is not claimed here
    burst_ready  = 90;
    report_ready = 90;

    heavy_stalls = chance(40);
    with_reset   = chance(35);
    if ($value$plusargs("MIX_HEAVY=%d", forced)) heavy_stalls = forced != 0;
    if ($value$plusargs("MIX_RESET=%d", forced)) with_reset = forced != 0;
    void'($value$plusargs("MIX_LEVEL=%d", level));
  endfunction

  // ---------------------------------------------------------------------------
  // Setup after reset
  // ---------------------------------------------------------------------------
  virtual task configure();
    env.set_modcods();
    env.write(RegIrqEnable, irq_enable);
    newest_bank        = 0;
    bank_epoch_word[0] = 32'h8000_0000 | epoch_base;
    bank_epoch_word[1] = 32'h0;
    irq_seen           = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Draws of one superframe
  // ---------------------------------------------------------------------------
  function int unsigned active_carrier();
    int unsigned carriers[$];
    foreach (env.plan.class_of[c]) if (env.plan.class_of[c] >= 0) carriers.push_back(c);
    return carriers[$urandom % carriers.size()];
  endfunction

  function int unsigned span_of(int unsigned carrier);
    return env.plan.span_symbols(carrier);
  endfunction

  // Records of a list are held from one of them until the samples have passed
  // its window start, by a few beats (a race with the lookup) or by many
  function void draw_late(oc_demod_list lists[$], int unsigned window, ref int held[int]);
    int          candidates[$];
    int          pick;
    int unsigned beat;
    int unsigned slot;
    int unsigned start_symbol;
    int unsigned release_at;
    oc_demod_list list;
    foreach (lists[i])
      if (lists[i].beats.size() > 1 && lists[i].release_symbol < 0) candidates.push_back(i);
    if (candidates.size() == 0) return;
    pick         = candidates[$urandom % candidates.size()];
    list         = lists[pick];
    beat         = urand_range(1, list.beats.size() - 1);
    slot         = list.beats[beat][24:16] >> list.class_id;
    start_symbol = slot * 1024 + BurstStart - window;
    release_at      = start_symbol + 1 + (chance(60) ? urand_range(0, 9) : urand_range(10, 700));
    if (release_at > span_of(list.carrier) - 2) release_at = span_of(list.carrier) - 2;
    list.release_beat   = beat;
    list.release_symbol = release_at;
    held[list.carrier]  = release_at;
    tally("late lists");
  endfunction

  // Skipped and repeated indices, mostly inside windows, and now and then a
  // run of skips that ends on the next window start
  function void draw_gaps(int unsigned sf, int unsigned window);
    repeat (urand_range(0, 3 * level)) begin
      int unsigned carrier;
      int unsigned symbol;
      carrier = active_carrier();
      symbol  = urand_range(0, span_of(carrier) - 1);
      if (env.plan.slots_of(carrier) > 0 && chance(70))
        symbol = urand_range(0, env.plan.slots_of(carrier) - 1) * 1024 +
                 (chance(15) ? BurstStart - window :
                  urand_range(BurstStart - window + 1, BurstStart + BurstSymbols + window));
      if (chance(80)) begin
        env.samples.add_fault(carrier, sf, symbol, FaultSkip);
        tally("skipped indices");
      end else begin
        env.samples.add_fault(carrier, sf, symbol, FaultRepeat);
        tally("repeated indices");
      end
    end
    if (chance(15)) begin
      int unsigned carrier;
      int unsigned slot;
      carrier = active_carrier();
      if (env.plan.slots_of(carrier) >= 2) begin
        slot = urand_range(0, env.plan.slots_of(carrier) - 2);
        for (int unsigned symbol = slot * 1024 + urand_range(100, 960);
             symbol < (slot + 1) * 1024 + BurstStart - window; symbol++)
          env.samples.add_fault(carrier, sf, symbol, FaultSkip);
        tally("skip runs onto a window start");
      end
    end
  endfunction

  // Indices out of range for the class, anywhere
  function void draw_bad_beats(int unsigned sf, int unsigned window);
    repeat (urand_range(0, 2 * level)) begin
      int unsigned carrier;
      int unsigned symbol;
      carrier = active_carrier();
      symbol  = urand_range(0, span_of(carrier) - 1);
      if (env.plan.slots_of(carrier) > 0 && chance(30))
        symbol = urand_range(0, env.plan.slots_of(carrier) - 1) * 1024 + BurstStart - window;
      env.samples.add_fault(carrier, sf, symbol, FaultIndex,
                            urand_range(327_680 >> env.plan.class_of[carrier], 524_287));
      tally("bad beats");
    end
  endfunction

  function oc_demod_list make_list(int unsigned carrier, int unsigned sf, int unsigned epoch,
                                   int unsigned class_id, int unsigned records);
    oc_demod_list list;
    list          = new();
    list.carrier  = carrier;
    list.sf       = sf & 24'hFFFFFF;
    list.epoch    = epoch;
    list.class_id = class_id;
    list.beats.push_back(oc_demod_list::header(sf, epoch, class_id, records));
    for (int unsigned r = 0; r < records; r++)
      list.beats.push_back(oc_demod_list::record(8000 + r, r, 0));
    return list;
  endfunction

  function bit is_broken(oc_demod_list list);
    foreach (broken_lists[i]) if (broken_lists[i] == list) return 1'b1;
    return 1'b0;
  endfunction

  // A list that breaks a rule goes in after the first good list of its
  // superframe, or a good list has one of its records broken. A broken list
  // takes its carrier from the last good list before it, which the block has
  // taken, so that the rule it breaks is the one drawn.
  function void draw_list_fault(ref oc_demod_list lists[$], input int unsigned sf,
                                input int unsigned epoch);
    list_fault_e  fault;
    oc_demod_list list;
    oc_demod_list good;
    int           position;
    int           previous;
    int           candidates[$];
    int unsigned  beat;
    if (lists.size() == 0) return;
    fault    = list_fault_e'(urand_range(0, ListFaults - 1));
    position = urand_range(1, lists.size());
    previous = position - 1;
    while (previous > 0 && is_broken(lists[previous])) previous--;
    good = lists[previous];
    case (fault)
      ListDuplicate: list = make_list(good.carrier, sf, epoch, good.class_id, 1);
      ListEpoch: list = make_list(good.carrier + 1, sf, 8'(epoch + urand_range(1, 255)), 0, 1);
      ListClass: list = make_list(good.carrier + 1, sf, epoch, urand_range(6, 7), 1);
      ListNoHeader: begin
        list = make_list(good.carrier + 1, sf, epoch, 0, 2);
        void'(list.beats.pop_front());
      end
      default: begin
        foreach (lists[i])
          if (lists[i].beats.size() > 1 && lists[i].release_symbol < 0 && !is_broken(lists[i]))
            candidates.push_back(i);
        if (candidates.size() == 0) return;
        list = lists[candidates[$urandom % candidates.size()]];
        beat = urand_range(1, list.beats.size() - 1);
        case (fault)
          ListStart:
            if (list.class_id > 0 && chance(50)) list.beats[beat][16] = 1'b1;
            else list.beats[beat][24:16] = 9'(urand_range(320, 511));
          ListRepeat: begin
            list.beats.insert(beat + 1, list.beats[beat]);
            list.beats[0][8:0] = list.beats[0][8:0] + 1;
          end
          ListKind: list.beats[beat][63:60] = chance(50) ? 4'd1 : 4'd3;
          ListLong: list.beats[0][8:0] = list.beats[0][8:0] + 1;
          default: list.beats[0][8:0] = list.beats[0][8:0] - 1;
        endcase
      end
    endcase
    if (fault inside {ListDuplicate, ListEpoch, ListClass, ListNoHeader}) begin
      lists.insert(position, list);
      broken_lists.push_back(list);
    end
    tally($sformatf("list fault %s", fault.name()));
  endfunction

  // Lists of every superframe of a phase, with their faults
  function void build_phase(int unsigned first, int unsigned count, ref int unsigned numbers[$],
                            ref oc_demod_list built[$]);
    sf_window.delete();
    sf_epoch.delete();
    sf_bank_change.delete();
    sf_stale_list.delete();
    sf_window_writes.delete();
    sf_burst_ready.delete();
    sf_report_ready.delete();
    sf_hold.delete();

    for (int unsigned n = 0; n < count; n++) begin
      oc_demod_list lists[$];
      int unsigned  sf;
      int unsigned  window;
      int           held[int];
      int unsigned  hold;

      sf     = (first + n) & 24'hFFFFFF;
      window = chance(15) ? urand_range(0, 8) : urand_range(3, 8);
      sf_window.push_back(window);
      if (n > 0 && chance(12)) begin
        sf_epoch.push_back(8'(epoch_base - 64));
        unserved[sf] = 1'b1;
        tally("superframes of an unserved epoch");
      end else sf_epoch.push_back(8'(epoch_base + n));
      sf_bank_change.push_back(chance(40));
      sf_stale_list.push_back(n > 0 && chance(30));
      sf_window_writes.push_back(chance(50) ? urand_range(1, 3 * level) : 0);
      sf_burst_ready.push_back(chance(50) ? 100 : urand_range(heavy_stalls ? 40 : 60, 95));
      sf_report_ready.push_back(chance(50) ? 100 : urand_range(heavy_stalls ? 20 : 60, 95));
      hold = 0;
      if (heavy_stalls && chance(60)) hold = urand_range(1, 3);
      sf_hold.push_back(hold);

      numbers.push_back(sf);
      env.plan.window = window;
      env.plan.epoch  = sf_epoch[n];
      env.plan.build(sf, lists);

      // The samples start only once the first superframe's lists are in
      held.delete();
      if (n > 0 && chance(60)) repeat (urand_range(1, 2 * level)) draw_late(lists, window, held);
      draw_gaps(sf, window);
      draw_bad_beats(sf, window);

      // A carrier falls silent only where two later superframes close it, and
      // after the beat that releases its held records
      if (n + 3 <= count && chance(25)) begin
        int unsigned carrier;
        int unsigned first_symbol;
        carrier      = active_carrier();
        first_symbol = held.exists(carrier) ? held[carrier] + 1 : 0;
        if (first_symbol < span_of(carrier)) begin
          env.samples.add_fault(carrier, sf, urand_range(first_symbol, span_of(carrier) - 1),
                                FaultSilence);
          tally("silent carriers");
        end
      end

      if (chance(50)) repeat (urand_range(1, 2 * level)) draw_list_fault(lists, sf, sf_epoch[n]);

      // Empty class-0 lists past the 4,096 table slots
      if (chance(10)) begin
        for (int unsigned c = SpareCarrier; c < Carriers; c++)
          lists.push_back(make_list(c, sf, sf_epoch[n], 0, 0));
        tally("table overflows");
      end
      foreach (lists[i]) built.push_back(lists[i]);
    end
    env.plan.epoch  = epoch_base;
    env.plan.window = sf_window[0];
  endfunction

  // ---------------------------------------------------------------------------
  // Side processes
  // ---------------------------------------------------------------------------
  task wait_cycles(int unsigned cycles);
    for (int unsigned i = 0; i < cycles && live; i++) @(posedge env.sys.clk);
  endtask

  task wait_superframe(int unsigned sf);
    while (live && env.samples.current_sf != sf) @(posedge env.sys.clk);
  endtask

  task write_window(int unsigned value);
    logic [1:0] resp;
    env.write_reg(RegWindow, value, resp);
    if (value > WindowMax) tally("refused WINDOW writes");
    else tally("WINDOW writes");
  endtask

  // The free bank takes new LLR shifts and is tagged with the epoch of the
  // first superframe whose lists are not yet in. A refused entry leaves the
  // tag alone.
  task bank_change(int unsigned index);
    int unsigned other;
    logic [31:0] words[3];
    logic [31:0] tag;
    logic [1:0]  resp;
    bank_lock.get(1);
    other    = 1 - newest_bank;
    words[0] = modcod_word(0, urand_range(9, 13));
    words[1] = modcod_word(1, urand_range(8, 12));
    words[2] = modcod_word(2, urand_range(8, 11), 203, 579);
    foreach (words[i]) begin
      env.write_reg((other == 0 ? RegBank0Mc : RegBank1Mc) + 12'(4 * i), words[i], resp);
      if (resp !== RespOkay) begin
        tally("bank changes refused");
        bank_lock.put(1);
        return;
      end
    end
    tag = 32'h8000_0000 | 8'(epoch_base + index + lead + 1);
    env.write_reg(other == 0 ? RegBank0Epoch : RegBank1Epoch, tag, resp);
    if (resp === RespOkay) begin
      bank_epoch_word[other] = tag;
      newest_bank            = other;
      tally("bank changes");
    end else tally("bank changes refused");
    bank_lock.put(1);
  endtask

  // Per superframe: W, output readiness, a list behind the input, a bank
  // change, then W written again in mid-traffic
  task steps(int unsigned numbers[$]);
    side_running++;
    foreach (numbers[n]) begin
      if (n > 0) begin
        wait_superframe(numbers[n]);
        if (!live) break;
        write_window(sf_window[n]);
      end
      env.burst_sink.ready.ready_percent  = sf_burst_ready[n];
      env.report_sink.ready.ready_percent = sf_report_ready[n];
      if (sf_stale_list[n]) begin
        oc_demod_list list;
        wait_cycles(300);
        list = make_list(Carriers - 1, numbers[n-1], sf_epoch[n-1], 0, 1);
        env.lists.queue.push_front(list);
        tally("lists behind the input");
      end
      if (sf_bank_change[n] && live) bank_change(n);
      for (int unsigned k = 0; k < sf_window_writes[n] && live; k++) begin
        wait_cycles(urand_range(2000, env.plan.span_slots * SlotCycles / 4));
        if (!live || env.samples.current_sf != numbers[n]) break;
        write_window(chance(10) ? urand_range(9, 15) : urand_range(0, 8));
      end
    end
    side_running--;
  endtask

  // Long holds of m_burst, m_report or both, none once the drain has begun
  task holds(int unsigned numbers[$]);
    side_running++;
    foreach (numbers[n]) begin
      wait_superframe(numbers[n]);
      if (!live) break;
      if (sf_hold[n] == 0) continue;
      wait_cycles(urand_range(0, env.plan.span_slots * SlotCycles / 2));
      if (!live || env.draining) break;
      env.burst_sink.ready.held  = (sf_hold[n] & HoldBurst) != 0;
      env.report_sink.ready.held = (sf_hold[n] & HoldReport) != 0;
      tally("output holds");
      wait_cycles(urand_range(5000, 60_000));
      env.burst_sink.ready.held  = 1'b0;
      env.report_sink.ready.held = 1'b0;
    end
    env.burst_sink.ready.held  = 1'b0;
    env.report_sink.ready.held = 1'b0;
    side_running--;
  endtask

  // Register reads that the model checks, and writes to a bank that is
  // mostly referenced: MODCOD entry 15, which no burst uses, or the bank's
  // own epoch word again
  task registers();
    side_running++;
    while (live) begin
      logic [31:0] data;
      logic [1:0]  resp;
      int unsigned bank;
      wait_cycles(urand_range(1500, 6000));
      if (!live) break;
      resp = RespOkay;
      bank_lock.get(1);
      bank = chance(70) ? newest_bank : 1 - newest_bank;
      case (urand_range(0, 7))
        0: env.write_reg((bank == 0 ? RegBank0Mc : RegBank1Mc) + 12'h3C,
                         modcod_word(0, urand_range(0, 31)), resp);
        1: env.write_reg(bank == 0 ? RegBank0Epoch : RegBank1Epoch, bank_epoch_word[bank], resp);
        2: begin
          env.read(RegIrqStatus, data);
          if ((irq_seen & ~data) != 0)
            tb_error("error_mix", $sformatf("IRQ_STATUS %03h lost bits %03h without a clear",
                                            data, irq_seen & ~data));
          irq_seen |= data;
        end
        3: env.read(RegStatus, data);
        4: env.read_counter(urand_range(CountBadBeats, CountLists), data);
        5: env.read(RegWindow, data);
        6: env.read(bank == 0 ? RegBank0Epoch : RegBank1Epoch, data);
        default: env.read((bank == 0 ? RegBank0Mc : RegBank1Mc) + 12'(4 * urand_range(0, 2)),
                          data);
      endcase
      bank_lock.put(1);
      if (resp === RespSlverr) tally("refused bank writes");
    end
    side_running--;
  endtask

  task stop_side();
    live = 1'b0;
    while (side_running > 0) @(posedge env.sys.clk);
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  // Runs the superframes of one phase, cut by a reset after reset_at cycles
  // when that is not 0
  task run_phase(int unsigned first, int unsigned count, int unsigned reset_at);
    int unsigned  numbers[$];
    oc_demod_list built[$];

    build_phase(first, count, numbers, built);
    write_window(sf_window[0]);
    live = 1'b1;
    fork
      steps(numbers);
      holds(numbers);
      registers();
    join_none

    fork
      begin
        fork
          env.run_built(numbers, built);
          begin
            if (reset_at == 0) forever @(posedge env.sys.clk);
            repeat (reset_at) @(posedge env.sys.clk);
          end
        join_any
        disable fork;
      end
    join
    stop_side();
  endtask

  virtual task body();
    env.model.strict_side = 1'b1;
    if (heavy_stalls) begin
      env.scoreboard.allow_llr_drop    = 1'b1;
      env.scoreboard.allow_burst_drop  = 1'b1;
      env.scoreboard.allow_report_drop = 1'b1;
      env.model.trailer_margin         = 400_000;
    end
    configure();
    if (with_reset) begin
      int unsigned count;
      int unsigned reset_at;
      int unsigned reset_cycles;
      // Both phases together stay within six superframes, for the run time
      count    = urand_range(2, 3);
      reset_at = urand_range(20_000, count * env.plan.span_slots * SlotCycles - 5000);
      if (reset_at > 240_000) reset_at = urand_range(200_000, 240_000);
      run_phase(first_sf, count, reset_at);
      reset_cycles = urand_range(1, 40);
      tb_note(0, "error_mix", $sformatf("reset at cycle %0d for %0d cycles", tb_cycle,
                                        reset_cycles));
      env.reset(reset_cycles);
      tally("resets");
      configure();
      run_phase((first_sf + 40) & 24'hFFFFFF, 3, 0);
    end else begin
      run_phase(first_sf, superframes, 0);
    end

    // Causes at the end, then a clear of all of them
    env.drain();
    env.read(RegIrqStatus, final_irq);
    final_pin = tb_irq;
    irq_read  = 1'b1;
    env.write(RegIrqStatus, 32'h1FF);
    expect_irq_status(32'h0);
    repeat (2) @(posedge env.sys.clk);
    if (tb_irq !== 1'b0) tb_error("error_mix", "irq high after every cause was cleared");
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // Causes the output and the model saw since the last reset
  function logic [31:0] expected_irq();
    logic [31:0] want;
    want = '0;
    for (int s = StatusMissed; s <= StatusNoEpoch; s++)
      if (env.scoreboard.status_seen[s] != 0) want[s-1] = 1'b1;
    want[IrqDrop] = env.scoreboard.bursts_dropped + env.scoreboard.llr_dropped +
                    env.scoreboard.reports_dropped != 0;
    want[IrqBadBeat]     = env.model.known_count(CountBadBeats) != 0;
    want[IrqListError]   = env.model.known_count(CountListErrors) != 0;
    want[IrqBankRefused] = env.model.known_count(CountBankRefused) != 0;
    return want;
  endfunction

  virtual function void check();
    logic [31:0] want;
    string       line;

    line = "";
    foreach (drawn[name]) begin
      if (line.len() > 0) line = {line, ", "};
      line = {line, $sformatf("%0d %s", drawn[name], name)};
    end
    tb_figure("error_mix_drawn", line);
    tb_figure("error_mix_unserved_side", $sformatf("%0d LATE or GAP groups of an unserved epoch",
                                                   unserved_side()));
    tb_figure("error_mix_settings", $sformatf(
              "%0d carriers, lead %0d, aligned %0d, heavy stalls %0d, reset %0d", active_count(),
              lead, env.samples.aligned, heavy_stalls, with_reset));
    if (!irq_read) return;

    want = expected_irq();
    tb_figure("error_mix_irq_status", $sformatf("%03h, enable %03h", final_irq, irq_enable));
    if (final_irq !== want)
      tb_error("error_mix", $sformatf("IRQ_STATUS %03h at the end, want %03h", final_irq, want));
    if (final_pin !== ((final_irq & irq_enable) != 0))
      tb_error("error_mix", $sformatf("irq %b with IRQ_STATUS %03h and IRQ_ENABLE %03h",
                                      final_pin, final_irq, irq_enable));
  endfunction

  function int unsigned unserved_side();
    int unsigned count;
    count = 0;
    foreach (env.measure.outcomes[i])
      if (unserved.exists(env.measure.outcomes[i].sf) &&
          env.measure.outcomes[i].status inside {StatusLate, StatusGap})
        count++;
    return count;
  endfunction

  function int unsigned active_count();
    int unsigned count;
    count = 0;
    foreach (env.plan.class_of[c]) if (env.plan.class_of[c] >= 0) count++;
    return count;
  endfunction

endclass
