// =============================================================================
// oc_demod_tests_tready.svh : list TREADY against lookups on its bank
// =============================================================================

// -----------------------------------------------------------------------------
// List TREADY while its bank is looked up
// -----------------------------------------------------------------------------
// Twelve class-0 carriers send only the beat at offset 16 - W of every slot,
// one beat every 25 cycles each, so that each beat cuts the last window and
// starts the next. The lists of each superframe are sent only after its first
// beat, back to back, so that every list after the first is written into a
// bank that the carriers of the lists before it are looking up. A list has no
// records or, with +FEW percent, one to four. A few beats of a superframe
// without lists close the last bank.
//
// The hold is measured at the ports: every cycle with s_list_tvalid high and
// s_list_tready low counts against the superframe of the list on the port,
// unless that list is 18 or more ahead of the input or no table bank can be
// free for it. The sum per superframe must stay within the sum of
// 320 / 2^class over the lists taken for it. Every list must be in before
// the input leaves its superframe, and LIST_ERRORS must stay 0.
class oc_demod_test_list_tready extends oc_demod_test;

  localparam int unsigned StartCarriers = 12;
  localparam int unsigned CloseBeats    = 16;
  localparam int unsigned AheadLimit    = 18;
  localparam int unsigned TableBanks    = 18;
  localparam int unsigned ListErrors    = 11;
  localparam longint      FreeCycles    = 4400;
  localparam real         Level         = 15.0;

  int unsigned window;
  int unsigned delay;
  int unsigned few_percent = 50;
  bit          aligned;
  int unsigned tid;
  int unsigned records;
  int unsigned numbers [$];
  oc_demod_list planned[$];

  // Input superframe and table banks as seen from the ports
  bit          cur_known;
  logic [7:0]  cur;
  longint      bank_free_at [int unsigned];
  bit          has_list     [int unsigned];

  // List on the port
  bit          expect_header = 1'b1;
  int unsigned list_sf;
  int unsigned stretch;
  int unsigned stretch_sf;

  // Figures by superframe
  longint      held         [int unsigned];
  longint      allowed      [int unsigned];
  int unsigned taken        [int unsigned];
  int unsigned stretches    [int unsigned];
  int unsigned longest      [int unsigned];
  int unsigned starts       [int unsigned];
  int unsigned starts_held  [int unsigned];
  longint      first_beat   [int unsigned];
  longint      first_list   [int unsigned];
  longint      last_list    [int unsigned];
  longint      excused;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  // ---------------------------------------------------------------------------
  // Setup
  // ---------------------------------------------------------------------------
  virtual function void set_defaults();
    window = urand_range(0, WindowMax);
    delay  = urand_range(0, 400);
    void'($value$plusargs("WINDOW=%d", window));
    void'($value$plusargs("DELAY=%d", delay));
    void'($value$plusargs("FEW=%d", few_percent));
    void'($value$plusargs("ALIGNED=%d", aligned));
    for (int c = 0; c < int'(StartCarriers); c++) begin
      env.plan.class_of[c] = 0;
      env.channel.set_level(c, Level);
    end
    env.plan.window               = window;
    env.plan.esn0_db              = '{Level};
    env.plan.span_slots           = SlotsPerSf;
    env.samples.short_superframes = 1'b1;
    env.samples.aligned           = aligned;
    first_sf                      = 24'h3A9000;
    list_gap                      = 0;
  endfunction

  function int unsigned start_symbol(int unsigned slot);
    return 1024 * slot + BurstStart - window;
  endfunction

  // Records in one to four distinct slots, ascending
  function oc_demod_list make_list(int unsigned carrier, int unsigned sf);
    oc_demod_list list;
    int unsigned  slots[$];
    list          = new();
    list.carrier  = carrier;
    list.sf       = sf & 24'hFFFFFF;
    list.epoch    = env.plan.epoch;
    list.class_id = 0;
    if (chance(few_percent)) begin
      int unsigned count;
      count = urand_range(1, 4);
      while (slots.size() < count) begin
        int unsigned slot;
        slot = urand_range(0, SlotsPerSf - 1);
        if (!(slot inside {slots})) slots.push_back(slot);
      end
      slots.sort();
    end
    foreach (slots[i]) begin
      oc_demod_burst_truth burst;
      burst        = env.channel.draw_burst(carrier, list.sf, slots[i], 0, window, Level);
      burst.tid    = tid;
      burst.modcod = 0;
      env.channel.add_burst(burst);
      list.beats.push_back(oc_demod_list::record(tid, slots[i], 0));
      tid = (tid + 1) % 8192;
      records++;
    end
    list.beats.push_front(oc_demod_list::header(list.sf, list.epoch, 0, slots.size()));
    return list;
  endfunction

  // The beat at offset 16 - W of every slot, each leap taking no time
  function void plan_starts(int unsigned carrier, int unsigned sf);
    env.samples.add_fault(carrier, sf, 0, FaultLeap, start_symbol(0));
    for (int unsigned slot = 0; slot < SlotsPerSf; slot++)
      env.samples.add_fault(carrier, sf, start_symbol(slot) + 1, FaultLeap,
                            slot + 1 < SlotsPerSf ? start_symbol(slot + 1) :
                                                    env.plan.span_symbols(carrier));
  endfunction

  function void plan_close(int unsigned sf);
    for (int c = 0; c < int'(StartCarriers); c++)
      env.samples.add_fault(c, sf, CloseBeats, FaultLeap, env.plan.span_symbols(c));
  endfunction

  // ---------------------------------------------------------------------------
  // Port monitor
  // ---------------------------------------------------------------------------
  static function void bump(ref longint sums[int unsigned], input int unsigned key,
                            input longint amount = 1);
    if (!sums.exists(key)) sums[key] = 0;
    sums[key] += amount;
  endfunction

  static function void count(ref int unsigned tally[int unsigned], input int unsigned key);
    if (!tally.exists(key)) tally[key] = 0;
    tally[key]++;
  endfunction

  function int unsigned full_sf(logic [7:0] sf8);
    foreach (numbers[i]) if (numbers[i][7:0] == sf8) return numbers[i];
    return sf8;
  endfunction

  function int unsigned banks_in_use(longint cycle);
    int unsigned used;
    used = 0;
    foreach (bank_free_at[sf]) if (bank_free_at[sf] < 0 || bank_free_at[sf] > cycle) used++;
    return used;
  endfunction

  // Causes of a hold other than the writes of empty slots
  function bit explained(longint cycle);
    if (cur_known && sf_ahead(list_sf[7:0], cur) >= int'(AheadLimit)) return 1'b1;
    if (!bank_free_at.exists(list_sf) && banks_in_use(cycle) >= TableBanks) return 1'b1;
    return 1'b0;
  endfunction

  function void end_stretch();
    if (stretch == 0) return;
    count(stretches, stretch_sf);
    if (!longest.exists(stretch_sf) || stretch > longest[stretch_sf]) longest[stretch_sf] = stretch;
    stretch = 0;
  endfunction

  function void watch_list(longint cycle);
    logic [63:0] data;
    data = env.list_vif.tdata;
    if (!env.list_vif.tvalid) begin
      end_stretch();
      return;
    end
    if (expect_header) list_sf = data[55:32];

    if (!env.list_vif.tready) begin
      if (explained(cycle)) begin
        excused++;
        end_stretch();
        return;
      end
      if (stretch > 0 && stretch_sf != list_sf) end_stretch();
      bump(held, list_sf);
      stretch++;
      stretch_sf = list_sf;
      return;
    end

    end_stretch();
    if (expect_header && data[63:60] == 4'd1 && data[18:16] <= 3'd5) begin
      bump(allowed, list_sf, SlotsPerSf >> data[18:16]);
      count(taken, list_sf);
      has_list[{list_sf[7:0], env.list_vif.tdest}] = 1'b1;
      if (!bank_free_at.exists(list_sf)) bank_free_at[list_sf] = -1;
      if (!first_list.exists(list_sf)) first_list[list_sf] = cycle;
    end
    tb_note(2, "list_tready", $sformatf("list carrier %0d sf %06h beat %016h taken",
                                        env.list_vif.tdest, list_sf, data));
    if (env.list_vif.tlast) last_list[list_sf] = cycle;
    expect_header = env.list_vif.tlast;
  endfunction

  // The input superframe, bank frees and window starts. A start counts
  // against a hold that is under way in the same cycle.
  function void watch_sample(longint cycle);
    logic [TuserW-1:0] user;
    logic [7:0]        sf8;
    int unsigned       carrier;
    int unsigned       sf;
    if (!(env.sample_vif.tvalid && env.sample_vif.tready)) return;
    user    = env.sample_vif.tuser;
    carrier = user[5:0];
    sf8     = user[13:6];
    sf      = full_sf(sf8);
    if (!first_beat.exists(sf)) begin
      first_beat[sf] = cycle;
      tb_note(2, "list_tready", $sformatf("first beat of sf %06h", sf));
    end

    foreach (bank_free_at[number])
      if (bank_free_at[number] < 0 && sf_ahead(sf8, number[7:0]) > 0)
        bank_free_at[number] = cycle + FreeCycles;
    cur       = sf8;
    cur_known = 1'b1;

    if (user[32:14] % 1024 == BurstStart - window && has_list.exists({sf8, 6'(carrier)})) begin
      count(starts, sf);
      if (stretch > 0 && stretch_sf == sf) count(starts_held, sf);
    end
  endfunction

  task watch();
    forever begin
      longint cycle;
      @(posedge env.sys.clk);
      cycle = longint'(env.sys.cycle);
      if (!env.sys.rst_n) begin
        end_stretch();
        expect_header = 1'b1;
        cur_known     = 1'b0;
        bank_free_at.delete();
        has_list.delete();
        continue;
      end
      watch_list(cycle);
      watch_sample(cycle);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  // Each superframe's lists are queued a delay after its first beat is taken
  task feed_lists();
    foreach (numbers[n]) begin
      if (n == numbers.size() - 1) break;
      while (!first_beat.exists(numbers[n]) && env.sys.rst_n) @(posedge env.sys.clk);
      repeat (delay) @(posedge env.sys.clk);
      foreach (planned[i]) if (planned[i].sf == numbers[n]) env.lists.add(planned[i]);
    end
  endtask

  virtual task body();
    configure();
    for (int unsigned n = 0; n <= superframes; n++) begin
      int unsigned sf;
      sf = (first_sf + n) & 24'hFFFFFF;
      numbers.push_back(sf);
      if (n == superframes) begin
        plan_close(sf);
        break;
      end
      for (int c = 0; c < int'(StartCarriers); c++) begin
        planned.push_back(make_list(c, sf));
        plan_starts(c, sf);
      end
    end

    fork
      watch();
      feed_lists();
    join_none
    env.samples.current_sf = numbers[0];
    env.samples.start(numbers);
    while ((env.samples.busy() || env.lists.busy()) && env.sys.rst_n) @(posedge env.sys.clk);
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // Cycles each list waited and when its last beat went in, from the first
  // beat of its superframe
  function string list_text(int unsigned sf);
    string text;
    text = "";
    foreach (env.lists.sent[i])
      if (env.lists.sent[i].sf == sf)
        text = {text, text == "" ? "" : ", ",
                $sformatf("%0d:%0d@%0d", env.lists.sent[i].carrier, env.lists.sent[i].held_cycles,
                          env.lists.sent[i].taken_cycle - first_beat[sf])};
    return {"carrier:held@taken ", text};
  endfunction

  virtual function void check();
    int unsigned held_starts;
    held_starts = 0;
    tb_figure({tb_test_name, "_plan"},
              $sformatf("W %0d, lists %0d cycles after the first beat, %0d carriers, %0d records",
                        window, delay, StartCarriers, records));

    for (int n = 0; n < int'(superframes); n++) begin
      int unsigned sf;
      longint      held_cycles;
      longint      limit;
      sf          = numbers[n];
      held_cycles = held.exists(sf) ? held[sf] : 0;
      limit       = allowed.exists(sf) ? allowed[sf] : 0;
      if (starts_held.exists(sf)) held_starts += starts_held[sf];
      tb_figure($sformatf("%s_sf_%06h", tb_test_name, sf),
                $sformatf("%0d lists, held %0d cycles of %0d allowed in %0d stretches, longest %0d, %0d window starts, %0d of them during holds",
                          taken.exists(sf) ? taken[sf] : 0, held_cycles, limit,
                          stretches.exists(sf) ? stretches[sf] : 0,
                          longest.exists(sf) ? longest[sf] : 0, starts.exists(sf) ? starts[sf] : 0,
                          starts_held.exists(sf) ? starts_held[sf] : 0));
      tb_figure($sformatf("%s_sf_%06h_lists", tb_test_name, sf), list_text(sf));
      if (held_cycles > limit)
        tb_error("list_tready", $sformatf("sf %06h: s_list_tready low %0d cycles, more than %0d",
                                          sf, held_cycles, limit));
      if (!taken.exists(sf) || taken[sf] != StartCarriers)
        tb_error("list_tready", $sformatf("sf %06h: %0d lists taken, want %0d", sf,
                                          taken.exists(sf) ? taken[sf] : 0, StartCarriers));
      else if (first_list[sf] < first_beat[sf])
        tb_error("list_tready", $sformatf("sf %06h: first list taken before the first beat", sf));
      else if (last_list[sf] >= first_beat[numbers[n+1]])
        tb_error("list_tready", $sformatf("sf %06h: last list in after the input moved on", sf));
    end
    foreach (held[sf])
      if (!(sf inside {numbers}))
        tb_error("list_tready", $sformatf("sf %06h: held %0d cycles without a planned list", sf,
                                          held[sf]));
    if (env.model.known_count(ListErrors) != 0)
      tb_error("list_tready", $sformatf("LIST_ERRORS %0d, want 0",
                                        env.model.known_count(ListErrors)));
    if (excused != 0)
      tb_figure({tb_test_name, "_excused_cycles"}, $sformatf("%0d", excused));
    if (held_starts == 0)
      tb_error("list_tready", "no window start came while a list was held");
    if (records > 0 && env.scoreboard.groups_matched == 0)
      tb_error("list_tready", "no group was compared");
  endfunction

endclass
