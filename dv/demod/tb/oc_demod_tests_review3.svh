// =============================================================================
// oc_demod_tests_review3.svh : window starts met by skips behind a queued region
// =============================================================================

// -----------------------------------------------------------------------------
// Common setup
// -----------------------------------------------------------------------------
// Twelve class-0 carriers at their class rate, carrier c one cycle after
// carrier c - 1, carry bursts without timing or frequency offset. On every
// carrier the window of slot 10 runs from offset 8 to 88 and is cut by the
// beat at offset 8 of slot 11, so the twelve UW regions are queued within
// twelve cycles and searched one after another. A skip takes no time. One
// beat of the next superframe on every carrier closes the bank.
class oc_demod_start_test extends oc_demod_test;

  localparam int unsigned CarrierCount = 12;
  localparam int unsigned LastSlot     = 13;
  localparam int unsigned LatencyBound = 4096;
  localparam real         Level        = 25.0;

  typedef struct {
    int unsigned slot;
    int unsigned first;
    int unsigned last;
  } stretch_t;

  stretch_t     stretches [CarrierCount][$];
  int unsigned  records   [CarrierCount][$];
  oc_demod_list built     [$];
  oc_demod_list held;
  int unsigned  tid;
  longint       last_beat [CarrierCount][int unsigned];

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    for (int c = 0; c < CarrierCount; c++) begin
      env.plan.class_of[c] = 0;
      env.channel.set_level(c, Level);
    end
    env.plan.span_slots           = LastSlot + 1;
    env.samples.short_superframes = 1'b1;
    env.samples.aligned           = 1'b1;
    first_sf                      = 24'h0CE000;
    list_gap                      = 0;
  endfunction

  virtual task configure();
    env.set_window(8);
    env.set_modcod(0, 0, modcod_word(0, 12));
    env.write(RegBank0Epoch, 32'h8000_0000);
  endtask

  // ---------------------------------------------------------------------------
  // Input
  // ---------------------------------------------------------------------------
  function void send(int unsigned carrier, int unsigned slot, int unsigned first,
                     int unsigned last);
    stretches[carrier].push_back('{slot, first, last});
  endfunction

  function void cut_slot_10(int unsigned carrier);
    send(carrier, 10, 8, 88);
  endfunction

  function void whole(int unsigned carrier, int unsigned slot);
    send(carrier, slot, 8, 984);
  endfunction

  function void record_slots(int unsigned carrier, int unsigned first, int unsigned last);
    for (int unsigned slot = first; slot <= last; slot++) records[carrier].push_back(slot);
  endfunction

  function oc_demod_list carrier_list(int unsigned carrier);
    oc_demod_list list;
    list          = new();
    list.carrier  = carrier;
    list.sf       = first_sf;
    list.epoch    = 0;
    list.class_id = 0;
    list.beats.push_back(oc_demod_list::header(first_sf, 0, 0, records[carrier].size()));
    for (int i = 0; i < records[carrier].size(); i++) begin
      oc_demod_burst_truth burst;
      burst        = env.channel.draw_burst(carrier, first_sf, records[carrier][i], 0, 8, Level);
      burst.timing = 0.0;
      burst.freq   = 0.0;
      burst.tid    = tid++;
      burst.modcod = 0;
      env.channel.add_burst(burst);
      list.beats.push_back(oc_demod_list::record(burst.tid, records[carrier][i], 0));
    end
    return list;
  endfunction

  // Leaps from each stretch's last beat to the next one's first
  function void plan_beats(int unsigned carrier);
    int unsigned end_symbol;
    int unsigned symbol;
    end_symbol = env.plan.span_symbols(carrier);
    symbol     = 0;
    for (int i = 0; i < stretches[carrier].size(); i++) begin
      stretch_t stretch;
      stretch = stretches[carrier][i];
      env.samples.add_fault(carrier, first_sf, symbol, FaultLeap,
                            1024 * stretch.slot + stretch.first);
      symbol = 1024 * stretch.slot + stretch.last + 1;
    end
    env.samples.add_fault(carrier, first_sf, symbol, FaultLeap, end_symbol);
    env.samples.add_fault(carrier, first_sf + 1, 1, FaultLeap, end_symbol);
  endfunction

  // Cycle of each carrier's last beat in each slot
  task watch_beats();
    forever begin
      logic [TuserW-1:0] user;
      @(posedge env.sys.clk);
      user = env.sample_vif.tuser;
      if (env.sample_vif.tvalid && env.sample_vif.tready && user[5:0] < CarrierCount &&
          user[13:6] == first_sf[7:0])
        last_beat[user[5:0]][user[32:14] / 1024] = longint'(env.sys.cycle);
    end
  endtask

  // The samples start once every list is in. A held list goes in up to its
  // last record, which waits until the test lets it go.
  task run_lists(int held_carrier = -1);
    int unsigned numbers[$];
    int unsigned whole_lists;
    int unsigned sent_before;
    configure();
    for (int c = 0; c < CarrierCount; c++) begin
      built.push_back(carrier_list(c));
      plan_beats(c);
    end
    if (held_carrier >= 0) begin
      held                = built[held_carrier];
      held.release_beat   = held.beats.size() - 1;
      held.release_symbol = 32'h7FFF_FFFF;
    end
    numbers                = '{first_sf, first_sf + 1};
    env.samples.current_sf = first_sf;
    sent_before            = env.lists.lists;
    whole_lists            = built.size() - (held != null);
    foreach (built[i]) env.lists.add(built[i]);
    while (env.sys.rst_n &&
           (env.lists.lists - sent_before < whole_lists ||
            (held != null && (env.lists.current != held || env.lists.index < held.release_beat))))
      @(posedge env.sys.clk);
    fork
      watch_beats();
    join_none
    env.samples.start(numbers);
    while (env.samples.busy() && env.sys.rst_n) @(posedge env.sys.clk);
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  static function string slot_text(int unsigned slots[$]);
    string text;
    text = slots.size() == 0 ? "none" : "";
    foreach (slots[i]) text = {text, i == 0 ? "" : " ", $sformatf("%0d", slots[i])};
    return text;
  endfunction

  // Groups of a carrier as they left, LATE ones apart, because a LATE burst
  // leaves when found
  function void expect_order(int unsigned carrier, int unsigned want[$]);
    int unsigned seen[$];
    bit          same;
    foreach (env.measure.outcomes[i])
      if (env.measure.outcomes[i].carrier == carrier && env.measure.outcomes[i].sf == first_sf &&
          env.measure.outcomes[i].header_status != StatusLate)
        seen.push_back(env.measure.outcomes[i].start);
    same = seen.size() == want.size();
    foreach (want[i]) if (same && seen[i] != want[i]) same = 1'b0;
    tb_figure($sformatf("%s_carrier_%0d_order", tb_test_name, carrier), slot_text(seen));
    if (!same)
      tb_error(tb_test_name, $sformatf("carrier %0d: slots left in the order %s, want %s", carrier,
                                       slot_text(seen), slot_text(want)));
  endfunction

  // A negative llrs takes any count
  function void expect_slot(int unsigned carrier, int unsigned slot, int unsigned header,
                            int unsigned status, int llrs, output oc_demod_outcome_t outcome);
    if (!env.measure.find_outcome(carrier, first_sf, slot, outcome)) begin
      tb_error(tb_test_name, $sformatf("carrier %0d: no group for slot %0d", carrier, slot));
      return;
    end
    if (outcome.header_status != header || outcome.status != status ||
        (llrs >= 0 && outcome.written != llrs))
      tb_error(tb_test_name, $sformatf(
               "carrier %0d slot %0d: header %s, trailer %s, %0d LLR beats, want %s, %s%s", carrier,
               slot, status_name(outcome.header_status), status_name(outcome.status),
               outcome.written, status_name(header), status_name(status),
               llrs >= 0 ? $sformatf(" and %0d", llrs) : ""));
  endfunction

  // A window cut short still has its trailer within 4,096 cycles of its last
  // beat, so none of these groups waits for the bank close
  function void expect_latency();
    foreach (env.measure.outcomes[i]) begin
      oc_demod_outcome_t outcome;
      int unsigned       carrier;
      int unsigned       slot;
      outcome = env.measure.outcomes[i];
      carrier = outcome.carrier;
      slot    = outcome.start;
      if (outcome.sf != first_sf || outcome.header_status == StatusLate ||
          carrier >= CarrierCount || !last_beat[carrier].exists(slot))
        continue;
      if (outcome.cycle - last_beat[carrier][slot] > LatencyBound)
        tb_error(tb_test_name, $sformatf(
                 "carrier %0d slot %0d: trailer %0d cycles after the window's last beat, over %0d",
                 carrier, slot, outcome.cycle - last_beat[carrier][slot], LatencyBound));
    end
  endfunction

  // Every group compared with the model, one per record
  function void expect_model();
    int unsigned want;
    want = 0;
    foreach (records[c]) want += records[c].size();
    if (env.measure.groups != want || env.scoreboard.groups_matched != want ||
        env.scoreboard.groups_relaxed != 0)
      tb_error(tb_test_name, $sformatf("%0d groups, %0d compared (%0d relaxed), want %0d",
                                       env.measure.groups, env.scoreboard.groups_matched,
                                       env.scoreboard.groups_relaxed, want));
  endfunction

endclass

// -----------------------------------------------------------------------------
// Two window starts behind a queued region
// -----------------------------------------------------------------------------
// Carriers 10 and 11 send slot 11 at offsets 8 and 9 only, slot 12 at
// offsets 8 to 16 and slot 13 whole, so slots 12 and 13 start while slot 10's
// region still waits. Slot 12's window is cut before its UW region and its
// group leaves between those of slots 11 and 13. Carriers 0 to 9 send slot
// 11 whole.
class oc_demod_test_start_order extends oc_demod_start_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual task body();
    for (int c = 0; c < CarrierCount; c++) begin
      cut_slot_10(c);
      if (c < 10) begin
        whole(c, 11);
        record_slots(c, 10, 11);
      end else begin
        send(c, 11, 8, 9);
        send(c, 12, 8, 16);
        whole(c, 13);
        record_slots(c, 10, 13);
      end
    end
    run_lists();
  endtask

  virtual function void check();
    oc_demod_outcome_t outcome;
    for (int c = 0; c < CarrierCount; c++) expect_order(c, records[c]);
    for (int c = 10; c < CarrierCount; c++) begin
      expect_slot(c, 12, StatusGap, StatusGap, 0, outcome);
      expect_slot(c, 13, StatusOk, StatusOk, DataSymbols, outcome);
    end
    expect_latency();
    expect_model();
  endfunction

endclass

// -----------------------------------------------------------------------------
// Record taken after the lookup time of a window start behind a queued region
// -----------------------------------------------------------------------------
// Every carrier sends slot 11 at offsets 8 and 9 only and then slot 12 whole.
// Carrier 11's list is the last one, and its slot-12 record is taken exactly
// 250 cycles after that carrier's beat at offset 8 of slot 12. The lookup
// has reached the burst table by then, so the record gives a LATE burst at
// once, without a window.
class oc_demod_test_start_late extends oc_demod_start_test;

  localparam int unsigned Carrier     = 11;
  localparam int unsigned RecordDelay = 250;

  longint start_cycle  = -1;
  longint record_cycle = -1;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  // The held beat is let go at the falling edge two cycles ahead, because
  // the list source drives it at the next edge and it is taken at the one
  // after
  task release_record();
    while (env.marked_sample < 0) @(posedge env.sys.clk);
    start_cycle = env.marked_sample;
    do @(negedge env.sys.clk); while (longint'(env.sys.cycle) < start_cycle + RecordDelay - 1);
    held.release_symbol = -1;
  endtask

  task watch_record();
    forever begin
      @(posedge env.sys.clk);
      if (env.list_vif.tvalid && env.list_vif.tready && env.list_vif.tlast &&
          env.list_vif.tdest == Carrier) begin
        record_cycle = longint'(env.sys.cycle);
        break;
      end
    end
  endtask

  virtual task body();
    for (int c = 0; c < CarrierCount; c++) begin
      cut_slot_10(c);
      send(c, 11, 8, 9);
      whole(c, 12);
      record_slots(c, 10, 12);
    end
    env.marked_sample = -1;
    env.marked_user   = {SymbolW'(12 * 1024 + 8), SfTagW'(first_sf), CarrierW'(Carrier)};
    fork
      release_record();
      watch_record();
    join_none
    run_lists(Carrier);
  endtask

  // A record taken after the lookup time is never a race in the model
  virtual function void check();
    oc_demod_outcome_t   outcome;
    oc_demod_burst_truth burst;
    int unsigned         in_order[$];
    longint              delay;
    delay = record_cycle - start_cycle;
    tb_figure("start_late_record_delay", $sformatf("%0d cycles", delay));
    if (start_cycle < 0 || record_cycle < 0 || delay != RecordDelay)
      tb_error(tb_test_name, $sformatf("slot 12 record taken %0d cycles after its start, want %0d",
                                       delay, RecordDelay));
    if (env.model.lookup_races != 0)
      tb_error(tb_test_name, $sformatf("%0d records taken during their lookup, want none",
                                       env.model.lookup_races));

    in_order = '{10, 11};
    for (int c = 0; c < CarrierCount; c++)
      if (c == Carrier) expect_order(c, in_order);
      else expect_order(c, records[c]);
    expect_slot(Carrier, 12, StatusLate, StatusLate, 0, outcome);
    burst = env.channel.find(Carrier, first_sf, 12);
    if (outcome.status == StatusLate && burst != null && outcome.cycle >= burst.last_beat_cycle)
      tb_error(tb_test_name, $sformatf("LATE group of slot 12 left in cycle %0d, after slot 12",
                                       outcome.cycle));
    expect_latency();
    expect_model();
  endfunction

endclass

// -----------------------------------------------------------------------------
// Three window ends behind a queued region
// -----------------------------------------------------------------------------
// Every carrier sends slot 11 at offsets 8 and 9 only, slot 12 at offsets 8
// to 16 + (c mod 3) and slot 13 whole, so slots 11 and 12 end while slot
// 10's region still waits. Every window end must be kept until its trailer
// takes it, which the checkers hold the design to.
class oc_demod_test_start_ends extends oc_demod_start_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual task body();
    for (int c = 0; c < CarrierCount; c++) begin
      cut_slot_10(c);
      send(c, 11, 8, 9);
      send(c, 12, 8, 16 + c % 3);
      whole(c, 13);
      record_slots(c, 10, 13);
    end
    run_lists();
  endtask

  virtual function void check();
    oc_demod_outcome_t outcome;
    for (int c = 0; c < CarrierCount; c++) begin
      expect_order(c, records[c]);
      expect_slot(c, 11, StatusGap, StatusGap, 0, outcome);
      expect_slot(c, 12, StatusGap, StatusGap, 0, outcome);
      expect_slot(c, 13, StatusOk, StatusOk, DataSymbols, outcome);
    end
    expect_latency();
    expect_model();
  endfunction

endclass
