// =============================================================================
// oc_demod_tests_rate.svh : window starts at the full input rate
// =============================================================================

// -----------------------------------------------------------------------------
// Common setup
// -----------------------------------------------------------------------------
// Grid load: carriers 0 to 11 of class 0, 12 of class 1, 13 of class 2 and 14
// of class 5, 4,090 table slots. In a storm a carrier sends only the beat at
// offset 16 - W of each slot at its class rate, so that every beat cuts the
// carrier's last window and starts the next. The whole grid then starts 0.511
// windows a cycle. Slot j of carrier c has a record when j mod 3 = c mod 3.
// The carriers start at random phases of their class period.
//
// One beat of the next superframe on every carrier cuts its last window and
// closes the bank. These beats come at least CloseDelay cycles after the last
// beat of the storm, so that every lookup has reached the table by the close
// and no record may leave from it.
class oc_demod_rate_test extends oc_demod_pool_test;

  localparam int unsigned GridCarriers = 15;
  localparam int unsigned ListErrors   = 11;
  localparam int unsigned ShownFaults  = 4;
  localparam int unsigned CloseDelay   = 400;
  localparam int unsigned LookupBound  = 200;

  int unsigned grid_class [GridCarriers] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 2, 5};

  // Storm slots per carrier and the storm as it went in
  int unsigned storm_slots[Carriers];
  int unsigned storm_planned;
  int unsigned storm_sent;
  longint      storm_first = -1;
  longint      storm_last  = -1;
  longint      close_cycle = -1;

  // Beat that ended each window of a carrier, by slot
  longint      ended       [Carriers][int unsigned];
  int          previous    [Carriers];

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    super.set_defaults();
    env.samples.aligned = 1'b0;
    foreach (previous[c]) previous[c] = -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Input
  // ---------------------------------------------------------------------------
  // Class-0 slots below the limit, and on the other classes the slots that
  // start before the same time
  function void plan_storm(int unsigned class0_slots);
    for (int unsigned c = 0; c < GridCarriers; c++) begin
      int unsigned class_id;
      class_id       = grid_class[c];
      use_carrier(c, class_id);
      storm_slots[c] = (class0_slots + (1 << class_id) - 1) >> class_id;
      for (int unsigned slot = 0; slot < storm_slots[c]; slot++) begin
        send(c, slot, 16 - Window, 16 - Window);
        if (slot % 3 == c % 3) record_slot(c, slot);
      end
      storm_planned += storm_slots[c];
    end
  endfunction

  // A window ends at the first beat of its carrier that does not follow its
  // last one, because only that beat shows the cut
  task watch_storm();
    forever begin
      logic [TuserW-1:0] user;
      int unsigned       carrier;
      int unsigned       symbol;
      bit                own_sf;
      longint            cycle;
      @(posedge env.sys.clk);
      if (!(env.sys.rst_n && env.sample_vif.tvalid && env.sample_vif.tready)) continue;
      cycle   = longint'(env.sys.cycle);
      user    = env.sample_vif.tuser;
      carrier = user[5:0];
      symbol  = user[32:14];
      own_sf  = user[13:6] == first_sf[7:0];

      if (previous[carrier] >= 0 && !(own_sf && symbol == previous[carrier] + 1))
        ended[carrier][previous[carrier] / 1024] = cycle;
      previous[carrier] = own_sf ? int'(symbol) : -1;

      if (!own_sf && close_cycle < 0) close_cycle = cycle;
      if (own_sf && symbol % 1024 == 16 - Window && symbol / 1024 < storm_slots[carrier]) begin
        storm_sent++;
        if (storm_first < 0) storm_first = cycle;
        storm_last = cycle;
      end
    end
  endtask

  // The source reads the class delays as a superframe begins, so set once
  // the storm has begun they hold back only the closing beats
  task delay_close();
    while (!env.samples.started) @(posedge env.sys.clk);
    foreach (env.samples.class_delay[k]) env.samples.class_delay[k] = CloseDelay;
  endtask

  task run_storm();
    fork
      watch_storm();
      delay_close();
    join_none
    run_traffic();
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  static function void note_fault(ref string text, input int unsigned count, input string fault);
    if (count <= ShownFaults) text = {text, text == "" ? "" : ", ", fault};
  endfunction

  function bit storm_record(int unsigned carrier, int unsigned slot);
    return slot < storm_slots[carrier];
  endfunction

  function void check_storm_input();
    tb_figure({tb_test_name, "_storm"},
              $sformatf({"%0d window starts of %0d planned in %0d cycles, ",
                         "peak %0d beats in 4096 cycles"}, storm_sent, storm_planned,
                        storm_last - storm_first + 1, env.samples.peak_count));
    if (storm_sent != storm_planned)
      tb_error(tb_test_name, $sformatf("%0d storm beats sent, %0d planned", storm_sent,
                                       storm_planned));
  endfunction

  // Each storm record's window holds one beat and is cut before its UW
  // region, so its group has GAP in header and trailer and no LLR beat
  function void check_storm_groups();
    int unsigned checked;
    int unsigned faults;
    string       text;
    checked = 0;
    faults  = 0;
    text    = "";
    foreach (used[i]) begin
      int unsigned c;
      c = used[i];
      foreach (records[c][r]) begin
        oc_demod_outcome_t outcome;
        int unsigned       slot;
        slot = records[c][r].slot;
        if (!storm_record(c, slot)) continue;
        checked++;
        if (!find_slot(c, slot, outcome)) begin
          faults++;
          note_fault(text, faults, $sformatf("carrier %0d slot %0d none", c, slot));
        end else if (outcome.header_status != StatusGap || outcome.status != StatusGap ||
                     outcome.written != 0) begin
          faults++;
          note_fault(text, faults, $sformatf("carrier %0d slot %0d %s/%s with %0d LLR beats", c,
                                            slot, status_name(outcome.header_status),
                                            status_name(outcome.status), outcome.written));
        end
      end
    end
    tb_figure({tb_test_name, "_storm_groups"},
              $sformatf("%0d records, %0d without a GAP group of no LLR beat", checked, faults));
    if (faults != 0)
      tb_error(tb_test_name, $sformatf({"%0d of %0d storm records without a GAP group of ",
                                        "no LLR beat: %s"}, faults, checked, text));
  endfunction

  // Slots of each carrier's storm groups in the order they left
  function void check_storm_order();
    int unsigned carriers_out;
    string       text;
    carriers_out = 0;
    text         = "";
    foreach (used[i]) begin
      int unsigned c;
      int unsigned want;
      int unsigned seen [$];
      int          highest;
      string       fault;
      c     = used[i];
      want  = 0;
      seen.delete();
      foreach (records[c][r]) if (storm_record(c, records[c][r].slot)) want++;
      foreach (env.measure.outcomes[o])
        if (env.measure.outcomes[o].carrier == c && env.measure.outcomes[o].sf == first_sf &&
            env.measure.outcomes[o].header_status != StatusLate &&
            storm_record(c, env.measure.outcomes[o].start >> class_of(c)))
          seen.push_back(env.measure.outcomes[o].start >> class_of(c));

      highest = -1;
      fault   = "";
      foreach (seen[s]) begin
        if (int'(seen[s]) <= highest) begin
          fault = $sformatf("carrier %0d slot %0d after slot %0d", c, seen[s], highest);
          break;
        end
        highest = seen[s];
      end
      if (fault == "" && seen.size() != want)
        fault = $sformatf("carrier %0d %0d groups for %0d records", c, seen.size(), want);
      if (fault != "") begin
        carriers_out++;
        note_fault(text, carriers_out, fault);
      end
    end
    tb_figure({tb_test_name, "_storm_order"},
              $sformatf("%0d of %0d carriers out of slot order", carriers_out, used.size()));
    if (carriers_out != 0)
      tb_error(tb_test_name, $sformatf("%0d carriers out of slot order: %s", carriers_out, text));
  endfunction

  // Latency counted from the beat that cut the window, which comes after its
  // last beat
  function void check_storm_latency();
    longint      worst;
    int unsigned over;
    int unsigned after_close;
    string       text;
    worst       = 0;
    over        = 0;
    after_close = 0;
    text        = "";
    foreach (env.measure.outcomes[o]) begin
      oc_demod_outcome_t outcome;
      int unsigned       slot;
      longint            latency;
      outcome = env.measure.outcomes[o];
      slot    = outcome.start >> class_of(outcome.carrier);
      if (outcome.sf != first_sf || outcome.header_status == StatusLate ||
          !storm_record(outcome.carrier, slot) || !ended[outcome.carrier].exists(slot))
        continue;
      latency = outcome.cycle - ended[outcome.carrier][slot];
      if (latency > worst) worst = latency;
      if (latency <= LatencyBound) continue;
      over++;
      if (close_cycle >= 0 && outcome.cycle > close_cycle) after_close++;
      note_fault(text, over, $sformatf("carrier %0d slot %0d after %0d cycles", outcome.carrier,
                                      slot, latency));
    end
    tb_figure({tb_test_name, "_storm_trailer_latency_max"},
              $sformatf("%0d cycles after the cut", worst));
    if (over != 0)
      tb_error(tb_test_name, $sformatf({"%0d storm groups left over %0d cycles after their ",
                                        "window was cut, %0d of them after the bank close: %s"},
                                       over, LatencyBound, after_close, text));
  endfunction

  // Every list taken, and no list, record, burst or LLR beat dropped. The
  // scoreboard holds the counters to these figures.
  function void check_clean();
    if (env.lists.sent.size() != used.size())
      tb_error(tb_test_name, $sformatf("%0d lists taken, %0d sent", env.lists.sent.size(),
                                       used.size()));
    if (env.model.known_count(ListErrors) != 0)
      tb_error(tb_test_name, $sformatf("LIST_ERRORS %0d, want 0",
                                       env.model.known_count(ListErrors)));
    if (env.scoreboard.bursts_dropped != 0 || env.scoreboard.llr_dropped != 0)
      tb_error(tb_test_name, $sformatf("%0d bursts and %0d LLR beats dropped",
                                       env.scoreboard.bursts_dropped,
                                       env.scoreboard.llr_dropped));
    tb_figure({tb_test_name, "_close_gap"}, $sformatf("%0d cycles after the last storm beat",
                                                      close_cycle - storm_last));
    if (close_cycle - storm_last <= LookupBound || env.model.close_races != 0)
      tb_error(tb_test_name, $sformatf({"bank closed %0d cycles after the last storm beat, ",
                                        "%0d lookups unsettled"}, close_cycle - storm_last,
                                       env.model.close_races));
  endfunction

endclass

// -----------------------------------------------------------------------------
// Storm over every slot of the grid
// -----------------------------------------------------------------------------
// The lists are in before the first beat, the storm lasts some 8,000 cycles,
// and a beat of the next superframe on every carrier closes the bank. Every
// window start is looked up, so no record is left for the bank close.
class oc_demod_test_rate_grid extends oc_demod_rate_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual task body();
    plan_storm(SlotsPerSf);
    run_storm();
  endtask

  virtual function void check();
    check_storm_input();
    check_storm_groups();
    check_storm_order();
    check_storm_latency();
    check_clean();
    expect_model();
  endfunction

endclass

// -----------------------------------------------------------------------------
// Burst after a storm of windows without a record
// -----------------------------------------------------------------------------
// The grid storms class-0 slots 0 to 189 and the slots of the same time on the
// other classes, some 4,800 cycles. Carrier 11 has a record only for slot
// 190, which it then sends whole as a QPSK burst without timing or frequency
// offset. Its 190 windows without a record store no beat, so the burst finds
// its ring empty.
class oc_demod_test_rate_miss extends oc_demod_rate_test;

  localparam int unsigned StormSlots = 190;
  localparam int unsigned Target     = 11;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual task body();
    plan_storm(StormSlots);
    records[Target].delete();
    record_slot(Target, StormSlots);
    whole(Target, StormSlots);
    run_storm();
  endtask

  virtual function void check();
    oc_demod_outcome_t outcome;
    int unsigned       overruns;
    string             text;
    check_storm_input();
    expect_slot(Target, StormSlots, StatusOk, StatusOk, DataSymbols, outcome);

    overruns = 0;
    text     = "";
    foreach (env.measure.outcomes[o])
      if (env.measure.outcomes[o].header_status == StatusOverrun ||
          env.measure.outcomes[o].status == StatusOverrun) begin
        overruns++;
        note_fault(text, overruns, $sformatf("carrier %0d start %0d",
                                            env.measure.outcomes[o].carrier,
                                            env.measure.outcomes[o].start));
      end
    tb_figure({tb_test_name, "_overruns"}, $sformatf("%0d", overruns));
    if (overruns != 0)
      tb_error(tb_test_name, $sformatf("%0d groups with OVERRUN: %s", overruns, text));

    check_storm_groups();
    check_storm_order();
    check_clean();
    expect_model();
  endfunction

endclass
