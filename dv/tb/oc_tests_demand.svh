// =============================================================================
// oc_tests_demand.svh : capacity class passes and demand loads
// =============================================================================

// -----------------------------------------------------------------------------
// Steps and figures shared by the demand tests
// -----------------------------------------------------------------------------
class oc_test_demand extends oc_test;

  // Payload of MODCOD 15 of the ladder, taken by every terminal whose held
  // Es/N0 is 400 and whose class_min is 0
  localparam int unsigned TopPayload = 1140;
  localparam int HighEsn0 = 400;

  int unsigned plans_measured;
  real         fill_lowest       = 100.0;
  int unsigned guarantee_groups;
  int unsigned guarantee_misses;
  int          guarantee_margin  = 4096;

  function new(oc_env env);
    super.new(env);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task send_rbdc(int unsigned tid, int unsigned kbps);
    env.send_message(oc_ingest_driver::message(MsgRbdc, tid, 32'(kbps)));
  endtask

  task send_vbdc(int unsigned tid, int unsigned bytes);
    env.send_message(oc_ingest_driver::message(MsgVbdc, tid, 32'(bytes)));
  endtask

  // Lowest rate in kbit/s that asks for this many bursts of TopPayload
  static function int unsigned kbps_for(int unsigned bursts);
    return ((bursts - 1) * 25 * TopPayload) / 64 + 1;
  endfunction

  // Ends the window and returns the plan that holds its changes
  task next_plan(output oc_plan_txn plan);
    sf_t sf = env.model.next_target;
    bit  ok;
    env.ingest.stop();
    env.check_window_end();
    @(env.hub.superframe_started);
    env.wait_window(ok);
    env.wait_emitted(sf, plan);
  endtask

  // ---------------------------------------------------------------------------
  // Counts in an emitted plan
  // ---------------------------------------------------------------------------
  static function int unsigned category_count(oc_plan_txn plan, int tid, category_e category);
    int unsigned count = 0;
    if (plan == null) return 0;
    foreach (plan.entries[i])
    if ((tid < 0 || plan.entries[i].tid == tid) && plan.entries[i].category == category) count++;
    return count;
  endfunction

  // Bursts of each group, by the groups of the plan's own scan
  function bit group_bursts(oc_plan_txn plan, output int unsigned count[NumGroups],
                            output int unsigned fca[NumGroups]);
    oc_ref_plan_stats plan_stats;
    foreach (count[g]) begin
      count[g] = 0;
      fca[g]   = 0;
    end
    if (plan == null || !env.model.passes.stats.exists(plan.sf)) return 1'b0;
    plan_stats = env.model.passes.stats[plan.sf];
    foreach (plan.entries[i]) begin
      int unsigned g = plan_stats.group_of[plan.entries[i].tid];
      count[g]++;
      if (plan.entries[i].category == CatFca) fca[g]++;
    end
    return 1'b1;
  endfunction

  task check_group(oc_plan_txn plan, int unsigned g, int unsigned want, int unsigned want_fca,
                   string what);
    int unsigned count[NumGroups];
    int unsigned fca  [NumGroups];
    if (!group_bursts(plan, count, fca)) return;
    if (count[g] != want || fca[g] != want_fca)
      tb_error(what, $sformatf(
               "sf %06h group %0d: %0d bursts with %0d FCA, want %0d with %0d FCA",
               plan.sf,
               g,
               count[g],
               fca[g],
               want,
               want_fca
               ));
  endtask

  task check_rbdc(oc_plan_txn plan, int unsigned tid, int unsigned want, string what);
    int unsigned count = category_count(plan, tid, CatRbdc);
    if (plan == null) return;
    if (count != want)
      tb_error(what, $sformatf(
               "sf %06h tid %0d: %0d RBDC bursts, want %0d", plan.sf, tid, count, want));
  endtask

  // ---------------------------------------------------------------------------
  // Fill and guarantees of one emitted plan
  // ---------------------------------------------------------------------------
  // With over_capacity set, the bursts asked must exceed the slots by 20% and
  // 97% of the slots must carry a burst. Every group that asks for at least
  // min(guarantee, cap) bursts must get that number less one.
  task measure(oc_plan_txn plan, bit over_capacity);
    oc_ref_plan_stats plan_stats;
    int unsigned      count        [NumGroups];
    int unsigned      fca          [NumGroups];
    int unsigned      served = 0;
    int unsigned      eligible = 0;
    real              fill;

    if (!group_bursts(plan, count, fca)) return;
    plan_stats = env.model.passes.stats[plan.sf];
    if (plan.cra_only) begin
      tb_error("demand", $sformatf("sf %06h finished CRA-only under a demand load", plan.sf));
      return;
    end
    fill = (plan_stats.slots == 0) ? 0.0 : 100.0 * plan.records / plan_stats.slots;
    plans_measured++;
    if (fill < fill_lowest) fill_lowest = fill;

    foreach (count[g]) begin
      int margin = int'(count[g]) - int'(plan_stats.limit[g]);
      tb_note(1, "demand", $sformatf(
              "sf %06h group %0d: limit %0d weight %0d asked %0d got %0d",
              plan.sf,
              g,
              plan_stats.limit[g],
              plan_stats.weight[g],
              plan_stats.demand[g],
              count[g]
              ));
      if (plan_stats.limit[g] == 0 || plan_stats.demand[g] < plan_stats.limit[g]) continue;
      eligible++;
      guarantee_groups++;
      if (margin < guarantee_margin) guarantee_margin = margin;
      if (margin >= -1) begin
        served++;
      end else begin
        guarantee_misses++;
        tb_error("demand", $sformatf(
                 "sf %06h group %0d asked %0d bursts and got %0d, guarantee min(%0d, %0d) = %0d",
                 plan.sf,
                 g,
                 plan_stats.demand[g],
                 count[g],
                 env.model.active.group_guarantee[g],
                 env.model.active.group_cap[g],
                 plan_stats.limit[g]
                 ));
      end
    end

    $display(
        "demand figure: sf %06h %0d of %0d slots carry a burst (%.2f%%), %0d bursts asked (%.0f%% of slots), guarantee met in %0d of %0d groups",
        plan.sf, plan.records, plan_stats.slots, fill, plan_stats.demand_bursts,
        (plan_stats.slots == 0) ? 0.0 : 100.0 * plan_stats.demand_bursts / plan_stats.slots,
        served, eligible);
    if (over_capacity) begin
      if (plan_stats.demand_bursts * 5 < longint'(plan_stats.slots) * 6)
        tb_error("demand", $sformatf(
                 "sf %06h: load asks for %0d bursts, under 120%% of %0d slots",
                 plan.sf,
                 plan_stats.demand_bursts,
                 plan_stats.slots
                 ));
      if (fill < 97.0)
        tb_error("demand", $sformatf(
                 "sf %06h: %.2f%% of slots carry a burst, target 97%%", plan.sf, fill));
    end
  endtask

  // Checks VBDC conservation late in the window once the last plan has left
  task conservation_point();
    while (env.window_open() && env.scoreboard.expected.num() > 0)
      repeat (32) @(posedge env.sys.clk);
    repeat (32) @(posedge env.sys.clk);
    if (env.window_open()) env.check_vbdc_conservation();
  endtask

  function void report_figures(string what);
    $display(
        "%s figure: %0d plans, lowest fill %.2f%%, guarantee checked in %0d group plans, %0d missed, smallest margin %0d bursts",
        what, plans_measured, fill_lowest, guarantee_groups, guarantee_misses, guarantee_margin);
  endfunction

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  task stage_carriers(int unsigned per_class[NumClasses]);
    int unsigned carrier = 0;
    foreach (per_class[k])
      for (int unsigned i = 0; i < per_class[k]; i++) env.oc_stage_carrier(carrier++, k, 1'b1);
  endtask

  // Guarantees near share percent of the slots in total, caps from the
  // guarantee up, weights 1 to 8
  task stage_random_groups(int unsigned slots, int unsigned share);
    int unsigned mean = slots * share / 100 / NumGroups;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      int unsigned guarantee = urand_range(mean / 2, mean + mean / 2);
      int unsigned cap = chance(70) ? NumSlots : urand_range(guarantee, 3 * guarantee + 8);
      env.oc_stage_group(g, guarantee, cap, urand_range(1, 8));
    end
  endtask

endclass

// -----------------------------------------------------------------------------
// Random load of every capacity class with table, register and terminal churn
// -----------------------------------------------------------------------------
class oc_test_passes_random extends oc_test_demand;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.superframes = 10;
    cfg.tick_cycles = 100;
  endfunction

  task random_group();
    int unsigned cap;
    case ($urandom % 4)
      0:       cap = 0;
      1:       cap = urand_range(1, 40);
      2:       cap = urand_range(40, 400);
      default: cap = NumSlots;
    endcase
    env.oc_stage_group(urand_range(0, NumGroups - 1), urand_range(0, 60), cap, urand_range(0, 8));
  endtask

  task demand_messages();
    int unsigned count = urand_range(0, cfg.max_messages);
    for (int unsigned i = 0; i < count && env.window_open(); i++) begin
      bit          found;
      int unsigned tid = pick_present(found);
      if (chance(50)) send_rbdc(tid, urand_range(0, 3000));
      else send_vbdc(tid, chance(80) ? urand_range(1, 6000) : urand_range(6000, 60_000));
    end
    env.ingest.stop();
  endtask

  virtual task body();
    int unsigned population;
    bit          found;
    bit          ok;

    bring_up();
    env.write_reg(RegMcsConfig, urand_range(0, 16) | (urand_range(0, 5) << 8) | (urand_range(0, 3
                  ) << 12));
    env.write_reg(RegFcaMax, urand_range(0, 6));
    env.write_reg(RegRbdcTimeout, urand_range(1, 12));
    stage_modcod_ladder();
    stage_random_carriers(urand_range(3, 12));
    for (int unsigned i = 0; i < 24; i++) random_group();
    env.oc_commit(cfg.first_sf);
    env.collect_responses();

    population = urand_range(cfg.terminals / 4, cfg.terminals / 2);
    for (int unsigned i = 0; i < population; i++) random_logon(pick_absent(found));
    env.collect_responses();
    for (int unsigned tid = 0; tid < cfg.terminals; tid++) begin
      if (!env.model.term[tid].present) continue;
      if (chance(80)) random_report(tid);
      if (chance(40)) send_rbdc(tid, urand_range(0, 3000));
      if (chance(40)) send_vbdc(tid, urand_range(1, 20_000));
    end
    env.ingest.stop();

    env.start_time(cfg.first_sf);
    for (int unsigned i = 0; i < cfg.superframes; i++) begin
      env.wait_window(ok);
      if (!ok) break;
      random_window();
      if (chance(30) && env.window_open()) env.write_reg(RegFcaMax, urand_range(0, 6));
      if (chance(20) && env.window_open()) begin
        for (int unsigned j = urand_range(1, 4); j > 0; j--) random_group();
        env.oc_commit(env.model.next_target + sf_t'(urand_range(0, 2)));
        env.collect_responses();
      end
      demand_messages();
      conservation_point();
      env.check_window_end();
      if (i + 1 < cfg.superframes) @(env.hub.superframe_started);
    end
    env.finish();
    $display(
        "passes figure: unplaced RBDC %0d VBDC %0d FCA %0d, VBDC granted %0d bytes, settle shortfall %0d",
        env.model.counter[CntUnplacedRbdc], env.model.counter[CntUnplacedVbdc],
        env.model.counter[CntUnplacedFca], env.model.counter[CntVbdcGranted],
        env.model.passes.settle_shortfall);
  endtask

endclass

// -----------------------------------------------------------------------------
// RBDC timeout in the superframe of a renewal
// -----------------------------------------------------------------------------
class oc_test_rbdc_timeout extends oc_test_demand;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm   = 0;
    cfg.tick_cycles = 60;
  endfunction

  // Terminal 1 is never renewed, 2 is renewed right after the scan that finds
  // it expired, 3 is renewed one superframe before it would expire, 4 is
  // renewed after expiring, and 5 asks above its RBDC maximum.
  virtual task body();
    oc_plan_txn plan;
    sf_t        computing;
    sf_t        sf;
    bit         ok;

    bring_up();
    env.write_reg(RegEsn0Init, esn0_word(HighEsn0));
    env.write_reg(RegRbdcTimeout, 2);
    env.write_reg(RegFcaMax, 0);
    stage_modcod_ladder();
    env.oc_stage_carrier(0, 0, 1'b1);
    env.oc_stage_carrier(1, 0, 1'b1);
    env.oc_stage_group(0, NumSlots, NumSlots, 1);
    env.oc_commit(cfg.first_sf);
    for (int unsigned tid = 1; tid <= 4; tid++) env.oc_logon(tid, 0, 0, 4096, 0);
    env.oc_logon(5, 0, 0, kbps_for(2), 0);
    env.collect_responses();

    env.start_time(cfg.first_sf);
    env.wait_window(ok);
    for (int unsigned tid = 1; tid <= 5; tid++) send_rbdc(tid, kbps_for(5));
    next_plan(plan);
    for (int unsigned tid = 1; tid <= 4; tid++) check_rbdc(plan, tid, 5, "rbdc");
    check_rbdc(plan, 5, 2, "rbdc");

    // Second scan: only 3 is live. 2 is renewed as soon as ingest resumes.
    send_rbdc(3, kbps_for(7));
    sf = env.model.next_target;
    env.ingest.stop();
    env.check_window_end();
    @(env.hub.superframe_started);
    env.wait_plan_computing(computing);
    if (computing != sf)
      tb_error("rbdc", $sformatf("plan %06h computing, want %06h", computing, sf));
    send_rbdc(2, kbps_for(4));
    env.ingest.stop();
    env.wait_window(ok);
    env.wait_emitted(sf, plan);
    check_rbdc(plan, 1, 0, "rbdc");
    check_rbdc(plan, 2, 0, "rbdc");
    check_rbdc(plan, 3, 7, "rbdc");
    check_rbdc(plan, 4, 0, "rbdc");
    check_rbdc(plan, 5, 0, "rbdc");

    // Third scan: the renewal of 2 stamped in its expiry superframe is live
    send_rbdc(4, kbps_for(3));
    next_plan(plan);
    check_rbdc(plan, 1, 0, "rbdc");
    check_rbdc(plan, 2, 4, "rbdc");
    check_rbdc(plan, 3, 0, "rbdc");
    check_rbdc(plan, 4, 3, "rbdc");

    // Fourth scan: everything has expired
    next_plan(plan);
    for (int unsigned tid = 1; tid <= 5; tid++) check_rbdc(plan, tid, 0, "rbdc");

    // A timeout of 0 never lets a request live
    env.write_reg(RegRbdcTimeout, 0);
    send_rbdc(1, kbps_for(2));
    next_plan(plan);
    check_rbdc(plan, 1, 0, "rbdc");
    env.finish();
  endtask

endclass

// -----------------------------------------------------------------------------
// Logoff with backlog while the passes run, then a logon to the same tid
// -----------------------------------------------------------------------------
class oc_test_logoff_backlog extends oc_test_demand;

  localparam int unsigned Leaver = 7;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm   = 0;
    cfg.tick_cycles = 100;
  endfunction

  function longint unsigned granted_to(oc_plan_txn plan, int unsigned tid);
    longint unsigned bytes = 0;
    if (plan == null) return 0;
    foreach (plan.entries[i]) if (plan.entries[i].tid == tid) bytes += plan.entries[i].vbdc_bytes;
    return bytes;
  endfunction

  task wait_status(int unsigned bit_index, bit value, int unsigned limit, string what);
    logic            [31:0] status;
    longint unsigned        begin_cycle = env.sys.cycle;
    do begin
      env.read_reg(RegStatus, status);
      if (env.sys.cycle - begin_cycle > limit) begin
        tb_error("logoff", $sformatf("%s: STATUS %02h", what, status[7:0]));
        return;
      end
    end while (status[bit_index] != value);
  endtask

  virtual task body();
    oc_plan_txn             plan;
    sf_t                    computing;
    sf_t                    sf;
    logic            [31:0] status;
    longint unsigned        backlog = 100_000;
    longint unsigned        discarded_before;
    longint unsigned        discarded_after;
    bit                     ok;

    // The leaver sits alone in group 0 with a VBDC backlog of several plans.
    // Forty terminals of group 1 keep the passes busy for thousands of cycles.
    bring_up();
    env.write_reg(RegEsn0Init, esn0_word(HighEsn0));
    env.write_reg(RegFcaMax, 0);
    env.write_reg(RegRbdcTimeout, 255);
    env.axil.max_delay = 0;
    stage_modcod_ladder();
    stage_carriers('{3, 0, 1, 0, 0, 0});
    env.oc_stage_group(0, 6, 20, 2);
    env.oc_stage_group(1, 50, NumSlots, 1);
    env.oc_commit(cfg.first_sf);
    env.oc_logon(Leaver, 0, 0, 0, 0);
    for (int unsigned tid = 100; tid < 140; tid++) env.oc_logon(tid, 1, 0, 8000, 0);
    env.collect_responses();

    env.start_time(cfg.first_sf);
    env.wait_window(ok);
    send_vbdc(Leaver, int'(backlog));
    for (int unsigned tid = 100; tid < 140; tid++) send_rbdc(tid, kbps_for(12));
    next_plan(plan);
    backlog -= granted_to(plan, Leaver);

    // Logoff once the hold has ended and the passes run
    sf = env.model.next_target;
    env.check_window_end();
    @(env.hub.superframe_started);
    env.wait_plan_computing(computing);
    wait_status(3, 1'b0, 40_000, "hold never ended");
    env.oc_logoff(Leaver);
    env.collect_responses();
    env.read_reg(RegStatus, status);
    if (!status[2])
      tb_error("logoff", "plan finished before the logoff was answered; no pass was running");

    // Refused while leaving, and its ingest is dropped
    env.oc_logon(Leaver, 0, 0, 0, 0);
    env.collect_responses();
    send_vbdc(Leaver, 5000);
    env.ingest.stop();
    env.wait_window(ok);
    env.wait_emitted(sf, plan);
    if (granted_to(plan, Leaver) == 0)
      tb_error("logoff", $sformatf("sf %06h: the leaver lost its bursts in its last plan", sf));
    backlog -= granted_to(plan, Leaver);

    // The next scan settles the last grants and discards the rest. A logon
    // pushed in its hold waits for the scan and then succeeds.
    read_count(CntVbdcDiscarded, discarded_before);
    sf = env.model.next_target;
    env.check_window_end();
    @(env.hub.superframe_started);
    wait_status(3, 1'b1, 4000, "hold never seen");
    env.predict_through(sf + 1'b1);
    env.oc_logon(Leaver, 0, 0, 0, 0);
    wait_status(3, 1'b0, 40_000, "hold never ended");
    env.collect_responses();
    send_vbdc(Leaver, 5000);
    env.ingest.stop();
    env.wait_window(ok);
    env.wait_emitted(sf, plan);
    read_count(CntVbdcDiscarded, discarded_after);
    if (discarded_after - discarded_before != backlog)
      tb_error("logoff", $sformatf(
               "VBDC_DISCARDED rose by %0d, want the %0d bytes left",
               discarded_after - discarded_before,
               backlog
               ));
    if (category_count(plan, Leaver, CatVbdc) != 0)
      tb_error("logoff", $sformatf("sf %06h: the removed terminal got bursts", sf));

    // The new session has only its own 5000 bytes
    next_plan(plan);
    if (granted_to(plan, Leaver) != 5000)
      tb_error("logoff", $sformatf(
               "sf %06h: %0d bytes granted to the new session, want 5000",
               env.model.next_target - 1'b1,
               granted_to(
                   plan, Leaver
               )
               ));
    $display("logoff figure: %0d bytes discarded at the scan after the logoff",
             discarded_after - discarded_before);
    env.axil.max_delay = cfg.axi_delay;
    env.finish();
  endtask

endclass

// -----------------------------------------------------------------------------
// Deadline expiring in each pass after CRA
// -----------------------------------------------------------------------------
class oc_test_deadline_pass extends oc_test_demand;

  localparam int unsigned Bursts = 9;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm   = 0;
    cfg.tick_cycles = 100;
  endfunction

  task next_cycles(output int unsigned cycles, input string what);
    oc_plan_txn plan;
    logic [31:0] value;
    next_plan(plan);
    env.read_counter(CntLastPlanCycles, value);
    cycles = value;
    if (plan != null && plan.cra_only)
      tb_error("deadline", $sformatf("%s plan %06h finished CRA-only", what, plan.sf));
  endtask

  // Demand of the pass under test, for every terminal of groups 0 and 1
  task demand(int unsigned pass);
    for (int unsigned tid = 0; tid < 128; tid++) begin
      if (pass == 0 || pass == 2) send_rbdc(tid, kbps_for(Bursts));
      if (pass == 1 || pass == 3) send_vbdc(tid, Bursts * TopPayload);
    end
    env.ingest.stop();
  endtask

  // Pass 0 RBDC guarantee, 1 VBDC guarantee, 2 RBDC weighted, 3 VBDC
  // weighted, 4 FCA. Only that pass has work after CRA, and group 1 reaches
  // its cap so that a deficit and a start group are left over.
  task one_pass(int unsigned pass, string name);
    oc_plan_txn             plan;
    int unsigned            base;
    int unsigned            full;
    int unsigned            deadline;
    longint unsigned        earlier;
    longint unsigned        later;
    logic            [31:0] data;
    sf_t                    aborted;

    if (pass < 2) begin
      env.oc_stage_group(0, NumSlots, NumSlots, 0);
      env.oc_stage_group(1, 100, 100, 0);
    end else begin
      env.oc_stage_group(0, 0, NumSlots, 3);
      env.oc_stage_group(1, 0, 64 + 100, 2);
    end
    env.oc_commit(env.model.next_target);
    env.collect_responses();
    env.write_reg(RegFcaMax, 0);
    next_cycles(base, name);

    if (pass == 4) env.write_reg(RegFcaMax, Bursts);
    demand(pass);
    next_cycles(full, name);

    // Half-way through the added work lands inside the pass, because the
    // passes after it have at most a few hundred cycles of list walking.
    deadline = base + (full - base) / 2;
    env.write_reg(RegDeadline, deadline);
    env.write_reg(RegIrqStatus, 1 << IrqDeadline);
    read_count(CntPlansCraOnly, earlier);
    aborted = env.model.next_target;
    env.model.abort_target[aborted] = 1'b1;
    if (pass == 1 || pass == 3) demand(pass);
    next_plan(plan);
    if (plan != null && !plan.cra_only)
      tb_error("deadline", $sformatf("%s: plan %06h not CRA-only", name, aborted));
    read_count(CntPlansCraOnly, later);
    env.read_reg(RegIrqStatus, data);
    if (later != earlier + 1 || !data[IrqDeadline])
      tb_error("deadline", $sformatf(
               "%s: PLANS_CRA_ONLY rose by %0d, IRQ_STATUS %02h", name, later - earlier, data[7:0]
               ));

    // The next complete plan starts from the pointers, deficits and start
    // groups as they were before the aborted plan
    env.write_reg(RegDeadline, 800_000);
    next_plan(plan);
    if (plan != null && plan.cra_only)
      tb_error("deadline", $sformatf("%s: plan %06h after the abort is CRA-only", name, plan.sf));

    // Demand off for the next pass
    if (pass == 0 || pass == 2) for (int unsigned tid = 0; tid < 128; tid++) send_rbdc(tid, 0);
    env.ingest.stop();
    $display(
        "deadline figure: %s pass, %0d cycles without its work and %0d with it, DEADLINE %0d aborted plan %06h",
        name, base, full, deadline, aborted);
  endtask

  virtual task body();
    bit ok;

    bring_up();
    env.write_reg(RegEsn0Init, esn0_word(HighEsn0));
    env.write_reg(RegRbdcTimeout, 255);
    env.write_reg(RegIrqEnable, 1 << IrqDeadline);
    stage_modcod_ladder();
    stage_carriers('{3, 2, 0, 0, 0, 0});
    env.oc_commit(cfg.first_sf);
    for (int unsigned tid = 0; tid < 128; tid++) env.oc_logon(tid, tid / 64, 200, 8000, 0);
    env.collect_responses();

    env.start_time(cfg.first_sf);
    env.wait_window(ok);
    one_pass(0, "RBDC guarantee");
    one_pass(1, "VBDC guarantee");
    one_pass(2, "RBDC weighted");
    one_pass(3, "VBDC weighted");
    one_pass(4, "FCA");
    env.finish();
  endtask

endclass

// -----------------------------------------------------------------------------
// Weight 0 with demand above the guarantee
// -----------------------------------------------------------------------------
class oc_test_weight_zero extends oc_test_demand;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm   = 0;
    cfg.superframes = 5;
  endfunction

  // Group 0 (weight 0, guarantee 10): eight terminals of one CRA burst and
  // nine RBDC bursts get their CRA and two RBDC bursts. Group 1 (weight 0, no
  // guarantee) gets its CRA only. Group 2 (weight 2) gets all it asks for:
  // 8 CRA, 40 RBDC, 24 VBDC and 32 FCA bursts.
  virtual task body();
    oc_plan_txn             plan;
    logic            [31:0] cycles;
    longint unsigned        cra_only;
    bit                     ok;

    bring_up();
    env.write_reg(RegEsn0Init, esn0_word(HighEsn0));
    env.write_reg(RegRbdcTimeout, 255);
    env.write_reg(RegFcaMax, 4);
    stage_modcod_ladder();
    stage_carriers('{2, 0, 0, 1, 0, 0});
    env.oc_stage_group(0, 10, NumSlots, 0);
    env.oc_stage_group(1, 0, NumSlots, 0);
    env.oc_stage_group(2, 0, NumSlots, 2);
    env.oc_commit(cfg.first_sf);
    for (int unsigned tid = 0; tid < 8; tid++) env.oc_logon(tid, 0, kbps_for(1), 8000, 0);
    for (int unsigned tid = 8; tid < 12; tid++) env.oc_logon(tid, 1, kbps_for(1), 8000, 0);
    for (int unsigned tid = 12; tid < 20; tid++) env.oc_logon(tid, 2, kbps_for(1), 8000, 0);
    env.collect_responses();

    // Requests are stamped with hub time, so they go in once it runs
    env.start_time(cfg.first_sf);
    env.wait_window(ok);
    for (int unsigned tid = 0; tid < 12; tid++) send_rbdc(tid, kbps_for(9));
    for (int unsigned tid = 12; tid < 20; tid++) send_rbdc(tid, kbps_for(5));
    for (int unsigned i = 0; i < cfg.superframes; i++) begin
      for (int unsigned tid = 0; tid < 20; tid++) send_vbdc(tid, 3 * TopPayload);
      next_plan(plan);
      if (plan == null) continue;
      if (plan.cra_only) tb_error("weight", $sformatf("plan %06h finished CRA-only", plan.sf));
      check_group(plan, 0, 10, 0, "weight");
      check_group(plan, 1, 4, 0, "weight");
      check_group(plan, 2, 104, 32, "weight");
      env.read_counter(CntLastPlanCycles, cycles);
      $display("weight figure: sf %06h complete with %0d records in %0d cycles", plan.sf,
               plan.records, cycles);
    end
    read_count(CntPlansCraOnly, cra_only);
    if (cra_only != 0) tb_error("weight", $sformatf("PLANS_CRA_ONLY is %0d", cra_only));
    env.finish();
  endtask

endclass

// -----------------------------------------------------------------------------
// Caps below guarantees, a cap below the CRA and a cap of 0
// -----------------------------------------------------------------------------
class oc_test_cap_guarantee extends oc_test_demand;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm   = 0;
    cfg.superframes = 3;
  endfunction

  // Group     guarantee cap  weight  terminals  CRA  asks               total
  // 0         20        12   2       0-3        4    36 RBDC            12
  // 1         8         8    1       4          10   5 RBDC             10
  // 2         15        40   0       5-8        4    36 RBDC            15
  // 3         0         25   3       9-12       4    20 RBDC, FCA       25
  // 4         5         4096 1       13-14      2    6 VBDC, 4 FCA      12
  // 5         30        0    5       15         1    9 RBDC             1
  virtual task body();
    oc_plan_txn plan;
    bit         ok;

    bring_up();
    env.write_reg(RegEsn0Init, esn0_word(HighEsn0));
    env.write_reg(RegRbdcTimeout, 255);
    env.write_reg(RegFcaMax, 2);
    stage_modcod_ladder();
    stage_carriers('{2, 0, 1, 0, 0, 0});
    env.oc_stage_group(0, 20, 12, 2);
    env.oc_stage_group(1, 8, 8, 1);
    env.oc_stage_group(2, 15, 40, 0);
    env.oc_stage_group(3, 0, 25, 3);
    env.oc_stage_group(4, 5, NumSlots, 1);
    env.oc_stage_group(5, 30, 0, 5);
    env.oc_commit(cfg.first_sf);
    for (int unsigned tid = 0; tid < 4; tid++) env.oc_logon(tid, 0, kbps_for(1), 8000, 0);
    env.oc_logon(4, 1, kbps_for(10), 8000, 0);
    for (int unsigned tid = 5; tid < 9; tid++) env.oc_logon(tid, 2, kbps_for(1), 8000, 0);
    for (int unsigned tid = 9; tid < 13; tid++) env.oc_logon(tid, 3, kbps_for(1), 8000, 0);
    for (int unsigned tid = 13; tid < 15; tid++) env.oc_logon(tid, 4, kbps_for(1), 8000, 0);
    env.oc_logon(15, 5, kbps_for(1), 8000, 0);
    env.collect_responses();
    env.start_time(cfg.first_sf);
    env.wait_window(ok);
    for (int unsigned tid = 0; tid < 9; tid++) send_rbdc(tid, kbps_for(9));
    send_rbdc(4, kbps_for(5));
    for (int unsigned tid = 9; tid < 13; tid++) send_rbdc(tid, kbps_for(5));
    send_rbdc(15, kbps_for(9));
    for (int unsigned i = 0; i < cfg.superframes; i++) begin
      for (int unsigned tid = 13; tid < 15; tid++) send_vbdc(tid, 3 * TopPayload);
      next_plan(plan);
      check_group(plan, 0, 12, 0, "cap");
      check_group(plan, 1, 10, 0, "cap");
      check_group(plan, 2, 15, 0, "cap");
      check_group(plan, 3, 25, 1, "cap");
      check_group(plan, 4, 12, 4, "cap");
      check_group(plan, 5, 1, 0, "cap");
    end
    env.finish();
  endtask

endclass

// -----------------------------------------------------------------------------
// Deficit left by a cap, kept through a plan with an empty list
// -----------------------------------------------------------------------------
class oc_test_deficit_carry extends oc_test_demand;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm = 0;
  endfunction

  // One class-5 carrier holds 10 slots. Group 0 (weight 8, cap 3) and group 1
  // (weight 1) ask for RBDC only. Group 0 stops at its cap with 5 of its 8
  // units of deficit left. Its list is empty in the second plan, which does
  // not clear the deficit, so with its cap lifted it starts the third plan
  // with 13 units and takes all 10 slots.
  virtual task body();
    oc_plan_txn plan;
    bit         ok;

    bring_up();
    env.write_reg(RegEsn0Init, esn0_word(HighEsn0));
    env.write_reg(RegRbdcTimeout, 255);
    env.write_reg(RegFcaMax, 0);
    stage_modcod_ladder();
    env.oc_stage_carrier(0, 5, 1'b1);
    env.oc_stage_group(0, 0, 3, 8);
    env.oc_stage_group(1, 0, NumSlots, 1);
    env.oc_commit(cfg.first_sf);
    for (int unsigned tid = 0; tid < 8; tid++) env.oc_logon(tid, tid / 4, 0, 8000, 5);
    env.collect_responses();

    env.start_time(cfg.first_sf);
    env.wait_window(ok);
    for (int unsigned tid = 0; tid < 8; tid++) send_rbdc(tid, kbps_for(5));
    next_plan(plan);
    check_group(plan, 0, 3, 0, "deficit");
    check_group(plan, 1, 7, 0, "deficit");

    for (int unsigned tid = 0; tid < 4; tid++) send_rbdc(tid, 0);
    next_plan(plan);
    check_group(plan, 0, 0, 0, "deficit");
    check_group(plan, 1, 10, 0, "deficit");

    env.oc_stage_group(0, 0, NumSlots, 8);
    env.oc_commit(env.model.next_target);
    env.collect_responses();
    for (int unsigned tid = 0; tid < 4; tid++) send_rbdc(tid, kbps_for(5));
    next_plan(plan);
    check_group(plan, 0, 10, 0, "deficit");
    check_group(plan, 1, 0, 0, "deficit");
    env.finish();
  endtask

endclass

// -----------------------------------------------------------------------------
// Deficit cleared when the guarantee pass empties the list
// -----------------------------------------------------------------------------
class oc_test_deficit_guarantee extends oc_test_demand;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm = 0;
  endfunction

  task stage_group_zero(int unsigned guarantee);
    env.oc_stage_group(0, guarantee, NumSlots, 8);
    env.oc_commit(env.model.next_target);
    env.collect_responses();
  endtask

  // As in the deficit test, one class-5 carrier holds 10 slots and group 0
  // (weight 8) leaves a plan with 5 units of deficit at its cap. Its guarantee
  // then serves its whole demand, so its list empties in the guarantee pass
  // and the deficit is cleared. Back to weighted service, it starts from 8
  // units, takes 8 slots, group 1 one, and group 0 the last.
  virtual task body();
    oc_plan_txn plan;
    bit         ok;

    bring_up();
    env.write_reg(RegEsn0Init, esn0_word(HighEsn0));
    env.write_reg(RegRbdcTimeout, 255);
    env.write_reg(RegFcaMax, 0);
    stage_modcod_ladder();
    env.oc_stage_carrier(0, 5, 1'b1);
    env.oc_stage_group(0, 0, 3, 8);
    env.oc_stage_group(1, 0, NumSlots, 1);
    env.oc_commit(cfg.first_sf);
    for (int unsigned tid = 0; tid < 8; tid++) env.oc_logon(tid, tid / 4, 0, 8000, 5);
    env.collect_responses();

    env.start_time(cfg.first_sf);
    env.wait_window(ok);
    for (int unsigned tid = 0; tid < 8; tid++) send_rbdc(tid, kbps_for(5));
    next_plan(plan);
    check_group(plan, 0, 3, 0, "deficit");
    check_group(plan, 1, 7, 0, "deficit");

    stage_group_zero(NumSlots);
    for (int unsigned tid = 0; tid < 4; tid++) send_rbdc(tid, kbps_for(1));
    next_plan(plan);
    check_group(plan, 0, 4, 0, "deficit");
    check_group(plan, 1, 6, 0, "deficit");

    stage_group_zero(0);
    for (int unsigned tid = 0; tid < 4; tid++) send_rbdc(tid, kbps_for(5));
    next_plan(plan);
    check_group(plan, 0, 9, 0, "deficit");
    check_group(plan, 1, 1, 0, "deficit");
    env.finish();
  endtask

endclass

// -----------------------------------------------------------------------------
// Fill and guarantees under a load 20% and more above capacity
// -----------------------------------------------------------------------------
class oc_test_demand_load extends oc_test_demand;

  int unsigned per_class[NumClasses] = '{1, 2, 3, 4, 4, 6};

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm   = 0;
    cfg.superframes = 6;
    cfg.tick_cycles = 150;
  endfunction

  // Every terminal is present. class_min follows the slots of each class,
  // and the held Es/N0 keeps every class from class_min up usable.
  task population(int unsigned slots);
    int unsigned class_slots[NumClasses];
    int unsigned tid = 0;
    foreach (per_class[k]) class_slots[k] = per_class[k] * (NumUnits >> k);
    for (int unsigned k = 0; k < NumClasses; k++) begin
      int unsigned count = (k == NumClasses - 1) ? cfg.terminals - tid :
          (cfg.terminals * class_slots[k] + slots / 2) / slots;
      for (int unsigned i = 0; i < count && tid < cfg.terminals; i++) begin
        env.write_reg(RegEsn0Init, esn0_word(int'(urand_range(200, 600))));
        env.oc_logon(tid, tid % NumGroups, urand_range(0, 300), 8000, k);
        tid++;
      end
    end
    env.collect_responses();
  endtask

  // Per terminal about 1.5 times its share of the slots, in RBDC and VBDC.
  // VBDC tops the settled backlog up, so the load stays near that level.
  task demand(int unsigned slots);
    int unsigned share = (slots * 3) / (2 * cfg.terminals) + 1;
    for (int unsigned tid = 0; tid < cfg.terminals; tid++) begin
      int unsigned bursts = urand_range(share / 2, share + share / 2);
      int unsigned rbdc = urand_range(0, bursts);
      int unsigned want = (bursts - rbdc) * 900;
      int unsigned backlog = env.model.term[tid].backlog - env.model.passes.settle[tid];
      send_rbdc(tid, rbdc * 25 * 900 / 64);
      if (want > backlog) send_vbdc(tid, want - backlog);
    end
    env.ingest.stop();
  endtask

  virtual task body();
    oc_plan_txn  plan;
    int unsigned slots = 0;
    bit          ok;

    foreach (per_class[k]) slots += per_class[k] * (NumUnits >> k);
    bring_up();
    env.write_reg(RegRbdcTimeout, 255);
    env.write_reg(RegFcaMax, urand_range(1, 4));
    stage_modcod_ladder();
    stage_carriers(per_class);
    stage_random_groups(slots, 70);
    env.oc_commit(cfg.first_sf);
    env.collect_responses();
    population(slots);

    env.start_time(cfg.first_sf);
    env.wait_window(ok);
    for (int unsigned i = 0; i < cfg.superframes; i++) begin
      demand(slots);
      conservation_point();
      next_plan(plan);
      measure(plan, 1'b1);
    end
    env.finish();
    report_figures("load");
  endtask

endclass

// -----------------------------------------------------------------------------
// Full size: 8,192 terminals on 4,090 slots with every class demanded
// -----------------------------------------------------------------------------
class oc_test_demand_full extends oc_test_demand;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.tick_cycles = 400;
    cfg.lead        = 16;
    cfg.superframes = 2;
    cfg.axi_delay   = 0;
    cfg.ingest_gap  = 0;
    cfg.stall_ppm   = 0;
    cfg.plan_ready  = 90;
    cfg.list_ready  = 90;
  endfunction

  // The hold covers the drain and the scan, about 18,000 cycles at full size
  task measure_hold();
    logic            [31:0] status;
    longint unsigned        begin_cycle = env.sys.cycle;
    longint unsigned        rise;
    longint unsigned        hold;
    do env.read_reg(RegStatus, status); while (!status[3] && env.sys.cycle - begin_cycle < 20_000);
    if (!status[3]) begin
      tb_error("full", "STATUS.hold never set by the first plan");
      return;
    end
    rise = env.sys.cycle;
    do env.read_reg(RegStatus, status); while (status[3] && env.sys.cycle - rise < 200_000);
    hold = env.sys.cycle - rise;
    $display(
        "scan figure: STATUS.hold high for %0d cycles with %0d terminals, %.2f cycles a terminal",
        hold, cfg.terminals, real'(hold) / cfg.terminals);
    if (cfg.terminals == NumTerminals && hold > 19_800)
      tb_error("full", $sformatf("hold of %0d cycles, over 18000 by more than 10%%", hold));
  endtask

  virtual task body();
    int unsigned        per_class                     [NumClasses] = '{4, 7, 10, 12, 12, 17};
    int unsigned        slots = 0;
    logic        [31:0] cycles;
    bit                 ok;
    bit                 skew = $test$plusargs("SKEW");

    foreach (per_class[k]) slots += per_class[k] * (NumUnits >> k);
    bring_up();
    env.write_reg(RegEsn0Init, esn0_word(2047));
    env.write_reg(RegRbdcTimeout, 255);
    stage_modcod_ladder();
    stage_carriers(per_class);
    stage_random_groups(slots, 60);
    env.oc_commit(cfg.first_sf);
    env.collect_responses();

    // CRA on one terminal in eight, RBDC and VBDC on half each, FCA on all.
    // With +SKEW only one terminal in sixteen may use class 0, and those ask
    // for CRA alone, so the other classes fill while class 0 has room and
    // most visits end in failed searches.
    for (int unsigned tid = 0; tid < cfg.terminals; tid++) begin
      int unsigned class_min = (tid % 3 == 0) ? urand_range(0, 5) : 0;
      if (skew) class_min = (tid % 16 == 0) ? 0 : urand_range(1, 5);
      env.oc_logon(tid, urand_range(0, NumGroups - 1), (tid % 8 == 0) ? urand_range(40, 150) : 0,
                   8000, class_min);
    end
    env.collect_responses();
    for (int unsigned tid = 0; tid < cfg.terminals; tid++) begin
      random_report(tid);
      if ((!skew || tid % 16 != 0) && tid % 4 != 0) send_vbdc(tid, urand_range(500, 4000));
    end
    env.ingest.stop();

    // RBDC requests are stamped with hub time, so they go in after the first plan
    env.start_time(cfg.first_sf);
    measure_hold();
    env.wait_window(ok);
    for (int unsigned tid = 1; tid < cfg.terminals; tid += 2)
      if (!skew || tid % 16 != 0) send_rbdc(tid, urand_range(50, 400));
    env.ingest.stop();
    env.check_window_end();

    for (int unsigned plans = 0; plans < cfg.superframes; plans++) begin
      @(env.hub.superframe_started);
      env.wait_window(ok);
      env.read_counter(CntLastPlanCycles, cycles);
      $display(
          "cycle figure: full-size plan %06h took %0d cycles from start to end (target 800000)",
          env.model.next_target - 1'b1, cycles);
      if (cycles > 800_000)
        tb_error("full", $sformatf("plan took %0d cycles, over the 800000-cycle target", cycles));
    end
    env.finish();
    foreach (env.scoreboard.emitted_log[sf]) measure(env.scoreboard.emitted_log[sf], 1'b1);
    report_figures("full");
    $display("full figure: unplaced CRA %0d RBDC %0d VBDC %0d FCA %0d over %0d plans",
             env.model.counter[CntUnplacedCra], env.model.counter[CntUnplacedRbdc],
             env.model.counter[CntUnplacedVbdc], env.model.counter[CntUnplacedFca],
             env.model.plans);
  endtask

endclass

// -----------------------------------------------------------------------------
// Long output stall under a demand load
// -----------------------------------------------------------------------------
class oc_test_demand_stall extends oc_test_stall;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm   = 0;
    cfg.tick_cycles = 60;
  endfunction

  virtual task body();
    bring_up();
    env.write_reg(RegRbdcTimeout, 255);
    stage_modcod_ladder();
    stage_random_carriers(4);
    for (int unsigned g = 0; g < NumGroups; g++)
      env.oc_stage_group(g, urand_range(0, 20), urand_range(10, 200), urand_range(0, 4));
    env.oc_commit(cfg.first_sf);
    fixed_population(64);
    for (int unsigned tid = 0; tid < 64; tid++) begin
      env.send_message(oc_ingest_driver::message(MsgRbdc, tid, urand_range(0, 2000)));
      env.send_message(oc_ingest_driver::message(MsgVbdc, tid, urand_range(0, 50_000)));
    end
    env.ingest.stop();
    env.write_reg(RegIrqEnable, (1 << IrqDropped) | (1 << IrqSkipped));
    env.start_time(cfg.first_sf);
    run_superframes(2, 1'b1);

    episode(1, 100);
    run_superframes(3, 1'b1);
    episode(0, 300);
    run_superframes(3, 1'b1);
    env.finish();
    $display(
        "demand stall figure: %0d plan headers offered after their superframe began, VBDC dropped %0d bytes",
        env.plan_sink.late_offers, env.model.counter[CntVbdcDropped]);
  endtask

endclass

// -----------------------------------------------------------------------------
// Commands and ingest across a plan start, and the hold length
// -----------------------------------------------------------------------------
class oc_test_hold_commands extends oc_test_demand;

  bit          pushes_done;
  int unsigned pushed;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm   = 0;
    cfg.tick_cycles = 60;
  endfunction

  // Group 31 keeps weight, guarantee and cap 0, so its terminals never get a
  // burst and a change to them leaves the plan the same on either side of
  // the start. Terminals 240 to 247 take the ingest, 200 to 239 the churn.
  task across_start(output longint unsigned hold);
    longint unsigned boundary;
    longint unsigned rise = 0;
    bit              ok;

    env.wait_window(ok);
    env.collect_responses();
    boundary = env.sys.cycle + env.hub.cycles_to_boundary();
    while (env.sys.cycle + 300 < boundary) @(posedge env.sys.clk);
    pushes_done = 1'b0;
    pushed = 0;
    hold = 0;
    fork
      begin
        for (int unsigned i = 0; i < 48; i++) begin
          while (env.want_responses.size() >= 12) @(posedge env.sys.clk);
          case (i % 4)
            0: env.push(OpNop, 0, 0);
            1: env.oc_stage_group(20 + i % 8, 10, 100, 1);
            2: env.oc_logon(200 + i / 2, 31, 0, 0, 0);
            default: env.oc_logoff(200 + (i - 1) / 2);
          endcase
          pushed++;
        end
        pushes_done = 1'b1;
      end
      begin
        while (!pushes_done || env.want_responses.size() > 0) begin
          env.collect_responses();
          @(posedge env.sys.clk);
        end
      end
      begin
        while (!pushes_done) begin
          send_vbdc(urand_range(240, 247), urand_range(1, 900));
          send_rbdc(urand_range(240, 247), urand_range(1, 900));
        end
        env.ingest.stop();
      end
      begin
        logic [31:0] status;
        while (!pushes_done || hold == 0) begin
          env.read_reg(RegStatus, status);
          if (status[3] && rise == 0) rise = env.sys.cycle;
          if (!status[3] && rise != 0 && hold == 0) hold = env.sys.cycle - rise;
          if (env.sys.cycle > boundary + 200_000) break;
        end
      end
    join
    env.check_free();
  endtask

  virtual task body();
    longint unsigned hold;
    oc_plan_txn      plan;
    bit              ok;

    bring_up();
    env.write_reg(RegEsn0Init, esn0_word(HighEsn0));
    env.write_reg(RegRbdcTimeout, 255);
    env.axil.max_delay = 0;
    stage_modcod_ladder();
    stage_carriers('{2, 1, 1, 1, 1, 1});
    for (int unsigned g = 0; g < 4; g++) env.oc_stage_group(g, 20, 200, g + 1);
    env.oc_commit(cfg.first_sf);
    for (int unsigned tid = 0; tid < 48; tid++) env.oc_logon(tid, tid % 4, kbps_for(1), 8000, 0);
    for (int unsigned tid = 240; tid < 248; tid++) env.oc_logon(tid, 31, 0, 8000, 0);
    env.collect_responses();
    env.start_time(cfg.first_sf);
    env.wait_window(ok);
    for (int unsigned tid = 0; tid < 48; tid++) send_rbdc(tid, kbps_for(3));
    next_plan(plan);

    for (int unsigned i = 0; i < 2; i++) begin
      across_start(hold);
      $display(
          "hold figure: %0d commands and ingest across a plan start, STATUS.hold high for %0d cycles with %0d terminals",
          pushed, hold, cfg.terminals);
      if (hold == 0) tb_error("hold", "STATUS.hold never seen around the plan start");
      @(env.hub.superframe_started);
    end
    env.axil.max_delay = cfg.axi_delay;
    env.finish();
  endtask

endclass

// -----------------------------------------------------------------------------
// VBDC conservation at the largest backlog and a lowered limit
// -----------------------------------------------------------------------------
class oc_test_vbdc_limit extends oc_test_demand;

  localparam int unsigned MaxBytes    = 24'hFF_FFFF;
  localparam int unsigned LowLimit    = 5000;
  localparam int unsigned Repeats     = 65;
  localparam int unsigned GroupBursts = 40;

  // Drained and Refilled are settled to zero under the lowered limit, Leaver
  // logs off with its backlog, and Overflow clips more than 2^24 - 1 bytes
  // with one message at the end.
  localparam int unsigned Drained     = 10;
  localparam int unsigned Refilled    = 11;
  localparam int unsigned Overflow    = 12;
  localparam int unsigned Leaver      = 13;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm = 0;
  endfunction

  static function longint unsigned granted_to(oc_plan_txn plan, int unsigned tid);
    longint unsigned bytes = 0;
    if (plan == null) return 0;
    foreach (plan.entries[i]) if (plan.entries[i].tid == tid) bytes += plan.entries[i].vbdc_bytes;
    return bytes;
  endfunction

  task check_granted(oc_plan_txn plan, int unsigned tid, longint unsigned want);
    if (plan != null && granted_to(plan, tid) != want)
      tb_error("vbdc", $sformatf(
               "sf %06h tid %0d: %0d bytes granted, want %0d",
               plan.sf,
               tid,
               granted_to(
                   plan, tid
               ),
               want
               ));
  endtask

  // VBDC_CLIPPED against the model, modulo 2^32
  task read_clipped(output logic [31:0] value, output logic [31:0] short);
    repeat (8) @(posedge env.sys.clk);
    env.read_counter(CntVbdcClipped, value);
    short = 32'(env.model.counter[CntVbdcClipped]) - value;
  endtask

  virtual task body();
    oc_plan_txn             plan;
    logic            [31:0] data;
    logic            [31:0] clipped;
    logic            [31:0] short;
    longint unsigned        discarded_before;
    longint unsigned        discarded_after;
    longint unsigned        discard;
    longint unsigned        clip;
    bit                     ok;

    bring_up();
    env.write_reg(RegEsn0Init, esn0_word(HighEsn0));
    env.write_reg(RegFcaMax, 0);
    env.write_reg(RegVbdcLimit, MaxBytes);
    env.read_reg(RegVbdcLimit, data);
    stage_modcod_ladder();
    env.oc_stage_carrier(0, 0, 1'b1);
    env.oc_stage_group(0, GroupBursts, GroupBursts, 1);
    env.oc_commit(cfg.first_sf);
    for (int unsigned tid = Drained; tid <= Leaver; tid++) env.oc_logon(tid, 0, 0, 0, 0);
    env.collect_responses();
    env.start_time(cfg.first_sf);

    // Largest backlog everywhere, then enough clipped bytes to wrap the counter
    env.wait_window(ok);
    for (int unsigned tid = Drained; tid <= Leaver; tid++)
      for (int unsigned i = 0; i <= Repeats; i++) send_vbdc(tid, MaxBytes);
    env.ingest.stop();
    read_clipped(clipped, short);
    if (short != 0)
      tb_error("vbdc", $sformatf(
               "VBDC_CLIPPED %0d after filling, model %0d modulo 2^32",
               clipped,
               env.model.counter[CntVbdcClipped]
               ));
    if (env.model.counter[CntVbdcClipped] < 64'h1_0000_0000)
      tb_error("vbdc", "VBDC_CLIPPED was meant to wrap while filling");
    conservation_point();
    next_plan(plan);
    for (int unsigned tid = Drained; tid <= Leaver; tid++)
      check_granted(plan, tid, GroupBursts / 4 * TopPayload);
    next_plan(plan);

    // Limit lowered below the grants waiting to be settled
    env.write_reg(RegVbdcLimit, LowLimit);
    send_vbdc(Drained, 0);
    send_vbdc(Refilled, 100);
    env.ingest.stop();
    read_clipped(clipped, short);
    if (short != 0)
      tb_error("vbdc", $sformatf(
               "VBDC_CLIPPED %0d after lowering the limit, model %0d modulo 2^32",
               clipped,
               env.model.counter[CntVbdcClipped]
               ));
    if (env.model.passes.pending_shortfall() == 0)
      tb_error("vbdc", "no grant is waiting above the lowered limit");
    conservation_point();
    next_plan(plan);
    if (env.model.passes.settle_shortfall == 0)
      tb_error("vbdc", "settlement never stopped at zero");
    check_granted(plan, Drained, 0);
    check_granted(plan, Refilled, 0);

    // Under the lowered limit, Refilled clipping 2,000 bytes
    send_vbdc(Drained, 3000);
    send_vbdc(Refilled, 3000);
    send_vbdc(Refilled, 4000);
    env.ingest.stop();
    conservation_point();
    next_plan(plan);
    check_granted(plan, Drained, 3000);
    check_granted(plan, Refilled, LowLimit);
    next_plan(plan);

    // Logoff with a backlog far above the limit
    read_count(CntVbdcDiscarded, discarded_before);
    discard = env.model.term[Leaver].backlog - env.model.passes.settle[Leaver];
    env.oc_logoff(Leaver);
    env.collect_responses();
    conservation_point();
    next_plan(plan);
    read_count(CntVbdcDiscarded, discarded_after);
    if (discarded_after - discarded_before != discard)
      tb_error("vbdc", $sformatf(
               "VBDC_DISCARDED rose by %0d at the logoff, want %0d",
               discarded_after - discarded_before,
               discard
               ));
    check_granted(plan, Leaver, 0);

    // One message clipping more than 2^24 - 1 bytes
    clip = longint'(env.model.term[Overflow].backlog) + MaxBytes - LowLimit;
    if (clip <= MaxBytes)
      tb_error("vbdc", $sformatf("tid %0d would clip only %0d bytes", Overflow, clip));
    send_vbdc(Overflow, MaxBytes);
    env.ingest.stop();
    read_clipped(clipped, short);
    if (short == 32'(clip - MaxBytes))
      tb_error("vbdc", $sformatf(
               "one message clipped %0d bytes and VBDC_CLIPPED is short by %0d, exactly the excess over 2^24 - 1",
               clip,
               short
               ));
    else if (short != 0)
      tb_error("vbdc", $sformatf(
               "one message clipped %0d bytes and VBDC_CLIPPED is short by %0d", clip, short));
    $display(
        "vbdc figure: %0d bytes in, %0d counted twice, VBDC_CLIPPED %0d (model %0d), one message clipped %0d",
        env.model.vbdc_in,
        env.model.passes.settle_shortfall + env.model.passes.pending_shortfall(), clipped,
        env.model.counter[CntVbdcClipped], clip);
    next_plan(plan);
    env.finish();
  endtask

endclass

// -----------------------------------------------------------------------------
// VBDC grants of a plan dropped as late are granted again
// -----------------------------------------------------------------------------
class oc_test_vbdc_drop extends oc_test_demand;

  localparam int unsigned Tid              = 9;
  localparam int unsigned Bytes            = 120_000;
  localparam int unsigned Payload          = 500;
  localparam int unsigned StallSuperframes = 6;
  localparam int unsigned TailSuperframes  = 10;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.lead       = 3;
    cfg.min_lead   = 1;
    cfg.plan_ready = 100;
    cfg.list_ready = 100;
    cfg.stall_ppm  = 0;
  endfunction

  function void hold_sinks(bit hold);
    env.plan_sink.ready.held = hold;
    env.list_sink.ready.held = hold;
  endfunction

  // VBDC bytes of one terminal over every emitted plan
  function longint unsigned emitted_bytes(int unsigned tid, output int unsigned plans);
    longint unsigned bytes = 0;
    plans = 0;
    foreach (env.scoreboard.emitted_log[sf]) begin
      longint unsigned in_plan = 0;
      foreach (env.scoreboard.emitted_log[sf].entries[i]) begin
        entry_t entry = env.scoreboard.emitted_log[sf].entries[i];
        if (entry.tid == tid && entry.category == CatVbdc) in_plan += entry.vbdc_bytes;
      end
      if (in_plan != 0) plans++;
      bytes += in_plan;
    end
    return bytes;
  endfunction

  task wait_next_target(sf_t want);
    logic            [31:0] next;
    longint unsigned        begin_cycle = env.sys.cycle;
    do begin
      repeat (16) @(posedge env.sys.clk);
      env.read_reg(RegNextTarget, next);
      if (env.sys.cycle - begin_cycle > longint'(NumUnits) * cfg.tick_cycles) begin
        tb_error("vbdc", $sformatf("NEXT_TARGET %06h, want %06h", next[SfW-1:0], want));
        return;
      end
    end while (next[SfW-1:0] != want);
  endtask

  virtual task body();
    oc_plan_txn      plan;
    sf_t             stall_sf;
    int unsigned     stall_unit;
    sf_t             offered_sf;
    sf_t             dropped_sf;
    longint unsigned plans_dropped;
    longint unsigned vbdc_dropped;
    longint unsigned vbdc_granted;
    longint unsigned bytes;
    int unsigned     plans;
    int unsigned     skipped;

    // Tables, registers and one terminal without CRA or RBDC
    bring_up();
    env.write_reg(RegFcaMax, 0);
    env.oc_stage_carrier(2, 2, 1'b1);
    env.oc_stage_modcod(0, -2048, Payload);
    env.oc_stage_group(0, 0, NumSlots, 1);
    env.oc_commit(cfg.first_sf);
    env.oc_logon(Tid, 0, 0, 0, 0);
    env.collect_responses();
    env.start_time(cfg.first_sf);

    // Two plans emitted with both sinks ready
    run_superframes(2, 1'b0);
    env.wait_emitted(cfg.first_sf + sf_t'(cfg.lead), plan);
    env.wait_emitted(cfg.first_sf + sf_t'(cfg.lead) + 1, plan);

    // One message, then both sinks stall
    send_vbdc(Tid, Bytes);
    env.ingest.stop();
    env.check_window_end();
    stall_sf   = env.hub.current_sf;
    stall_unit = env.hub.unit;
    hold_sinks(1'b1);

    // The first plan with the backlog is offered and waits. The next one
    // fills the other buffer, and nothing starts after it.
    offered_sf = stall_sf + sf_t'(cfg.lead) + 1;
    dropped_sf = offered_sf + 1'b1;
    @(env.hub.superframe_started);
    @(env.hub.superframe_started);
    wait_next_target(dropped_sf + 1'b1);
    env.predict_through(dropped_sf + 1'b1);
    while (env.hub.current_sf != stall_sf + sf_t'(StallSuperframes)) @(env.hub.superframe_started);
    while (env.hub.unit < stall_unit) @(posedge env.sys.clk);

    // The waiting plan leaves late, the other one is dropped
    hold_sinks(1'b0);
    skipped = env.model.skip_late(env.hub.current_sf);
    env.wait_emitted(offered_sf, plan);
    run_superframes(TailSuperframes, 1'b0);
    env.finish();

    read_count(CntPlansDropped, plans_dropped);
    read_count(CntVbdcDropped, vbdc_dropped);
    read_count(CntVbdcGranted, vbdc_granted);
    bytes = emitted_bytes(Tid, plans);
    if (plans_dropped < 1 || vbdc_dropped == 0)
      tb_error("vbdc", $sformatf(
               "no plan with VBDC grants was dropped: PLANS_DROPPED %0d, VBDC_DROPPED %0d",
               plans_dropped,
               vbdc_dropped
               ));
    if (bytes != Bytes)
      tb_error("vbdc", $sformatf(
               "tid %0d was granted %0d bytes in %0d emitted plans, want %0d",
               Tid,
               bytes,
               plans,
               Bytes
               ));
    if (vbdc_granted != Bytes)
      tb_error("vbdc", $sformatf("VBDC_GRANTED %0d, want %0d", vbdc_granted, Bytes));
    $display(
        "vbdc drop figure: sf %06h dropped, %0d skipped, PLANS_DROPPED %0d, VBDC_DROPPED %0d, tid %0d granted %0d bytes in %0d emitted plans, VBDC_GRANTED %0d",
        dropped_sf, skipped, plans_dropped, vbdc_dropped, Tid, bytes, plans, vbdc_granted);
  endtask

endclass
