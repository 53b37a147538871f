// =============================================================================
// oc_demod_tests_pool.svh : window starts that reuse, cut and meet pool entries
// =============================================================================

// -----------------------------------------------------------------------------
// Common setup
// -----------------------------------------------------------------------------
// Carriers send stretches of symbol indices at their class rate, and a skip
// takes no time. Every carrier of a class is due in the same cycle, so
// carrier c sends one cycle after the carrier of its class before it. One
// beat of the next superframe on every carrier closes the bank.
class oc_demod_pool_test extends oc_demod_test;

  localparam int unsigned LatencyBound = 4096;
  localparam int unsigned Window       = 8;
  localparam real         Level        = 25.0;

  typedef struct {
    int unsigned first;
    int unsigned last;
  } stretch_t;

  typedef struct {
    int unsigned slot;
    bit          fixed_timing;
    real         timing;
    bit          present;
  } record_t;

  int unsigned  used      [$];
  stretch_t     stretches [Carriers][$];
  record_t      records   [Carriers][$];
  int unsigned  tid;
  longint       last_beat [Carriers][int unsigned];

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.span_slots           = 320;
    env.samples.short_superframes = 1'b1;
    env.samples.aligned           = 1'b1;
    first_sf                      = 24'h0E4000;
    list_gap                      = 0;
  endfunction

  virtual task configure();
    env.set_window(Window);
    env.set_modcod(0, 0, modcod_word(0, 12));
    env.write(RegBank0Epoch, 32'h8000_0000);
  endtask

  // ---------------------------------------------------------------------------
  // Input
  // ---------------------------------------------------------------------------
  function void use_carrier(int unsigned carrier, int unsigned class_id);
    env.plan.class_of[carrier] = class_id;
    env.channel.set_level(carrier, Level);
    used.push_back(carrier);
  endfunction

  function int unsigned class_of(int unsigned carrier);
    return env.plan.class_of[carrier];
  endfunction

  // Offsets first to last from the start of a slot, where last may pass the
  // slot's end
  function void send(int unsigned carrier, int unsigned slot, int unsigned first,
                     int unsigned last);
    stretches[carrier].push_back('{1024 * slot + first, 1024 * slot + last});
  endfunction

  function void whole(int unsigned carrier, int unsigned slot);
    send(carrier, slot, 16 - Window, 976 + Window);
  endfunction

  // A burst without timing or frequency offset
  function void record_slot(int unsigned carrier, int unsigned slot, bit present = 1'b1);
    records[carrier].push_back('{slot, 1'b1, 0.0, present});
  endfunction

  // A burst with its offsets drawn inside the window
  function void record_drawn(int unsigned carrier, int unsigned slot);
    records[carrier].push_back('{slot, 1'b0, 0.0, 1'b1});
  endfunction

  function oc_demod_list carrier_list(int unsigned carrier);
    oc_demod_list list;
    list          = new();
    list.carrier  = carrier;
    list.sf       = first_sf;
    list.epoch    = 0;
    list.class_id = class_of(carrier);
    list.beats.push_back(oc_demod_list::header(first_sf, 0, list.class_id,
                                               records[carrier].size()));
    foreach (records[carrier][i]) begin
      oc_demod_burst_truth burst;
      record_t             item;
      item  = records[carrier][i];
      burst = env.channel.draw_burst(carrier, first_sf, item.slot, list.class_id, Window, Level);
      if (item.fixed_timing) begin
        burst.timing = item.timing;
        burst.freq   = 0.0;
      end
      burst.present = item.present;
      burst.tid     = tid++;
      burst.modcod  = 0;
      env.channel.add_burst(burst);
      list.beats.push_back(oc_demod_list::record(burst.tid, item.slot << list.class_id, 0));
    end
    return list;
  endfunction

  function void plan_beats(int unsigned carrier);
    int unsigned end_symbol;
    int unsigned symbol;
    end_symbol = env.plan.span_symbols(carrier);
    symbol     = 0;
    foreach (stretches[carrier][i]) begin
      env.samples.add_fault(carrier, first_sf, symbol, FaultLeap, stretches[carrier][i].first);
      symbol = stretches[carrier][i].last + 1;
    end
    env.samples.add_fault(carrier, first_sf, symbol, FaultLeap, end_symbol);
    env.samples.add_fault(carrier, first_sf + 1, 1, FaultLeap, end_symbol);
  endfunction

  // Cycle of each carrier's last window beat in each slot
  task watch_beats();
    forever begin
      logic [TuserW-1:0] user;
      int unsigned       offset;
      @(posedge env.sys.clk);
      user   = env.sample_vif.tuser;
      offset = user[32:14] % 1024;
      if (env.sample_vif.tvalid && env.sample_vif.tready && user[13:6] == first_sf[7:0] &&
          offset >= 16 - Window && offset <= 976 + Window)
        last_beat[user[5:0]][user[32:14] / 1024] = longint'(env.sys.cycle);
    end
  endtask

  // The samples start once every list is in
  task run_traffic();
    int unsigned numbers[$];
    int unsigned sent_before;
    used.sort();
    configure();
    sent_before = env.lists.lists;
    foreach (used[i]) begin
      env.lists.add(carrier_list(used[i]));
      plan_beats(used[i]);
    end
    numbers                = '{first_sf, first_sf + 1};
    env.samples.current_sf = first_sf;
    while (env.sys.rst_n && env.lists.lists - sent_before < used.size()) @(posedge env.sys.clk);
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

  // Slots of a carrier's groups in the order they left, LATE ones apart
  function void expect_order(int unsigned carrier, int unsigned want[$]);
    int unsigned seen[$];
    bit          same;
    foreach (env.measure.outcomes[i])
      if (env.measure.outcomes[i].carrier == carrier && env.measure.outcomes[i].sf == first_sf &&
          env.measure.outcomes[i].header_status != StatusLate)
        seen.push_back(env.measure.outcomes[i].start >> class_of(carrier));
    same = seen.size() == want.size();
    foreach (want[i]) if (same && seen[i] != want[i]) same = 1'b0;
    tb_figure($sformatf("%s_carrier_%0d_order", tb_test_name, carrier), slot_text(seen));
    if (!same)
      tb_error(tb_test_name, $sformatf("carrier %0d: slots left in the order %s, want %s", carrier,
                                       slot_text(seen), slot_text(want)));
  endfunction

  function void expect_record_order(int unsigned carrier);
    int unsigned want[$];
    foreach (records[carrier][i]) want.push_back(records[carrier][i].slot);
    expect_order(carrier, want);
  endfunction

  function bit find_slot(int unsigned carrier, int unsigned slot,
                         output oc_demod_outcome_t outcome);
    return env.measure.find_outcome(carrier, first_sf, slot << class_of(carrier), outcome);
  endfunction

  // A negative llrs takes any count
  function void expect_slot(int unsigned carrier, int unsigned slot, int unsigned header,
                            int unsigned status, int llrs, output oc_demod_outcome_t outcome);
    if (!find_slot(carrier, slot, outcome)) begin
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

  function void expect_searched(int unsigned carrier, int unsigned slot);
    oc_demod_outcome_t outcome;
    expect_slot(carrier, slot, StatusOk, StatusOk, DataSymbols, outcome);
  endfunction

  function void expect_no_group(int unsigned carrier, int unsigned slot);
    oc_demod_outcome_t outcome;
    if (find_slot(carrier, slot, outcome))
      tb_error(tb_test_name, $sformatf("carrier %0d slot %0d: group with trailer %s, want none",
                                       carrier, slot, status_name(outcome.status)));
  endfunction

  // Data symbols whose interpolation taps all lie in beats up to the last
  // offset, for a burst with this timing field
  static function int unsigned kept_symbols(int timing, int unsigned last_offset);
    int t0;
    int kept;
    t0   = 512 + timing;
    kept = 0;
    for (int d = 0; d < int'(DataSymbols); d++) begin
      int symbol;
      int position;
      symbol   = 64 + 64 * (d / 56) + 8 + d % 56;
      position = (t0 >> 4) + 2 * symbol;
      if ((position + 2) >> 1 > int'(last_offset)) break;
      kept++;
    end
    return kept;
  endfunction

  // A detected burst whose window was cut after its last stored offset keeps
  // exactly the LLRs that the stored beats allow
  function void expect_cut(int unsigned carrier, int unsigned slot, int unsigned last_offset);
    oc_demod_outcome_t outcome;
    int unsigned       kept;
    if (!find_slot(carrier, slot, outcome)) begin
      tb_error(tb_test_name, $sformatf("carrier %0d: no group for slot %0d", carrier, slot));
      return;
    end
    kept = outcome.header_status == StatusOk ? kept_symbols(outcome.timing, last_offset) : 0;
    tb_note(1, tb_test_name, $sformatf("carrier %0d slot %0d: timing %0d, %0d of %0d LLR beats",
                                       carrier, slot, outcome.timing, outcome.written, kept));
    if (outcome.status != StatusGap || outcome.written != kept)
      tb_error(tb_test_name, $sformatf(
               "carrier %0d slot %0d: trailer %s, %0d LLR beats at timing %0d, want GAP and %0d",
               carrier, slot, status_name(outcome.status), outcome.written, outcome.timing, kept));
  endfunction

  // Every group leaves within 4,096 cycles of its window's last beat
  function void expect_latency();
    foreach (env.measure.outcomes[i]) begin
      oc_demod_outcome_t outcome;
      int unsigned       slot;
      outcome = env.measure.outcomes[i];
      slot    = outcome.start >> class_of(outcome.carrier);
      if (outcome.sf != first_sf || outcome.header_status == StatusLate ||
          !last_beat[outcome.carrier].exists(slot))
        continue;
      if (outcome.cycle - last_beat[outcome.carrier][slot] > longint'(LatencyBound))
        tb_error(tb_test_name, $sformatf(
                 "carrier %0d slot %0d: trailer %0d cycles after the window's last beat, over %0d",
                 outcome.carrier, slot, outcome.cycle - last_beat[outcome.carrier][slot],
                 LatencyBound));
    end
  endfunction

  // Every group compared with the model, one per record
  function void expect_model();
    int unsigned want;
    want = 0;
    foreach (used[i]) want += records[used[i]].size();
    if (env.measure.groups != want || env.scoreboard.groups_matched != want ||
        env.scoreboard.groups_relaxed != 0)
      tb_error(tb_test_name, $sformatf("%0d groups, %0d compared (%0d relaxed), want %0d",
                                       env.measure.groups, env.scoreboard.groups_matched,
                                       env.scoreboard.groups_relaxed, want));
  endfunction

endclass

// -----------------------------------------------------------------------------
// Twelve class-0 carriers behind a queued region
// -----------------------------------------------------------------------------
// On carriers 0 to 11 the window of slot 10 runs from offset 8 to 88 and is
// cut by the beat at offset 8 of slot 11, so twelve UW regions are queued
// within twelve cycles. Carriers 0 to 9 then send slot 11 whole. Carriers 10
// and 11 send slot 11 at offsets 8 and 9, slot 12 at offsets 8 to 16 and
// slot 13 whole, so slots 12 and 13 start while slot 10's region waits.
class oc_demod_pool_busy_test extends oc_demod_pool_test;

  localparam int unsigned Busy = 12;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  function void plan_busy();
    for (int unsigned c = 0; c < Busy; c++) begin
      use_carrier(c, 0);
      send(c, 10, 8, 88);
      if (c < 10) begin
        whole(c, 11);
        record_slot(c, 10);
        record_slot(c, 11);
      end else begin
        send(c, 11, 8, 9);
        send(c, 12, 8, 16);
        whole(c, 13);
        for (int unsigned slot = 10; slot <= 13; slot++) record_slot(c, slot);
      end
    end
  endfunction

  function void check_busy(int silent = -1);
    oc_demod_outcome_t outcome;
    for (int unsigned c = 0; c < Busy; c++) begin
      expect_record_order(c);
      if (int'(c) != silent) expect_cut(c, 10, 88);
    end
    for (int unsigned c = 0; c < 10; c++) expect_searched(c, 11);
    for (int unsigned c = 10; c < Busy; c++) begin
      expect_slot(c, 11, StatusGap, StatusGap, 0, outcome);
      expect_slot(c, 12, StatusGap, StatusGap, 0, outcome);
      expect_searched(c, 13);
    end
  endfunction

endclass

// -----------------------------------------------------------------------------
// Freed entry reused while an old window's fields would be written into it
// -----------------------------------------------------------------------------
// The busy input, with carrier 12 of class 1 sending one cycle after carrier
// 11. Carrier 12's list holds slot 10 only. It sends slot 10 at offsets 8 to
// 88, so that its slot-11 start is the thirteenth lookup after the cut, then
// 3 to 9 beats of slot 11 (a miss) and slot 12 whole. Its slot-12 start
// comes 150 to 450 cycles after the cut, after carriers 10 and 11 have
// started slot 13 and before their slot 12 can leave. Class 1 keeps the
// burst table within 4,096 slots. Class 0 starts 2,013 cycles after class
// 1, so that the two classes' slot-11 starts meet.
class oc_demod_test_pool_reuse extends oc_demod_pool_busy_test;

  localparam int unsigned Late = 12;

  int unsigned miss_beats;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    super.set_defaults();
    miss_beats = urand_range(3, 9);
    void'($value$plusargs("MISS_BEATS=%d", miss_beats));
    env.samples.class_delay[0] = 2013;
    env.samples.class_delay[1] = 0;
  endfunction

  virtual task body();
    plan_busy();
    use_carrier(Late, 1);
    send(Late, 10, 8, 88);
    send(Late, 11, 8, 8 + miss_beats - 1);
    whole(Late, 12);
    record_slot(Late, 10);
    run_traffic();
  endtask

  virtual function void check();
    tb_figure("pool_reuse_slot_12_start", $sformatf("%0d cycles after carrier 12's slot-11 start",
                                                    50 * miss_beats));
    check_busy();
    expect_cut(Late, 10, 88);
    expect_record_order(Late);
    expect_no_group(Late, 11);
    expect_no_group(Late, 12);
    expect_latency();
    expect_model();
  endfunction

endclass

// -----------------------------------------------------------------------------
// Cut of a head that is still the open window
// -----------------------------------------------------------------------------
// The busy input, with slot 10's bursts a quarter symbol or less early on
// even carriers and late on odd ones. Every slot-10 window is the carrier's
// head and open when the slot-11 start cuts it after offset 88, so data
// symbol 0 has its taps in stored beats only when the burst is early. Slot
// 10 must end with GAP and exactly the LLR beats its own beats allow.
class oc_demod_test_pool_head_cut extends oc_demod_pool_busy_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual task body();
    plan_busy();
    for (int unsigned c = 0; c < Busy; c++) begin
      real timing;
      timing = uniform_range(0.06, 0.25);
      if (c % 2 == 0) timing = -timing;
      records[c][0].timing = timing;
    end
    run_traffic();
  endtask

  virtual function void check();
    int unsigned kept;
    kept = 0;
    check_busy();
    for (int unsigned c = 0; c < Busy; c++) begin
      oc_demod_outcome_t outcome;
      if (find_slot(c, 10, outcome)) kept += outcome.written;
    end
    tb_figure("pool_head_cut_slot_10_llrs", $sformatf("%0d over %0d carriers", kept, Busy));
    expect_latency();
    expect_model();
  endfunction

endclass

// -----------------------------------------------------------------------------
// Undetected UW decided after its window was cut
// -----------------------------------------------------------------------------
// The busy input, with carrier 11 sending noise only in slot 10. Its region
// is the last of twelve completed within twelve cycles, so the MISSED
// result can come after the cut and after slot 13 has started. Slot 10
// ends with GAP or MISSED, whichever the block finds first, in both its
// header and trailer. The result belongs to slot 10 alone, and slot 13 must
// be detected with every LLR beat.
class oc_demod_test_pool_late_miss extends oc_demod_pool_busy_test;

  localparam int unsigned Silent = 11;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual task body();
    plan_busy();
    records[Silent][0].present = 1'b0;
    run_traffic();
  endtask

  virtual function void check();
    oc_demod_outcome_t outcome;
    check_busy(Silent);
    if (find_slot(Silent, 10, outcome)) begin
      tb_figure("pool_late_miss_slot_10", $sformatf("header %s, trailer %s",
                                                    status_name(outcome.header_status),
                                                    status_name(outcome.status)));
      if (!(outcome.status inside {StatusGap, StatusMissed}) ||
          outcome.header_status != outcome.status || outcome.written != 0)
        tb_error(tb_test_name, $sformatf(
                 "carrier %0d slot 10: header %s, trailer %s, %0d LLR beats, want %s",
                 Silent, status_name(outcome.header_status), status_name(outcome.status),
                 outcome.written, "GAP or MISSED in both and none"));
    end else tb_error(tb_test_name, $sformatf("carrier %0d: no group for slot 10", Silent));
    expect_searched(Silent, 13);
    expect_latency();
    expect_model();
  endfunction

endclass

// -----------------------------------------------------------------------------
// Whole slot without a record between two bursts
// -----------------------------------------------------------------------------
// Carriers 0 to 3 (class 0) and 4 (class 1) have records for slots 10 and 12
// but not 11 and send slots 10 to 12 whole. Carriers 0, 1 and 4 send every
// symbol from the start of slot 10's window to the end of slot 12's, and
// carriers 2 and 3 only the window beats. Slot 11's beats are not stored, so
// slot 12 must be found and tracked without an overrun.
class oc_demod_test_pool_no_record extends oc_demod_pool_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual task body();
    for (int unsigned c = 0; c <= 4; c++) begin
      use_carrier(c, c == 4 ? 1 : 0);
      if (c == 2 || c == 3)
        for (int unsigned slot = 10; slot <= 12; slot++) whole(c, slot);
      else send(c, 10, 16 - Window, 2 * 1024 + 976 + Window);
      record_drawn(c, 10);
      record_drawn(c, 12);
    end
    run_traffic();
  endtask

  virtual function void check();
    for (int unsigned c = 0; c <= 4; c++) begin
      expect_record_order(c);
      expect_searched(c, 10);
      expect_no_group(c, 11);
      expect_searched(c, 12);
    end
    expect_latency();
    expect_model();
  endfunction

endclass

// -----------------------------------------------------------------------------
// Miss answer in the cycle of the carrier's next window start
// -----------------------------------------------------------------------------
// Carrier 11 (class 0) sends in each of ten rounds the beat at offset 8 of a
// slot without a record, then that of the next slot, which has one, and that
// slot whole. Just before its first beat, N other carriers start a window
// without a record: class-0 carriers 10, 9 and down in the cycles before it,
// and once those are used up, class-5 carriers 24, 23 and down in the
// cycles before theirs. N starts at +STARTS (4 to 14 if not given) and grows
// by one each round, so the miss answer lands in the cycle of the next start
// in one round for any lookup time within reach. Other carriers fill their
// rounds with beats outside any window start. A round is 992 class-0
// periods, 31 class-5 periods, and the class-5 carriers are due 12 cycles
// after the class-0 ones.
class oc_demod_test_pool_meet extends oc_demod_pool_test;

  localparam int unsigned Target     = 11;
  localparam int unsigned SlowFirst  = 12;
  localparam int unsigned SlowCount  = 13;
  localparam int unsigned Rounds     = 10;
  localparam int unsigned RoundBeats = 992;
  localparam int unsigned FirstSlot  = 10;

  int unsigned first_starts;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    super.set_defaults();
    first_starts = urand_range(4, 14);
    void'($value$plusargs("STARTS=%d", first_starts));
    if (first_starts + Rounds - 1 > Target + SlowCount)
      first_starts = Target + SlowCount - Rounds + 1;
    env.samples.class_delay[0] = 0;
    env.samples.class_delay[5] = 12;
  endfunction

  function int unsigned starts(int unsigned round);
    return first_starts + round;
  endfunction

  // Slot of the target's start without a record in a round
  function int unsigned empty_slot(int unsigned round);
    return FirstSlot + 2 * round;
  endfunction

  virtual task body();
    // Class-0 beat ahead of the first round
    for (int unsigned c = 0; c <= Target; c++) begin
      use_carrier(c, 0);
      send(c, 5, 500, 500);
    end
    for (int unsigned c = SlowFirst; c < SlowFirst + SlowCount; c++) use_carrier(c, 5);

    for (int unsigned round = 0; round < Rounds; round++) begin
      int unsigned slot;
      int unsigned fast;
      int unsigned slow;
      slot = empty_slot(round);
      fast = starts(round) < Target ? starts(round) : Target;
      slow = starts(round) - fast;

      send(Target, slot, 8, 8);
      send(Target, slot + 1, 8, 8 + RoundBeats - 2);
      record_drawn(Target, slot + 1);

      for (int unsigned c = 0; c < Target; c++)
        if (c >= Target - fast) send(c, slot, 8, 8 + RoundBeats - 1);
        else send(c, slot, 30, 30 + RoundBeats - 1);
      for (int unsigned c = SlowFirst; c < SlowFirst + SlowCount; c++)
        if (c >= SlowFirst + SlowCount - slow) send(c, round, 8, 38);
        else send(c, round, 100, 130);
    end
    run_traffic();
  endtask

  virtual function void check();
    tb_figure("pool_meet_starts", $sformatf("%0d to %0d starts ahead of the target's",
                                            starts(0), starts(Rounds - 1)));
    expect_record_order(Target);
    for (int unsigned round = 0; round < Rounds; round++) begin
      expect_no_group(Target, empty_slot(round));
      expect_searched(Target, empty_slot(round) + 1);
    end
    expect_latency();
    expect_model();
  endfunction

endclass
