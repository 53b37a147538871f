// =============================================================================
// oc_tests_limits.svh : worst-case plan time and output stream rates
// =============================================================================

// -----------------------------------------------------------------------------
// Full-size plan with the most burst requests, hand-back and rounds
// -----------------------------------------------------------------------------
class oc_test_worst_plan extends oc_test_demand;

  localparam int unsigned CycleTarget = 800_000;

  // CRA request of the flood terminals, the largest the command carries.
  // With payloads of 657 bytes or less it asks for the most bursts, 255.
  localparam int unsigned FloodKbps   = 65_535;

  // Largest guarantee and cap that STAGE_GROUP takes
  localparam int unsigned GroupLimit  = 4096;

  // 64 carriers holding 4,090 slots, the most that slot counts in multiples
  // of 10 allow under the 4,096-slot limit
  int unsigned per_class[NumClasses] = '{2, 6, 8, 45, 2, 1};

  // Load of the plan, chosen by +LOAD
  string       load = "flood";

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.tick_cycles = 400;
    cfg.lead        = 16;
    cfg.axi_delay   = 0;
    cfg.ingest_gap  = 0;
    cfg.stall_ppm   = 0;
    cfg.plan_ready  = 90;
    cfg.list_ready  = 90;

    // RBDC sent before the first sync is stamped 0 and stays live in the
    // first plan only while that plan's superframe is below RBDC_TIMEOUT
    cfg.first_sf    = 24'h000010;
  endfunction

  // ---------------------------------------------------------------------------
  // Terminal roles
  // ---------------------------------------------------------------------------
  // All but 128 terminals flood the CRA pass. They may use class 5 only,
  // which their first bursts fill, so every later request of theirs fails
  // and is counted as unplaced, and each is unlinked from every list at its
  // first visit. The workers (every 64th tid, classes 0 to 4) get the other
  // slots in the RBDC, VBDC and FCA passes and walk the hand-back as the
  // classes fill.
  static function bit worker(int unsigned tid);
    return tid % 64 == 0;
  endfunction

  // Half the workers start at class 3, which holds the most slots but only
  // 20 bursts of one terminal
  static function int unsigned class_min_of(int unsigned tid);
    int unsigned worker_class[8] = '{0, 1, 2, 3, 3, 3, 3, 4};
    return worker(tid) ? worker_class[(tid / 64) % 8] : 5;
  endfunction

  // Workers in group 0, the flood spread over groups 1 to 31
  static function int unsigned group_of(int unsigned tid);
    return worker(tid) ? 0 : 1 + tid % 31;
  endfunction

  static function int unsigned cra_kbps(int unsigned tid);
    return worker(tid) ? 0 : FloodKbps;
  endfunction

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  // The ladder's requirements with payloads of 100 to 400 bytes
  task stage_small_payloads();
    for (int unsigned m = 0; m < NumModcods; m++)
      env.oc_stage_modcod(m, -40 + 24 * int'(m), 100 + 20 * m);
  endtask

  // Groups 1 to 31 hold only flood terminals and stay under their guarantee,
  // so the guarantee passes visit every one of their members. Group 0 has
  // weight 1 and no cap, so every weighted round visits all 32 groups to
  // place a single burst.
  task stage_groups();
    env.oc_stage_group(0, 0, NumSlots, 1);
    for (int unsigned g = 1; g < NumGroups; g++) env.oc_stage_group(g, 400, 400, 1 + g % 8);
  endtask

  // ---------------------------------------------------------------------------
  // Loads
  // ---------------------------------------------------------------------------
  task flood_load();
    env.write_reg(RegEsn0Init, esn0_word(2047));
    env.write_reg(RegFcaMax, 255);
    stage_small_payloads();
    stage_carriers(per_class);
    stage_groups();
    env.oc_commit(cfg.first_sf);
    env.collect_responses();

    for (int unsigned tid = 0; tid < cfg.terminals; tid++)
      env.oc_logon(tid, group_of(tid), cra_kbps(tid), 16'hFFFF, class_min_of(tid));
    env.collect_responses();

    // Workers ask for 12 RBDC and 12 VBDC bursts of 400 bytes and FCA, more
    // than the guard lets a class-3 or class-4 terminal hold. Every flood
    // terminal asks for RBDC and VBDC too.
    for (int unsigned tid = 0; tid < cfg.terminals; tid++) begin
      send_rbdc(tid, worker(tid) ? 1875 : 1000);
      send_vbdc(tid, worker(tid) ? 4800 : 1000);
    end
    env.ingest.stop();
  endtask

  // Every terminal prefers class 0 and asks for 255 CRA bursts of one
  // 100-byte MODCOD, which class 0 meets after the margin. The CRA pass
  // fills all 4,090 slots, and every terminal fails once in each class,
  // most of them on a class with no free slot. Each is then in the RBDC and
  // VBDC lists of its group, whose guarantee no group reaches, so both
  // guarantee passes visit and unlink every member.
  task every_class_load();
    per_class = '{11, 2, 2, 1, 2, 1};
    env.write_reg(RegEsn0Init, esn0_word(64));
    env.oc_stage_modcod(0, 0, 100);
    stage_carriers(per_class);
    for (int unsigned g = 0; g < NumGroups; g++) env.oc_stage_group(g, GroupLimit, GroupLimit, 1);
    env.oc_commit(cfg.first_sf);
    env.collect_responses();

    for (int unsigned tid = 0; tid < cfg.terminals; tid++)
      env.oc_logon(tid, tid % NumGroups, 10_000, 4096, 0);
    env.collect_responses();

    // 11 RBDC bursts and a backlog of 100 bursts each
    for (int unsigned tid = 0; tid < cfg.terminals; tid++) begin
      send_rbdc(tid, 400);
      send_vbdc(tid, 10_000);
    end
    env.ingest.stop();
  endtask

  // ---------------------------------------------------------------------------
  // Figures of the load
  // ---------------------------------------------------------------------------
  // Burst requests and preferred classes from the model's scan, and the
  // records of each class against its slots
  function void report_load(oc_plan_txn plan);
    longint unsigned cra = 0;
    longint unsigned rbdc = 0;
    longint unsigned vbdc = 0;
    int unsigned     preferred[NumClasses];
    int unsigned     filled   [NumClasses];
    string           text = "";

    foreach (preferred[k]) begin
      preferred[k] = 0;
      filled[k]    = 0;
    end
    foreach (env.model.demand[tid]) begin
      oc_ref_demand d = env.model.demand[tid];
      if (!d.present || d.usable == '0) continue;
      cra += d.n_cra;
      rbdc += d.n_rbdc;
      vbdc += ceil_div(d.vbdc_bytes, d.payload[d.pref_class]);
      preferred[d.pref_class]++;
    end
    foreach (plan.entries[i]) filled[plan.entries[i].burst_class]++;
    foreach (filled[k])
      text = {text, $sformatf(" k%0d %0d/%0d by %0d", k, filled[k],
                              per_class[k] * (NumUnits >> k), preferred[k])};
    $display("worst plan figure: bursts asked CRA %0d RBDC %0d VBDC %0d", cra, rbdc, vbdc);
    $display("worst plan figure: records/slots by class and terminals preferring it:%s", text);
  endfunction

  // The load must fill every slot and leave every terminal with all six
  // classes usable and blocked, or it no longer measures what it claims
  function void check_every_class(oc_plan_txn plan, int unsigned slots);
    int unsigned off_load = 0;
    foreach (env.model.demand[tid]) begin
      oc_ref_demand d = env.model.demand[tid];
      if (!d.present || d.pref_class != 0 || d.usable != '1 || d.blocked != '1) off_load++;
    end
    if (plan.records != slots || off_load != 0)
      tb_error("worst", $sformatf(
               "every_class load: %0d records on %0d slots, %0d terminals not blocked in all classes",
               plan.records, slots, off_load));
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  virtual task body();
    logic        [31:0] status;
    logic        [31:0] value;
    logic        [31:0] unplaced    [4];
    oc_plan_txn         plan;
    int unsigned        slots = 0;
    sf_t                target;
    longint unsigned    begin_cycle;
    bit                 product_deadline = $test$plusargs("PRODUCT_DEADLINE");

    void'($value$plusargs("LOAD=%s", load));
    bring_up();
    env.write_reg(RegRbdcTimeout, 255);

    // Raised so that a plan over the target still completes and its length
    // is measured, instead of being cut to its CRA-only form. With
    // +PRODUCT_DEADLINE the reset value stays and the abort is checked.
    if (!product_deadline) env.write_reg(RegDeadline, 24'hFF_FFFF);

    case (load)
      "flood":       flood_load();
      "every_class": every_class_load();
      default: begin
        tb_error("worst", $sformatf("no load named %s", load));
        return;
      end
    endcase
    foreach (per_class[k]) slots += per_class[k] * (NumUnits >> k);
    $display("worst plan figure: load %s", load);

    // The first sync starts the only plan. Hub time then stops, so no later
    // plan starts and no hub deadline applies.
    target = cfg.first_sf + sf_t'(cfg.lead);
    env.start_time(cfg.first_sf);
    begin_cycle = env.sys.cycle;
    do env.read_reg(RegStatus, status);
    while (!status[2] && env.sys.cycle - begin_cycle < 10_000);
    env.hub.stop();
    if (!status[2]) tb_error("worst", "no plan started after the first sync");

    // The CRA pass always runs to its end, so a plan that passes DEADLINE
    // before its FCA pass ends is finished CRA-only however long it took.
    // Only the cycle count tells whether the deadline passed in time.
    begin_cycle = env.sys.cycle;
    while (status[2] && env.sys.cycle - begin_cycle < 4_000_000) begin
      repeat (1000) @(posedge env.sys.clk);
      env.read_reg(RegStatus, status);
    end
    env.read_counter(CntLastPlanCycles, value);
    if (product_deadline && value > env.model.deadline) env.model.abort_target[target] = 1'b1;

    env.finish();
    env.read_counter(CntLastPlanCycles, value);
    for (int unsigned i = 0; i < 4; i++)
      env.read_counter(counter_e'(CntUnplacedCra + i), unplaced[i]);

    plan = env.scoreboard.emitted_log.exists(target) ? env.scoreboard.emitted_log[target] : null;
    if (plan == null) begin
      tb_error("worst", $sformatf("plan %06h never emitted", target));
    end else begin
      $display(
          "worst plan figure: sf %06h took %0d cycles from start to end (target %0d), %0d records on %0d slots, %0d terminals",
          target, value, CycleTarget, plan.records, slots, cfg.terminals);
      $display(
          "worst plan figure: unplaced CRA %0d RBDC %0d VBDC %0d FCA %0d, model class searches %0d",
          unplaced[0], unplaced[1], unplaced[2], unplaced[3], env.model.placer.searches);
      $display("worst plan figure: records CRA %0d RBDC %0d VBDC %0d FCA %0d",
               category_count(plan, -1, CatCra), category_count(plan, -1, CatRbdc),
               category_count(plan, -1, CatVbdc), category_count(plan, -1, CatFca));
      report_load(plan);
      if (load == "every_class") check_every_class(plan, slots);
      if (plan.cra_only) tb_error("worst", $sformatf("plan %06h finished CRA-only", target));
    end
    if (value > CycleTarget)
      tb_error("worst", $sformatf(
               "plan took %0d cycles, over the %0d-cycle target", value, CycleTarget));
    env.read_counter(CntPlansCraOnly, value);
    $display("worst plan figure: PLANS_CRA_ONLY %0d, DEADLINE %0d", value, env.model.deadline);
  endtask

endclass

// -----------------------------------------------------------------------------
// Beats per cycle of the plan and burst-list streams on full plans
// -----------------------------------------------------------------------------
class oc_test_stream_rate extends oc_test_demand;

  // Bounds of the specification's stream rate property, in cycles from the
  // first to the last beat of a plan of R records on C enabled carriers
  localparam int unsigned PlanSharedExtra = 4;
  localparam int unsigned PlanAloneExtra  = 8;
  localparam int unsigned ListSharedExtra = 3;
  localparam int unsigned ListAloneExtra  = 7;

  typedef enum int unsigned {
    BothReady   = 0,
    ListStalled = 1,
    PlanStalled = 2
  } phase_e;

  localparam int unsigned NumPhases = 3;

  int unsigned per_class[NumClasses] = '{2, 6, 8, 45, 2, 1};

  // Beats and cycles of each phase's plan on each stream
  sf_t             phase_sf       [NumPhases];
  sf_t             list_phase_sf  [NumPhases];
  longint unsigned plan_first     [NumPhases];
  longint unsigned plan_last      [NumPhases];
  int unsigned     plan_beats     [NumPhases];
  longint unsigned list_first     [NumPhases];
  longint unsigned list_last      [NumPhases];
  int unsigned     list_beats     [NumPhases];
  int unsigned     list_count     [NumPhases];
  int unsigned     carriers;
  bit              plan_done      [NumPhases];
  bit              list_done      [NumPhases];

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.tick_cycles = 400;
    cfg.lead        = 16;
    cfg.axi_delay   = 0;
    cfg.ingest_gap  = 0;
    cfg.stall_ppm   = 0;
    cfg.plan_ready  = 100;
    cfg.list_ready  = 100;
  endfunction

  // A plan carries R + 1 beats and its lists R + C beats
  function longint unsigned bound_of(bit list, int unsigned beats, bit alone);
    longint unsigned records = list ? beats - carriers : beats - 1;
    if (list)
      return alone ? records + carriers + ListAloneExtra :
                     2 * records + carriers + ListSharedExtra;
    return alone ? records + PlanAloneExtra : 2 * records + PlanSharedExtra;
  endfunction

  // ---------------------------------------------------------------------------
  // Beat monitors
  // ---------------------------------------------------------------------------
  // The phase of a plan is the order in which it appears on each stream.
  // Holds for the next phase are set as soon as both streams have finished
  // the current one.
  task watch_plan();
    int unsigned next_phase = 0;
    int          phase = -1;
    forever begin
      @(posedge env.sys.clk);
      if (env.plan_sink.vif.tvalid !== 1'b1 || env.plan_sink.vif.tready !== 1'b1) continue;
      if (env.plan_sink.vif.tdata[PlanW-1-:4] == KindHeader) begin
        plan_header_t header = plan_header_t'(env.plan_sink.vif.tdata);
        phase = (next_phase < NumPhases) ? int'(next_phase) : -1;
        next_phase++;
        if (phase >= 0) begin
          phase_sf[phase]   = header.sf;
          plan_first[phase] = env.sys.cycle;
        end
      end
      if (phase < 0) continue;
      plan_beats[phase]++;
      if (env.plan_sink.vif.tlast) begin
        plan_last[phase] = env.sys.cycle;
        plan_done[phase] = 1'b1;
        if (phase == ListStalled) env.list_sink.ready.held = 1'b0;
        phase_advance(phase);
        phase = -1;
      end
    end
  endtask

  task watch_list();
    int unsigned next_phase = 0;
    int          phase = -1;
    sf_t         list_sf;
    bit          seen = 1'b0;
    forever begin
      @(posedge env.sys.clk);
      if (env.list_sink.vif.tvalid !== 1'b1 || env.list_sink.vif.tready !== 1'b1) continue;
      if (env.list_sink.vif.tdata[ListW-1-:4] == KindHeader) begin
        list_header_t header = list_header_t'(env.list_sink.vif.tdata);
        if (!seen || header.sf != list_sf) begin
          seen    = 1'b1;
          list_sf = header.sf;
          phase   = (next_phase < NumPhases) ? int'(next_phase) : -1;
          next_phase++;
          if (phase >= 0) begin
            list_phase_sf[phase] = header.sf;
            list_first[phase]    = env.sys.cycle;
          end
        end
      end
      if (phase < 0) continue;
      list_beats[phase]++;
      if (env.list_sink.vif.tlast) begin
        list_count[phase]++;
        list_last[phase] = env.sys.cycle;
        if (list_count[phase] == carriers) begin
          list_done[phase] = 1'b1;
          if (phase == PlanStalled) env.plan_sink.ready.held = 1'b0;
          phase_advance(phase);
        end
      end
    end
  endtask

  // Both streams of a phase are done: arm the stall of the next phase
  function void phase_advance(int phase);
    if (!plan_done[phase] || !list_done[phase]) return;
    if (phase == BothReady) env.list_sink.ready.held = 1'b1;
    if (phase == ListStalled) env.plan_sink.ready.held = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Figures
  // ---------------------------------------------------------------------------
  function void check_span(string stream, phase_e phase, longint unsigned first,
                           longint unsigned last, int unsigned beats, bit alone);
    longint unsigned span = last - first;
    longint unsigned bound = bound_of(stream == "list", beats, alone);
    $display(
        "stream rate figure: %s, %s stream: %0d beats in %0d cycles (%.3f beats a cycle), bound %0d cycles",
        phase.name(), stream, beats, span, (span == 0) ? 0.0 : real'(beats) / span, bound);
    if (span > bound)
      tb_error("rate", $sformatf(
               "%s, %s stream: %0d beats took %0d cycles, bound %0d",
               phase.name(),
               stream,
               beats,
               span,
               bound
               ));
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  // 1,024 terminals of every class_min fill all 4,090 slots with FCA alone.
  virtual task body();
    longint unsigned begin_cycle;

    foreach (per_class[k]) carriers += per_class[k];
    bring_up();
    env.write_reg(RegEsn0Init, esn0_word(2047));
    env.write_reg(RegFcaMax, 255);
    stage_modcod_ladder();
    stage_carriers(per_class);
    for (int unsigned g = 0; g < NumGroups; g++) env.oc_stage_group(g, 0, NumSlots, 255);
    env.oc_commit(cfg.first_sf);
    env.collect_responses();
    for (int unsigned tid = 0; tid < 1024; tid++)
      env.oc_logon(tid, tid % NumGroups, 0, 0, tid % NumClasses);
    env.collect_responses();

    fork
      watch_plan();
      watch_list();
    join_none

    // One plan starts at the first sync and one at each of the next two
    // boundaries, after which hub time stops
    env.start_time(cfg.first_sf);
    repeat (NumPhases) @(env.hub.superframe_started);
    repeat (64) @(posedge env.sys.clk);
    env.hub.stop();

    begin_cycle = env.sys.cycle;
    while (!(plan_done[NumPhases-1] && list_done[NumPhases-1]) &&
           env.sys.cycle - begin_cycle < 1_000_000)
      repeat (64) @(posedge env.sys.clk);
    env.plan_sink.ready.held = 1'b0;
    env.list_sink.ready.held = 1'b0;
    env.finish();

    for (int unsigned i = 0; i < NumPhases; i++) begin
      phase_e phase = phase_e'(i);
      if (!plan_done[i] || !list_done[i]) begin
        tb_error("rate", $sformatf("%s: plan %0d and list %0d not both finished", phase.name(),
                 plan_done[i], list_done[i]));
        continue;
      end
      if (list_phase_sf[i] != phase_sf[i])
        tb_error("rate", $sformatf("%s: lists of sf %06h beside plan sf %06h", phase.name(),
                 list_phase_sf[i], phase_sf[i]));
      if ((phase == ListStalled && list_first[i] <= plan_last[i]) ||
          (phase == PlanStalled && plan_first[i] <= list_last[i]))
        tb_error("rate", $sformatf("%s: the stalled stream moved before the other ended",
                 phase.name()));
      $display("stream rate figure: %s, sf %06h, %0d enabled carriers", phase.name(), phase_sf[i],
               carriers);
      check_span("plan", phase, plan_first[i], plan_last[i], plan_beats[i],
                 phase == ListStalled);
      check_span("list", phase, list_first[i], list_last[i], list_beats[i],
                 phase == PlanStalled);
    end
  endtask

endclass
