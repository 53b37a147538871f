// =============================================================================
// oc_demod_tests_review4.svh : repeated lookups, late pairs, partners and races
// =============================================================================

// Beats of one carrier from the first symbol index to the last
typedef struct {
  int unsigned first;
  int unsigned last;
} review4_span_t;

// When a record of the repeated start is taken
typedef enum int {
  RepeatFound,
  RepeatLate,
  RepeatMargin
} review4_repeat_e;

typedef struct {
  int unsigned     carrier;
  int unsigned     class_id;
  int unsigned     sf;
  review4_repeat_e kind;
  bit              stepped;
  int unsigned     delay;
  longint          write_cycle;
} review4_repeat_t;

// When the record of slot 5 is let go after that of slot 4
typedef enum int {
  PairNext,
  PairSpread,
  PairEdge
} review4_pair_e;

typedef struct {
  int unsigned   carrier;
  int unsigned   sf;
  review4_pair_e timing;
  int unsigned   late_delay;
  int unsigned   found_delay;
  int unsigned   lead_beats;
} review4_pair_t;

// Record of one list in a slot whose pair partner holds the other list's
// record, S's list first
typedef struct {
  int unsigned carrier;
  int unsigned class_id;
  int unsigned sf;
  int unsigned pair;
  bit          reverse;
} review4_partner_t;

// -----------------------------------------------------------------------------
// Common steps
// -----------------------------------------------------------------------------
// A carrier's beats of a superframe are given as spans, each sent at the
// class rate, and the skips between them take no time. A held list beat is
// let go on the falling edge two edges ahead of the cycle it is to be taken
// in, because the list source drives it on the next edge.
class oc_demod_review4_test extends oc_demod_table_test;

  localparam real Level = 25.0;

  int unsigned used    [$];
  longint      beat_at [longint];

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  function void use_class(int unsigned carrier, int unsigned class_id);
    use_carrier(carrier, class_id);
    env.channel.set_level(carrier, Level);
    used.push_back(carrier);
  endfunction

  static function longint beat_key(logic [7:0] sf8, int unsigned carrier, int unsigned symbol);
    return (longint'(sf8) << 32) | (longint'(carrier) << 20) | longint'(symbol);
  endfunction

  static function review4_span_t span(int unsigned first, int unsigned last);
    review4_span_t result;
    result.first = first;
    result.last  = last;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Beats
  // ---------------------------------------------------------------------------
  function void plan_spans(int unsigned carrier, int unsigned sf, review4_span_t spans[$]);
    int unsigned next;
    next = 0;
    foreach (spans[i]) begin
      if (spans[i].first > next)
        env.samples.add_fault(carrier, sf, next, FaultLeap, spans[i].first);
      next = spans[i].last + 1;
    end
    env.samples.add_fault(carrier, sf, next, FaultLeap, env.plan.span_symbols(carrier));
  endfunction

  function void silence_others(int unsigned sf, int unsigned busy[$]);
    review4_span_t none[$];
    foreach (used[i]) if (!(used[i] inside {busy})) plan_spans(used[i], sf, none);
  endfunction

  task watch_beats();
    forever begin
      logic [TuserW-1:0] user;
      @(posedge env.sys.clk);
      user = env.sample_vif.tuser;
      if (env.sys.rst_n && env.sample_vif.tvalid && env.sample_vif.tready)
        beat_at[beat_key(user[13:6], user[5:0], user[32:14])] = longint'(env.sys.cycle);
    end
  endtask

  function longint beat_cycle(int unsigned sf, int unsigned carrier, int unsigned symbol);
    longint key;
    key = beat_key(sf[7:0], carrier, symbol);
    return beat_at.exists(key) ? beat_at[key] : -1;
  endfunction

  task wait_beat(int unsigned sf, int unsigned carrier, int unsigned symbol, output longint cycle);
    while (beat_cycle(sf, carrier, symbol) < 0) @(posedge env.sys.clk);
    cycle = beat_cycle(sf, carrier, symbol);
  endtask

  // One superframe of samples, whether or not its lists are all in
  task run_one(int unsigned sf);
    int unsigned one[$];
    one.push_back(sf & 24'hFFFFFF);
    env.samples.start(one);
    @(posedge env.sys.clk);
    while (env.samples.busy() && env.sys.rst_n) @(posedge env.sys.clk);
  endtask

  // ---------------------------------------------------------------------------
  // Lists
  // ---------------------------------------------------------------------------
  // Record with a burst in the channel, for a slot whose window is stored
  function int unsigned add_burst(oc_demod_list list, int unsigned slot);
    oc_demod_burst_truth burst;
    burst        = env.channel.draw_burst(list.carrier, list.sf, slot, list.class_id, window,
                                          Level);
    burst.tid    = tid;
    burst.modcod = 0;
    env.channel.add_burst(burst);
    list.beats.push_back(oc_demod_list::record(tid, slot << list.class_id, 0));
    tid = (tid + 1) % 8192;
    return list.beats.size() - 1;
  endfunction

  function void hold(oc_demod_list list, int unsigned beat);
    list.release_beat   = beat;
    list.release_symbol = 1 << 30;
  endfunction

  // Lets the held beat go so that it is taken in the given cycle, provided
  // the list waits at it and s_list_tready is high. next is the beat held
  // after it, -1 for none.
  task release_at(oc_demod_list list, longint cycle, int next = -1);
    do @(negedge env.sys.clk); while (longint'(env.sys.cycle) < cycle - 1);
    if (next >= 0) list.release_beat = next;
    else list.release_symbol = -1;
  endtask

  task write_window(int unsigned value, output longint taken);
    env.write(RegWindow, value);
    taken  = env.last_write;
    window = value;
  endtask

  // ---------------------------------------------------------------------------
  // Port records
  // ---------------------------------------------------------------------------
  function bit find_record(int unsigned carrier, int unsigned sf, int unsigned slot,
                           output table_record_t record);
    foreach (records[r])
      if (records[r].carrier == carrier && records[r].sf == (sf & 24'hFFFFFF) &&
          records[r].slot == slot) begin
        record = records[r];
        return 1'b1;
      end
    return 1'b0;
  endfunction

  function int unsigned count_groups(int unsigned carrier, int unsigned sf, int unsigned start,
                                     output table_group_t group);
    int unsigned count;
    count = 0;
    foreach (groups[i])
      if (groups[i].carrier == carrier && groups[i].sf == (sf & 24'hFFFFFF) &&
          groups[i].start == start) begin
        group = groups[i];
        count++;
      end
    return count;
  endfunction

  function string record_name(table_record_t record);
    return $sformatf("carrier %0d sf %06h slot %0d (terminal %0d)", record.carrier, record.sf,
                     record.slot, record.tid);
  endfunction

  static function string group_text(table_group_t group);
    return $sformatf("%s/%s with %0d LLR beats", status_name(group.header_status),
                     status_name(group.status), group.llrs);
  endfunction

  // The one group of a record, reported when there is not exactly one
  function bit sole_group(table_record_t record, output table_group_t group);
    int unsigned count;
    count = count_groups(record.carrier, record.sf, record.slot << record.class_id, group);
    if (count != 1)
      tb_error(tb_test_name, $sformatf("%s: %0d groups, want 1", record_name(record), count));
    return count == 1;
  endfunction

  // Cycle of the certain window start of a slot of a record's carrier and
  // superframe, -1 for none
  function longint certain_start(table_record_t record, int unsigned slot);
    foreach (starts[i])
      if (starts[i].era == record.era && starts[i].carrier == record.carrier &&
          starts[i].sf8 == record.sf[7:0] && starts[i].slot == slot && starts[i].certain)
        return starts[i].cycle;
    return -1;
  endfunction

  function void check_groups_known();
    foreach (groups[i]) begin
      table_record_t record;
      if (!find_record(groups[i].carrier, groups[i].sf,
                       groups[i].start >> env.plan.class_of[groups[i].carrier], record))
        tb_error(tb_test_name, $sformatf("carrier %0d sf %06h start %0d: group %s without a record",
                                         groups[i].carrier, groups[i].sf, groups[i].start,
                                         group_text(groups[i])));
      else if (record.tid != groups[i].tid)
        tb_error(tb_test_name, $sformatf("carrier %0d sf %06h start %0d: terminal %0d, the record holds %0d",
                                         groups[i].carrier, groups[i].sf, groups[i].start,
                                         groups[i].tid, record.tid));
    end
  endfunction

endclass

// -----------------------------------------------------------------------------
// Window start repeated in its slot after a WINDOW write
// -----------------------------------------------------------------------------
// Each case has a superframe of its own, one carrier, and a list with one
// record at slot 5. The carrier's first beat is at offset 8 of slot 5, which
// starts the slot's window with W = 8. WINDOW is then written to 4, and the
// carrier's next beat is offset 12 of slot 5: it ends the window with GAP
// and starts slot 5's window again. The carrier goes on to offset 980, or 100
// on class 5. The record is taken before the first start (found), over 200
// cycles after it (LATE) or within 200 cycles of it (either), and always
// before the second start. A skip gives a class-0 carrier only 25 cycles
// between the two starts, so the LATE cases run on class 2, which reaches
// offset 12 through 9 to 11 in 400 cycles, and on class 5. W is set back to
// 8 between cases, and beats of a superframe without lists close the last
// bank.
class oc_demod_test_review4_repeat extends oc_demod_review4_test;

  localparam int unsigned RepeatSlot = 5;
  localparam int unsigned FirstW     = 8;
  localparam int unsigned SecondW    = 4;

  review4_repeat_t cases [$];

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  function void add_case(int unsigned carrier, int unsigned class_id, review4_repeat_e kind,
                         bit stepped, int unsigned delay);
    review4_repeat_t item;
    item.carrier     = carrier;
    item.class_id    = class_id;
    item.kind        = kind;
    item.stepped     = stepped;
    item.delay       = delay;
    item.write_cycle = -1;
    cases.push_back(item);
    use_class(carrier, class_id);
  endfunction

  virtual function void set_defaults();
    int unsigned order[$];
    super.set_defaults();
    window          = FirstW;
    env.plan.window = FirstW;
    axi_delay       = 0;
    first_sf        = 24'h4E0200;
    for (int c = 0; c < Carriers; c++) order.push_back(c);
    order.shuffle();
    add_case(order[0], 0, RepeatFound, 1'b0, 0);
    add_case(order[1], 1, RepeatFound, 1'b0, 0);
    add_case(order[2], 5, RepeatFound, 1'b0, 0);
    add_case(order[3], 2, RepeatLate, 1'b1, urand_range(230, 360));
    add_case(order[4], 5, RepeatLate, 1'b0, urand_range(230, 700));
    add_case(order[5], 0, RepeatMargin, 1'b0, urand_range(2, 20));
    add_case(order[6], 5, RepeatMargin, 1'b0, urand_range(2, 200));
  endfunction

  function int unsigned slot_base();
    return 1024 * RepeatSlot;
  endfunction

  function void plan_case(review4_repeat_t item);
    review4_span_t spans[$];
    int unsigned   carriers[$];
    int unsigned   last;
    last = slot_base() + (item.class_id == 5 ? 100 : BurstStart + BurstSymbols + SecondW);
    if (item.stepped) spans.push_back(span(slot_base() + BurstStart - FirstW, last));
    else begin
      spans.push_back(span(slot_base() + BurstStart - FirstW, slot_base() + BurstStart - FirstW));
      spans.push_back(span(slot_base() + BurstStart - SecondW, last));
    end
    plan_spans(item.carrier, item.sf, spans);
    carriers.push_back(item.carrier);
    silence_others(item.sf, carriers);
  endfunction

  function bit record_in(review4_repeat_t item);
    table_record_t record;
    return find_record(item.carrier, item.sf, RepeatSlot, record);
  endfunction

  // WINDOW goes to 4 between the two starts, once the record is in for a
  // LATE case
  task steer(int unsigned n, oc_demod_list list);
    review4_repeat_t item;
    longint          first;
    longint          taken;
    item = cases[n];
    wait_beat(item.sf, item.carrier, slot_base() + BurstStart - FirstW, first);
    case (item.kind)
      RepeatFound: write_window(SecondW, taken);
      RepeatLate: begin
        release_at(list, first + item.delay);
        while (!record_in(item)) @(posedge env.sys.clk);
        write_window(SecondW, taken);
      end
      default: begin
        fork
          release_at(list, first + item.delay);
          write_window(SecondW, taken);
        join
      end
    endcase
    cases[n].write_cycle = taken;
  endtask

  task run_case(int unsigned n);
    review4_repeat_t item;
    oc_demod_list    list;
    int unsigned     record;
    longint          taken;
    item   = cases[n];
    list   = new_list(item.carrier, item.sf);
    record = add_burst(list, RepeatSlot);
    seal(list);
    if (item.kind != RepeatFound) hold(list, record);
    queue_list(list);
    if (item.kind == RepeatFound) begin
      while (!record_in(item)) @(posedge env.sys.clk);
      repeat (LookupMargin) @(posedge env.sys.clk);
    end else
      while (!header_at.exists(carrier_key(0, item.sf[7:0], item.carrier))) @(posedge env.sys.clk);
    fork
      run_one(item.sf);
      steer(n, list);
    join
    write_window(FirstW, taken);
  endtask

  virtual task body();
    int unsigned close_sf;
    configure();
    fork
      watch();
      watch_beats();
    join_none
    foreach (cases[n]) begin
      cases[n].sf = (first_sf + n) & 24'hFFFFFF;
      plan_case(cases[n]);
    end
    close_sf = (first_sf + cases.size()) & 24'hFFFFFF;
    plan_close(close_sf, used);
    env.samples.current_sf = first_sf;
    foreach (cases[n]) run_case(n);
    run_one(close_sf);
  endtask

  static function string kind_name(review4_repeat_e kind);
    case (kind)
      RepeatFound: return "found";
      RepeatLate:  return "LATE";
      default:     return "either";
    endcase
  endfunction

  // Each case as set up: the write between the two starts, the record on
  // the right side of the first, and before the second
  function void check_case(int unsigned n);
    review4_repeat_t item;
    table_record_t   record;
    table_group_t    group;
    longint          first;
    longint          second;
    longint          after;
    int unsigned     count;
    string           name;
    string           outcome;
    item   = cases[n];
    name   = $sformatf("case %0d (carrier %0d class %0d sf %06h)", n, item.carrier,
                       item.class_id, item.sf);
    first  = beat_cycle(item.sf, item.carrier, slot_base() + BurstStart - FirstW);
    second = beat_cycle(item.sf, item.carrier, slot_base() + BurstStart - SecondW);
    if (first < 0 || second < 0) begin
      tb_error(tb_test_name, $sformatf("%s: no beat at offset %0d or %0d of slot %0d", name,
                                       BurstStart - FirstW, BurstStart - SecondW, RepeatSlot));
      return;
    end
    if (item.write_cycle < first || item.write_cycle >= second)
      tb_error(tb_test_name, $sformatf("%s: WINDOW written in cycle %0d, not between the starts in cycles %0d and %0d",
                                       name, item.write_cycle, first, second));
    if (!find_record(item.carrier, item.sf, RepeatSlot, record)) begin
      tb_error(tb_test_name, $sformatf("%s: record never taken", name));
      return;
    end
    after = record.cycle - first;
    case (item.kind)
      RepeatFound:
        if (after >= 0)
          tb_error(tb_test_name, $sformatf("%s: record taken %0d cycles after the first start, want before",
                                           name, after));
      RepeatLate:
        if (after <= LookupMargin)
          tb_error(tb_test_name, $sformatf("%s: record taken %0d cycles after the first start, want over %0d",
                                           name, after, LookupMargin));
      default:
        if (after < 0 || after > LookupMargin)
          tb_error(tb_test_name, $sformatf("%s: record taken %0d cycles after the first start, want 0 to %0d",
                                           name, after, LookupMargin));
    endcase
    if (record.cycle >= second)
      tb_error(tb_test_name, $sformatf("%s: record taken in cycle %0d, not before the second start in cycle %0d",
                                       name, record.cycle, second));

    count   = count_groups(item.carrier, item.sf, RepeatSlot << item.class_id, group);
    outcome = count == 1 ? group_text(group) : $sformatf("%0d groups", count);
    tb_figure($sformatf("%s_case_%0d", tb_test_name, n),
              $sformatf("class %0d, %s, record %0d cycles after the first start, WINDOW %0d and second start %0d cycles after it: %s",
                        item.class_id, kind_name(item.kind), after, item.write_cycle - first,
                        second - first, outcome));
  endfunction

  virtual function void check();
    foreach (cases[n]) check_case(n);
    check_records();
    check_lists();
  endfunction

endclass

// -----------------------------------------------------------------------------
// LATE record whose pair partner is found
// -----------------------------------------------------------------------------
// Each case has a superframe of its own. Its class-0 carrier sends no beats
// in slots 0 to 3, a few beats of slot 4 from offset 16 - W, and slot 5's
// window whole. Its list, the last of the superframe, holds records at slots
// 4 and 5, now and then records in slots 0 to 3 and after 5, and goes in
// before the superframe up to the slot-4 record. That record is taken 210 to
// 400 cycles after slot 4's start, so it is LATE. The slot-5 record follows
// in the next cycle, at a random point, or 1 to 12 cycles before slot 5's
// start. Up to three lower carriers have lists and send nothing. The next
// superframe closes the bank.
class oc_demod_test_review4_late_pair extends oc_demod_review4_test;

  localparam int unsigned LateSlot   = 4;
  localparam int unsigned FoundSlot  = 5;
  localparam int unsigned Background = 3;

  review4_pair_t cases      [$];
  int unsigned   background [$];
  int unsigned   spare      [$];

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    super.set_defaults();
    superframes = 12;
    first_sf    = 24'h71F0FE;
    for (int c = 0; c < int'(Background); c++) if (chance(70)) background.push_back(c);
    for (int c = Background; c < Carriers; c++) spare.push_back(c);
    spare.shuffle();
    foreach (background[i]) use_class(background[i], urand_range(0, 5));
  endfunction

  function int unsigned period();
    return 25;
  endfunction

  function void draw_case(int unsigned n);
    review4_pair_t item;
    longint        found_start;
    item.carrier    = spare[n % spare.size()];
    item.sf         = (first_sf + n) & 24'hFFFFFF;
    item.timing     = review4_pair_e'((n + urand_range(0, 2)) % 3);
    item.late_delay = urand_range(210, 400);
    item.lead_beats = (item.late_delay + urand_range(20, 300) + period() - 1) / period();
    found_start     = item.lead_beats * period();
    case (item.timing)
      PairNext: item.found_delay = item.late_delay + 1;
      PairEdge: item.found_delay = found_start - urand_range(1, 12);
      default:  item.found_delay = urand_range(item.late_delay + 1, found_start - 1);
    endcase
    if (item.found_delay <= item.late_delay) item.found_delay = item.late_delay + 1;
    cases.push_back(item);
    if (!(item.carrier inside {used})) use_class(item.carrier, 0);
  endfunction

  // Every carrier has a class by now, so that the others are kept silent
  function void plan_case(review4_pair_t item);
    review4_span_t spans[$];
    int unsigned   carriers[$];
    int unsigned   first;
    first = BurstStart - window;
    spans.push_back(span(1024 * LateSlot + first, 1024 * LateSlot + first + item.lead_beats - 1));
    spans.push_back(span(1024 * FoundSlot + first,
                         1024 * FoundSlot + BurstStart + BurstSymbols + window));
    plan_spans(item.carrier, item.sf, spans);
    carriers.push_back(item.carrier);
    silence_others(item.sf, carriers);
  endfunction

  // Lists of the background, then the case's list held at its slot-4 record
  function oc_demod_list case_list(review4_pair_t item, output int unsigned late_beat,
                                   output int unsigned found_beat);
    oc_demod_list list;
    foreach (background[i]) queue_list(random_list(background[i], item.sf, urand_range(0, 3)));
    list = new_list(item.carrier, item.sf);
    for (int unsigned slot = 0; slot < LateSlot; slot++)
      if (chance(25)) void'(add_record(list, slot));
    late_beat  = add_burst(list, LateSlot);
    found_beat = add_burst(list, FoundSlot);
    for (int unsigned slot = FoundSlot + 1; slot < FoundSlot + 9; slot++)
      if (chance(20)) void'(add_record(list, slot));
    seal(list);
    hold(list, late_beat);
    queue_list(list);
    return list;
  endfunction

  task run_case(int unsigned n);
    review4_pair_t item;
    oc_demod_list  list;
    int unsigned   late_beat;
    int unsigned   found_beat;
    longint        late_start;
    item = cases[n];
    list = case_list(item, late_beat, found_beat);
    while (!header_at.exists(carrier_key(0, item.sf[7:0], item.carrier))) @(posedge env.sys.clk);
    fork
      run_one(item.sf);
      begin
        wait_beat(item.sf, item.carrier, 1024 * LateSlot + BurstStart - window, late_start);
        release_at(list, late_start + item.late_delay, found_beat);
        release_at(list, late_start + item.found_delay);
      end
    join
  endtask

  virtual task body();
    int unsigned close_sf;
    configure();
    fork
      watch();
      watch_beats();
    join_none
    for (int unsigned n = 0; n < superframes; n++) draw_case(n);
    foreach (cases[n]) plan_case(cases[n]);
    close_sf = (first_sf + superframes) & 24'hFFFFFF;
    plan_close(close_sf, used);
    env.samples.current_sf = first_sf;
    for (int unsigned n = 0; n < superframes; n++) run_case(n);
    run_one(close_sf);
  endtask

  static function string timing_name(review4_pair_e timing);
    case (timing)
      PairNext: return "next cycle";
      PairEdge: return "just before slot 5's start";
      default:  return "in between";
    endcase
  endfunction

  function void check_case(int unsigned n);
    review4_pair_t item;
    table_record_t late;
    table_record_t found;
    table_group_t  group;
    longint        late_start;
    longint        found_start;
    longint        closed;
    string         name;
    string         late_text;
    string         found_text;
    item        = cases[n];
    name        = $sformatf("case %0d (carrier %0d sf %06h)", n, item.carrier, item.sf);
    late_start  = beat_cycle(item.sf, item.carrier, 1024 * LateSlot + BurstStart - window);
    found_start = beat_cycle(item.sf, item.carrier, 1024 * FoundSlot + BurstStart - window);
    closed      = closed_at.exists(sf_key(0, item.sf[7:0])) ? closed_at[sf_key(0, item.sf[7:0])] : -1;
    if (late_start < 0 || found_start < 0 || closed < 0) begin
      tb_error(tb_test_name, $sformatf("%s: slot 4 start %0d, slot 5 start %0d, close %0d", name,
                                       late_start, found_start, closed));
      return;
    end
    if (!find_record(item.carrier, item.sf, LateSlot, late) ||
        !find_record(item.carrier, item.sf, FoundSlot, found)) begin
      tb_error(tb_test_name, $sformatf("%s: records of slots 4 and 5 not both taken", name));
      return;
    end
    if (late.cycle - late_start <= LookupMargin)
      tb_error(tb_test_name, $sformatf("%s: slot 4 record taken %0d cycles after its start, want over %0d",
                                       name, late.cycle - late_start, LookupMargin));
    if (found.cycle >= found_start)
      tb_error(tb_test_name, $sformatf("%s: slot 5 record taken in cycle %0d, not before its start in cycle %0d",
                                       name, found.cycle, found_start));

    // Slot 4 LATE at once, before the close, and slot 5 found by its lookup
    late_text = "no group";
    if (sole_group(late, group)) begin
      late_text = group_text(group);
      if (group.header_status != StatusLate || group.status != StatusLate || group.llrs != 0)
        tb_error(tb_test_name, $sformatf("%s: slot 4 record taken %0d cycles after its start left as %s, want LATE",
                                         name, late.cycle - late_start, group_text(group)));
      else if (group.cycle >= closed)
        tb_error(tb_test_name, $sformatf("%s: LATE group of slot 4 left in cycle %0d, after the close in cycle %0d",
                                         name, group.cycle, closed));
    end
    found_text = "no group";
    if (sole_group(found, group)) begin
      found_text = group_text(group);
      if (!(group.header_status inside {StatusOk, StatusMissed}) ||
          group.status != group.header_status)
        tb_error(tb_test_name, $sformatf("%s: slot 5 record taken %0d cycles before its start left as %s, want a searched window",
                                         name, found_start - found.cycle, group_text(group)));
    end
    tb_figure($sformatf("%s_case_%0d", tb_test_name, n),
              $sformatf("W %0d, slot 4 record %0d cycles after its start: %s, slot 5 record %0d cycles later (%s), %0d before its start: %s",
                        window, late.cycle - late_start, late_text, found.cycle - late.cycle,
                        timing_name(item.timing), found_start - found.cycle, found_text));
  endfunction

  // Every other record was never looked up and leaves at its bank's close
  function void check_swept();
    int unsigned swept_count;
    swept_count = 0;
    foreach (records[r]) begin
      table_record_t record;
      table_group_t  group;
      longint        closed;
      bit            own;
      record = records[r];
      own    = 1'b0;
      foreach (cases[n])
        if (cases[n].carrier == record.carrier && cases[n].sf == record.sf &&
            record.slot inside {LateSlot, FoundSlot})
          own = 1'b1;
      if (own || !sole_group(record, group)) continue;
      closed = closed_at.exists(sf_key(0, record.sf[7:0])) ? closed_at[sf_key(0, record.sf[7:0])] : -1;
      if (group.header_status != StatusGap || group.status != StatusGap || group.llrs != 0 ||
          closed < 0 || group.cycle < closed)
        tb_error(tb_test_name, $sformatf("%s, never looked up: %s in cycle %0d, want GAP after the close in cycle %0d",
                                         record_name(record), group_text(group), group.cycle,
                                         closed));
      swept_count++;
    end
    tb_figure({tb_test_name, "_swept"}, $sformatf("%0d records left at a bank close", swept_count));
  endfunction

  virtual function void check();
    foreach (cases[n]) check_case(n);
    check_swept();
    check_groups_known();
    check_lists();
  endfunction

endclass

// -----------------------------------------------------------------------------
// Partner slots of the same table address in two superframes
// -----------------------------------------------------------------------------
// A round takes the lists of superframes S and S + 1 back to back before
// either has a beat. Its carriers have the same classes and order in both,
// so each has the same list base. Each carrier's list of S ends with a
// record in one slot of a pair, 2i or 2i + 1, and its list of S + 1 begins
// with a record in the other slot, followed by a few later ones. Round 0 has
// one carrier with S at 2i, round 1 one carrier with S at 2i + 1, and later
// rounds two to six carriers either way. Each carrier sends the beat at
// offset 16 - W of every slot of a superframe, or nothing, at random. No
// group may come out for a slot whose record was in the other superframe.
class oc_demod_test_review4_partner extends oc_demod_review4_test;

  localparam int unsigned Pool     = 12;
  localparam int unsigned MaxExtra = 4;

  int unsigned      rounds = 8;
  int unsigned      pool     [$];
  review4_partner_t partners [$];
  int unsigned      storming;
  int unsigned      silent;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    int unsigned order[$];
    super.set_defaults();
    first_sf = 24'h1A7FFE;
    void'($value$plusargs("ROUNDS=%d", rounds));
    for (int c = 0; c < Carriers; c++) order.push_back(c);
    order.shuffle();
    for (int i = 0; i < int'(Pool); i++) pool.push_back(order[i]);
    pool.sort();
    foreach (pool[i]) use_class(pool[i], urand_range(0, 5));
  endfunction

  function int unsigned draw_pair(int unsigned carrier);
    int unsigned pairs;
    pairs = slots_of(carrier) / 2;
    case (urand_range(0, 4))
      0:       return 0;
      1:       return pairs - 1;
      default: return urand_range(0, pairs - 1);
    endcase
  endfunction

  // Records in count distinct slots of first to last, ascending
  function void add_records(oc_demod_list list, int first, int last, int unsigned count);
    int unsigned slots[$];
    if (last < first) return;
    if (count > last - first + 1) count = last - first + 1;
    while (slots.size() < count) begin
      int unsigned slot;
      slot = urand_range(first, last);
      if (!(slot inside {slots})) slots.push_back(slot);
    end
    slots.sort();
    foreach (slots[i]) void'(add_record(list, slots[i]));
  endfunction

  // A quiet carrier still sends offsets 0 to 3 of slot 0, which start no
  // window, so that every superframe of a round has beats. Were the first
  // superframe without beats, the first beat after reset would be one of
  // S + 1, and whether that closes S's bank is left open.
  function void storm_or_silence(int unsigned carrier, int unsigned sf);
    int unsigned carriers[$];
    if (chance(50)) begin
      storm_all(carrier, sf);
      storming++;
    end else begin
      carriers.push_back(carrier);
      plan_close(sf, carriers);
      silent++;
    end
  endfunction

  function void plan_round(int unsigned r, int unsigned sfs[$]);
    int unsigned      carriers[$];
    int unsigned      count;
    oc_demod_list     later[$];
    review4_partner_t item;
    count    = r < 2 ? 1 : urand_range(2, 6);
    carriers = pool;
    carriers.shuffle();
    while (carriers.size() > count) void'(carriers.pop_back());
    carriers.sort();

    foreach (carriers[i]) begin
      oc_demod_list first_list;
      oc_demod_list second_list;
      item.carrier  = carriers[i];
      item.class_id = env.plan.class_of[carriers[i]];
      item.sf       = sfs[0];
      item.pair     = draw_pair(carriers[i]);
      item.reverse  = r == 0 ? 1'b0 : r == 1 ? 1'b1 : chance(50);
      partners.push_back(item);

      first_list = new_list(item.carrier, sfs[0]);
      add_records(first_list, 0, 2 * int'(item.pair) - 1, urand_range(0, MaxExtra));
      void'(add_record(first_list, 2 * item.pair + item.reverse));
      seal(first_list);
      queue_list(first_list);

      second_list = new_list(item.carrier, sfs[1]);
      void'(add_record(second_list, 2 * item.pair + !item.reverse));
      add_records(second_list, 2 * item.pair + 2, slots_of(item.carrier) - 1,
                  urand_range(0, MaxExtra));
      seal(second_list);
      later.push_back(second_list);
    end
    foreach (later[i]) queue_list(later[i]);

    foreach (sfs[n]) begin
      foreach (carriers[i]) storm_or_silence(carriers[i], sfs[n]);
      silence_others(sfs[n], carriers);
    end
  endfunction

  virtual task body();
    int unsigned close_sf;
    configure();
    fork
      watch();
    join_none
    env.samples.current_sf = first_sf;
    for (int unsigned r = 0; r < rounds; r++) begin
      int unsigned sfs[$];
      sfs.push_back((first_sf + 2 * r) & 24'hFFFFFF);
      sfs.push_back((first_sf + 2 * r + 1) & 24'hFFFFFF);
      plan_round(r, sfs);
      run_each(sfs);
    end
    close_sf = (first_sf + 2 * rounds) & 24'hFFFFFF;
    plan_close(close_sf, pool);
    run_one(close_sf);
  endtask

  // A group in the other superframe's slot of the pair carries the record
  // of the wrong list
  function void check_partner(review4_partner_t item);
    int unsigned  own_slot;
    int unsigned  other_slot;
    int unsigned  next_sf;
    table_group_t group;
    own_slot   = 2 * item.pair + item.reverse;
    other_slot = 2 * item.pair + !item.reverse;
    next_sf    = (item.sf + 1) & 24'hFFFFFF;
    if (count_groups(item.carrier, next_sf, own_slot << item.class_id, group) != 0)
      tb_error(tb_test_name, $sformatf("carrier %0d sf %06h slot %0d: group %s (terminal %0d), but only the list of sf %06h has a record there",
                                       item.carrier, next_sf, own_slot, group_text(group),
                                       group.tid, item.sf));
    if (count_groups(item.carrier, item.sf, other_slot << item.class_id, group) != 0)
      tb_error(tb_test_name, $sformatf("carrier %0d sf %06h slot %0d: group %s (terminal %0d), but only the list of sf %06h has a record there",
                                       item.carrier, item.sf, other_slot, group_text(group),
                                       group.tid, next_sf));
  endfunction

  virtual function void check();
    int unsigned reversed;
    reversed = 0;
    foreach (partners[i]) begin
      check_partner(partners[i]);
      if (partners[i].reverse) reversed++;
    end
    tb_figure({tb_test_name, "_plan"},
              $sformatf("W %0d, %0d rounds, %0d partner pairs (%0d with S at 2i + 1), %0d superframes of a carrier stormed, %0d silent",
                        window, rounds, partners.size(), reversed, storming, silent));
    check_records();
    check_lists();
  endfunction

endclass

// -----------------------------------------------------------------------------
// Records taken from 12 cycles before to 12 after their window start
// -----------------------------------------------------------------------------
// Carrier 0 (class 0) has a list of a few records taken before each
// superframe. Carriers 1 to 4 (two of class 0, one of class 1 and one of
// class 5, in a random order) have their lists taken during it, each over a
// band of its own. Every carrier sends the beat at offset 16 - W of each of
// its slots. In a band, the slots of a pair hold records in both, in either
// or in none, and each record is let go at a delay from its slot's start
// that steps through -12 to 12 cycles, record by record. A record of slot
// 2i + 1 is now and then timed from the start of slot 2i instead, with a
// sweep of its own, so that its pair write meets the lookup of its partner.
// The first record of a band leaves a cycle per slot before it for the
// empty slots to be written, and gaps between the bands leave room for
// those after the last.
//
// A record goes a cycle or more behind its moment whenever s_list_tready is
// low then, which the datasheet allows, so the delays reached are reported
// and only a sweep that reached none before or none after the start fails.
class oc_demod_test_review4_collide extends oc_demod_review4_test;

  localparam int          Reach      = 12;
  localparam longint      BandStart  = 150;
  localparam longint      BandGap    = 350;
  localparam longint      HeaderRoom = 40;

  // The partner sweep starts two cycles early, because a record just behind
  // the one of slot 2i - 1 tends to be taken a cycle or two late
  localparam int          PartnerEarly = -Reach - 2;

  int unsigned gated_classes [$] = '{0, 0, 1, 5};
  int          sweep;
  int          partner_sweep;
  int unsigned hits          [2 * Reach + 1];
  int unsigned late_hits     [2 * Reach + 1];
  int unsigned partner_hits  [2 * Reach + 1];
  int unsigned partner_late  [2 * Reach + 1];

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    super.set_defaults();
    superframes = 20;
    first_sf    = 24'h6D2000;
    gated_classes.shuffle();
    use_carrier(0, 0);
    foreach (gated_classes[i]) use_carrier(1 + i, gated_classes[i]);
    sweep         = int'(urand_range(0, 2 * Reach)) - Reach;
    partner_sweep = int'(urand_range(0, 2 * Reach)) - Reach;
  endfunction

  function longint band_length(int unsigned class_id);
    longint length;
    length = class_id == 5 ? 1700 : 1400;
    return length * urand_range(90, 110) / 100;
  endfunction

  static function int step(ref int cursor, input int first = -Reach);
    int delta;
    delta  = cursor;
    cursor = cursor >= Reach ? first : cursor + 1;
    return delta;
  endfunction

  // Header at band_first, records of the pairs whose starts lie in the band
  function oc_demod_table_gate sweep_list(oc_demod_table_storm storm, longint band_first,
                                          longint band_last);
    oc_demod_table_gate gate;
    oc_demod_list       list;
    list      = new_list(storm.carrier, storm.sf);
    gate      = new();
    gate.list = list;
    gate.add(0, band_first);
    for (int unsigned pair = 0; pair < storm.kinds.size() / 2; pair++) begin
      int unsigned pick;
      bit          done;
      if (storm.start_offset(2 * pair) < band_first + HeaderRoom + 2 * pair) continue;
      pick = urand_range(0, 9);
      done = 1'b0;
      for (int unsigned half = 0; half < 2; half++) begin
        int unsigned slot;
        longint      offset;
        slot = 2 * pair + half;
        if (!(pick <= 3 || (half == 0 && pick inside {4, 5}) || (half == 1 && pick inside {6, 7, 8})))
          continue;
        if (half == 1 && chance(pick <= 3 ? 30 : 70))
          offset = storm.start_offset(2 * pair) + step(partner_sweep, PartnerEarly);
        else
          offset = storm.start_offset(slot) + step(sweep);
        if (offset > band_last) begin
          done = 1'b1;
          break;
        end
        gate.add(add_record(list, slot), offset);
      end
      if (done) break;
    end
    seal(list);
    list.release_beat   = 0;
    list.release_symbol = 1 << 30;
    gates.push_back(gate);
    return gate;
  endfunction

  function void plan_superframe(int unsigned sf);
    longint band;
    storm_all(0, sf);
    queue_list(random_list(0, sf, urand_range(0, 6)));
    band = BandStart;
    foreach (gated_classes[i]) begin
      oc_demod_table_gate gate;
      longint             length;
      storm_all(1 + i, sf);
      length = band_length(gated_classes[i]);
      gate   = sweep_list(storms[carrier_key(0, sf[7:0], 1 + i)], band, band + length);
      queue_list(gate.list);
      band += length + BandGap;
    end
  endfunction

  // Each gated beat is let go for the cycle of its moment, list by list
  task run_sweeps();
    foreach (gates[g]) begin
      oc_demod_table_gate gate;
      longint             key;
      gate = gates[g];
      key  = carrier_key(0, gate.list.sf[7:0], gate.list.carrier);
      while (!first_beat.exists(key)) @(posedge env.sys.clk);
      foreach (gate.beats[i])
        release_at(gate.list, first_beat[key] + gate.offsets[i],
                   i + 1 < gate.beats.size() ? int'(gate.beats[i+1]) : -1);
    end
  endtask

  virtual task body();
    int unsigned carriers[$];
    configure();
    fork
      watch();
    join_none
    for (int c = 0; c <= gated_classes.size(); c++) carriers.push_back(c);
    env.samples.current_sf = first_sf;
    for (int unsigned n = 0; n < superframes; n++) begin
      numbers.push_back((first_sf + n) & 24'hFFFFFF);
      plan_superframe(numbers[n]);
    end
    numbers.push_back((first_sf + superframes) & 24'hFFFFFF);
    plan_close(numbers[$], carriers);

    fork
      run_sweeps();
    join_none
    while (!background_in() && env.sys.rst_n) @(posedge env.sys.clk);
    env.samples.start(numbers);
    @(posedge env.sys.clk);
    while ((env.samples.busy() || env.lists.busy()) && env.sys.rst_n) @(posedge env.sys.clk);
  endtask

  function bit background_in();
    foreach (planned[i])
      if (planned[i].sf == first_sf && planned[i].carrier == 0 && planned[i].taken_cycle < 0)
        return 1'b0;
    return 1'b1;
  endfunction

  // Records by their delay from their own slot's start and, for slot
  // 2i + 1, from that of slot 2i, with how many of them left as LATE
  function void count_delays();
    foreach (records[r]) begin
      table_group_t group;
      longint       own;
      longint       partner;
      bit           late;
      own     = certain_start(records[r], records[r].slot);
      partner = records[r].slot % 2 == 1 ? certain_start(records[r], records[r].slot - 1) : -1;
      late    = count_groups(records[r].carrier, records[r].sf,
                             records[r].slot << records[r].class_id, group) == 1 &&
                group.header_status == StatusLate;
      if (own >= 0 && records[r].cycle - own >= -Reach && records[r].cycle - own <= Reach) begin
        hits[records[r].cycle-own+Reach]++;
        if (late) late_hits[records[r].cycle-own+Reach]++;
      end
      if (partner >= 0 && records[r].cycle - partner >= -Reach &&
          records[r].cycle - partner <= Reach) begin
        partner_hits[records[r].cycle-partner+Reach]++;
        if (late) partner_late[records[r].cycle-partner+Reach]++;
      end
    end
  endfunction

  static function int unsigned reached(int unsigned counts[2 * Reach + 1], int first, int last);
    int unsigned total;
    total = 0;
    for (int d = first; d <= last; d++) if (counts[d+Reach] != 0) total++;
    return total;
  endfunction

  static function string missed_text(int unsigned counts[2 * Reach + 1]);
    string text;
    text = "";
    for (int d = -Reach; d <= Reach; d++)
      if (counts[d+Reach] == 0) text = {text, text == "" ? "" : " ", $sformatf("%0d", d)};
    return text == "" ? "none" : text;
  endfunction

  function string delay_text(int unsigned counts[2 * Reach + 1],
                             int unsigned lates[2 * Reach + 1]);
    string text;
    text = "";
    for (int d = -Reach; d <= Reach; d++)
      text = {text, d == -Reach ? "" : " ", $sformatf("%0d:%0d/%0d", d, counts[d+Reach],
                                                      lates[d+Reach])};
    return text;
  endfunction

  virtual function void check();
    string order;
    count_delays();
    order = "";
    foreach (gated_classes[i]) order = {order, $sformatf("%0d", gated_classes[i])};
    tb_figure({tb_test_name, "_plan"}, $sformatf("W %0d, %0d superframes, classes of carriers 1 to 4: %s",
                                                 window, superframes, order));
    tb_figure({tb_test_name, "_own_delays"},
              {"delay:records/LATE ", delay_text(hits, late_hits)});
    tb_figure({tb_test_name, "_partner_delays"},
              {"delay:records/LATE ", delay_text(partner_hits, partner_late)});
    tb_figure({tb_test_name, "_delays_missed"},
              $sformatf("own start: %s, start of slot 2i: %s", missed_text(hits),
                        missed_text(partner_hits)));
    if (reached(hits, -Reach, -1) == 0 || reached(hits, 1, Reach) == 0)
      tb_error(tb_test_name, "no record taken within 12 cycles before or after its own window start");
    if (reached(partner_hits, -Reach, -1) == 0 || reached(partner_hits, 1, Reach) == 0)
      tb_error(tb_test_name, "no record of slot 2i + 1 taken within 12 cycles before or after the start of slot 2i");
    check_records();
    check_lists();
  endfunction

endclass
