// =============================================================================
// oc_demod_tests_coverage.svh : list counts, last slots and full rings
// =============================================================================

// -----------------------------------------------------------------------------
// Record counts against TLAST, and a record in the last slot
// -----------------------------------------------------------------------------
// Carrier 20's header counts two records and carries TLAST, and carrier 21's
// header counts none but two records follow it. Each list counts once in
// LIST_ERRORS, keeps its header and has no burst. The lists after them are
// taken as usual. Carrier 50 (class 5) has records in its first and last
// slots, so that the table write of the last record ends its list.
class oc_demod_test_list_counts extends oc_demod_directed_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[20] = 0;
    env.plan.class_of[21] = 0;
    env.plan.class_of[22] = 0;
    env.plan.class_of[50] = 5;
    env.plan.esn0_db      = '{15.0};
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 15.0);
  endfunction

  // List with a burst drawn for each start
  function oc_demod_list make(int unsigned carrier, int unsigned sf, int unsigned starts[$],
                              int unsigned records, bit draw);
    oc_demod_list list;
    list          = new();
    list.carrier  = carrier;
    list.sf       = sf & 24'hFFFFFF;
    list.epoch    = env.plan.epoch;
    list.class_id = env.plan.class_of[carrier];
    list.beats.push_back(oc_demod_list::header(list.sf, list.epoch, list.class_id, records));
    foreach (starts[i]) begin
      oc_demod_burst_truth burst;
      list.beats.push_back(oc_demod_list::record(200 + 10 * carrier + i, starts[i], 0));
      if (!draw) continue;
      burst = env.channel.draw_burst(carrier, list.sf, starts[i] >> list.class_id,
                                     list.class_id, env.plan.window, 15.0);
      burst.tid = 200 + 10 * carrier + i;
      env.channel.add_burst(burst);
    end
    return list;
  endfunction

  virtual task body();
    logic [31:0] data;
    int unsigned none[$];
    int unsigned sf;

    configure();
    sf = first_sf;
    env.samples.current_sf = sf;
    env.lists.add(make(20, sf, none, 2, 1'b0));
    env.lists.add(make(21, sf, '{0, 1}, 0, 1'b0));
    env.lists.add(make(22, sf, '{0}, 1, 1'b1));
    env.lists.add(make(50, sf, '{0, 288}, 2, 1'b1));
    while (env.lists.busy() && env.sys.rst_n) @(posedge env.sys.clk);

    // One beat of the carrier in six cycles, below the pipeline's rate, and
    // a carrier without list for the other beats
    send_shared(22, 40, sf, 0, 1023, 1, 2);
    send_shared(50, 41, sf, 0, 1023, 1, 2);
    send_shared(50, 42, sf, 9 * 1024, 10 * 1024 - 1, 1, 2);
    env.drain();

    env.read_counter(CountListErrors, data);
    if (data != 2) tb_error("list_counts", $sformatf("LIST_ERRORS %0d, want 2", data));
    env.read_counter(CountLists, data);
    if (data != 4) tb_error("list_counts", $sformatf("LISTS %0d, want 4", data));
  endtask

  virtual function void check();
    oc_demod_outcome_t outcome;
    expect_only('{StatusOk});
    if (env.measure.groups != 3)
      tb_error("list_counts", $sformatf("%0d burst groups, want 3", env.measure.groups));
    if (!env.measure.find_outcome(50, first_sf, 288, outcome))
      tb_error("list_counts", "no group for the last slot of carrier 50");
  endfunction

endclass


// -----------------------------------------------------------------------------
// Window start at a full ring
// -----------------------------------------------------------------------------
// The sample source breaks the class rate on purpose here. Carrier 13 sends
// each window's UW region slowly, then one beat a cycle, faster than the
// pipeline reads it, until its ring holds close to 128 unread beats. It then
// skips to the first beat of the next window, which cuts the old window with
// GAP and starts the new one on the same beat. The threshold steps from
// window to window, so that in some of them the ring is full at the start,
// and such a window stores nothing and ends with OVERRUN. A window that
// overruns before the skip is sent to its end at the slow pace.
class oc_demod_test_full_start extends oc_demod_directed_test;

  localparam int unsigned Victim = 13;
  localparam int unsigned Slots  = 16;
  localparam int unsigned Slow   = 200;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[Victim] = 0;
    env.plan.span_slots       = Slots;
    env.plan.esn0_db          = '{15.0};
    env.channel.set_level(Victim, 15.0);
  endfunction

  // One beat in four cycles
  task send_slow(int unsigned sf, int unsigned first, int unsigned last);
    for (int unsigned symbol = first; symbol <= last; symbol++) begin
      env.samples.queue_train(Victim, sf, symbol, symbol);
      env.samples.send_train();
      repeat (2) @(posedge env.sys.clk);
    end
  endtask

  virtual task body();
    int unsigned mover[$] = '{Victim + 1};
    int unsigned sf;
    int unsigned first;
    int unsigned symbol;
    int unsigned ends;
    int unsigned target;
    bit          skipped;

    env.scoreboard.allow_overrun  = 1'b1;
    env.scoreboard.allow_late_gap = 1'b1;
    configure();
    sf = first_sf;
    send_lists(sf);

    symbol = BurstStart - env.plan.window;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      first  = slot * 1024 + BurstStart - env.plan.window;
      target = 124 + slot % 4;
      send_slow(sf, symbol, first);
      repeat (4) @(posedge env.sys.clk);
      ends = tb_ring_ends.size();
      send_slow(sf, first + 1, first + Slow - 1);
      symbol = first + Slow;

      // Two beats queued ahead, so that one goes in every cycle, until the
      // skip or the window's end
      skipped = 1'b0;
      while (symbol < (slot + 1) * 1024) begin
        if (slot + 1 < Slots && tb_ring_behind[Victim] >= target) begin
          skipped = 1'b1;
          break;
        end
        if (tb_ring_ends.size() != ends) break;
        if (env.samples.train_data.size() < 2) begin
          env.samples.queue_train(Victim, sf, symbol, symbol);
          symbol++;
        end
        @(posedge env.sys.clk);
      end
      env.samples.send_train();
      if (skipped) begin
        symbol = first + 1024;
      end else if (symbol < (slot + 1) * 1024) begin
        send_slow(sf, symbol, (slot + 1) * 1024 + BurstStart - env.plan.window - 1);
        symbol = (slot + 1) * 1024 + BurstStart - env.plan.window;
      end
    end

    // The next two superframes close this one
    repeat (200) @(posedge env.sys.clk);
    send_fast(mover, sf + 1, 0, 99);
    send_fast(mover, sf + 2, 0, 99);
  endtask

  // A window that ends with OVERRUN at the count where the last one ended
  // stored no beat. Every burst of the carrier without LLR beats ended before
  // its UW region, so both its header and its trailer carry OVERRUN.
  virtual function void check();
    tb_ring_event_t regions[$];
    tb_ring_event_t ends[$];
    int unsigned    empty;
    int unsigned    unsearched;

    tb_ring_windows(Victim, regions, ends);
    empty = 0;
    for (int i = 1; i < ends.size(); i++)
      if (ends[i].status == StatusOverrun && ends[i].count == ends[i-1].count) empty++;
    tb_figure("full_start_empty_windows", $sformatf("%0d of %0d", empty, ends.size()));
    if (empty == 0) tb_error("full_start", "no window started at a full ring");

    unsearched = 0;
    foreach (env.measure.outcomes[i]) begin
      oc_demod_outcome_t outcome;
      outcome = env.measure.outcomes[i];
      if (outcome.carrier != Victim || outcome.written != 0) continue;
      unsearched++;
      if (outcome.header_status != StatusOverrun || outcome.status != StatusOverrun)
        tb_error("full_start", $sformatf("slot %0d without LLR beats: header %s, trailer %s",
                                         outcome.start, status_name(outcome.header_status),
                                         status_name(outcome.status)));
    end
    if (unsearched < empty)
      tb_error("full_start", $sformatf("%0d bursts without LLR beats, %0d empty windows",
                                       unsearched, empty));
    if (env.measure.groups != Slots)
      tb_error("full_start", $sformatf("%0d burst groups, want %0d", env.measure.groups, Slots));
  endfunction

endclass
