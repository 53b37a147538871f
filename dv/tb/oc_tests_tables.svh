// =============================================================================
// oc_tests_tables.svh : commit, class and MODCOD tests
// =============================================================================

// -----------------------------------------------------------------------------
// Random commits of carriers, MODCODs and groups under traffic
// -----------------------------------------------------------------------------
class oc_test_commit_random extends oc_test;

  typedef struct {
    sf_t                    target;
    epoch_t                 epoch;
    logic [NumCarriers-1:0] enabled;
  } commit_record_t;

  commit_record_t commits[$];
  int unsigned    refused_late;
  int unsigned    refused_pending;
  int unsigned    refused_capacity;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.superframes    = 40;
    cfg.commit_percent = 0;
    cfg.max_commands   = 6;
  endfunction

  // Stages one to four changes and commits them for a target up to three ahead
  task staged_commit();
    int unsigned    changes = urand_range(1, 4);
    commit_record_t record;

    for (int unsigned i = 0; i < changes; i++) begin
      int unsigned roll = $urandom % 100;
      if (roll < 50) begin
        if (!carrier_item.randomize()) tb_error("test", "carrier arguments not solved");
        env.oc_stage_carrier(carrier_item.index, carrier_item.carrier_class, carrier_item.enable);
      end else if (roll < 85) begin
        if (!modcod_item.randomize()) tb_error("test", "MODCOD arguments not solved");
        env.oc_stage_modcod(modcod_item.index, modcod_item.esn0_req, modcod_item.payload);
      end else begin
        env.oc_stage_group(urand_range(0, 31), urand_range(0, 4096), urand_range(0, 4096),
                           urand_range(0, 8));
      end
    end

    // Too many slots once in a while, then trimmed
    if (chance(10)) begin
      for (int unsigned c = 40; c < 53; c++) env.oc_stage_carrier(c, 0, 1'b1);
      env.oc_commit(env.model.next_target);
      refused_capacity++;
      for (int unsigned c = 40; c < 53; c++) env.oc_stage_carrier(c, 0, 1'b0);
    end
    trim_capacity();

    record.target = env.model.next_target + sf_t'(urand_range(0, 3));
    env.oc_commit(record.target);
    if (env.model.commit_pending) begin
      record.epoch   = env.model.epoch + 1'b1;
      record.enabled = env.model.shadow.enabled_mask();
      commits.push_back(record);
      tb_note(1, "commit", $sformatf(
              "commit for %06h accepted, epoch %0d", record.target, record.epoch));
    end
  endtask

  // Commit and stage refused while a commit is pending
  task pending_refusals();
    env.oc_stage_carrier(urand_range(0, 63), urand_range(0, 5), 1'b1);
    env.oc_stage_modcod(urand_range(0, 15), 0, 200);
    env.oc_commit(env.model.next_target + 5);
    refused_pending += 3;
  endtask

  // A commit aimed at the plan that has just started must be refused
  task commit_into_computing();
    sf_t                    target = env.model.next_target;
    logic            [31:0] status;
    longint unsigned        begin_cycle;

    @(env.hub.superframe_started);
    begin_cycle = env.sys.cycle;
    do begin
      env.read_reg(RegStatus, status);
      if (env.sys.cycle - begin_cycle > 4000) begin
        tb_error("commit", $sformatf("plan %06h never started", target));
        return;
      end
    end while (!status[2] && !status[3]);

    env.predict_through(target + 1'b1);
    if (env.model.commit_pending) return;
    env.oc_commit(target);
    env.oc_commit(target - 1'b1);
    env.collect_responses();
    refused_late += 2;
  endtask

  // Checks each accepted commit against the plans of its target and the one before
  function void evaluate(output int unsigned checked, output int unsigned correct);
    oc_scoreboard sb = env.scoreboard;
    checked = 0;
    correct = 0;
    foreach (commits[i]) begin
      commit_record_t c = commits[i];
      bit             ok;

      // Still pending when hub time stopped
      if (!sf_after_or_at(env.model.next_target - 1'b1, c.target)) continue;
      checked++;
      if (!sb.emitted_log.exists(c.target)) begin
        tb_error("commit", $sformatf("plan %06h of a commit target never emitted", c.target));
        continue;
      end
      ok = sb.emitted_log[c.target].epoch == c.epoch &&
           sb.emitted_log[c.target].enabled == c.enabled;
      if (sb.emitted_log.exists(
              c.target - 1'b1
          ) && sb.emitted_log[c.target-1'b1].epoch != c.epoch - 1'b1)
        ok = 1'b0;
      if (ok) correct++;
      else
        tb_error("commit", $sformatf(
                 "commit for %06h: plan epoch %0d carriers %016h, want epoch %0d carriers %016h",
                 c.target,
                 sb.emitted_log[c.target].epoch,
                 sb.emitted_log[c.target].enabled,
                 c.epoch,
                 c.enabled
                 ));
    end
  endfunction

  virtual task body();
    int unsigned population;
    int unsigned checked;
    int unsigned correct;
    bit          found;
    bit          ok;

    bring_up();
    stage_modcod_ladder();
    stage_random_carriers(urand_range(4, 10));
    env.oc_commit(cfg.first_sf);
    env.collect_responses();
    population = urand_range(cfg.terminals / 4, cfg.terminals / 2);
    for (int unsigned i = 0; i < population; i++) random_logon(pick_absent(found));
    env.collect_responses();
    for (int unsigned tid = 0; tid < cfg.terminals; tid++)
      if (env.model.term[tid].present) random_report(tid);
    env.ingest.stop();
    env.start_time(cfg.first_sf);

    for (int unsigned i = 0; i < cfg.superframes; i++) begin
      int unsigned count;
      env.wait_window(ok);
      if (!ok) break;

      count = urand_range(0, cfg.max_commands);
      for (int unsigned j = 0; j < count && env.window_open(); j++) random_command();
      if (!env.model.commit_pending) begin
        if (chance(80)) staged_commit();
        else begin
          env.oc_commit(env.model.next_target - sf_t'(urand_range(1, 3)));
          refused_late++;
        end
      end else if (chance(40)) begin
        pending_refusals();
      end
      env.collect_responses();
      count = urand_range(0, cfg.max_messages);
      for (int unsigned j = 0; j < count && env.window_open(); j++) random_message();
      env.ingest.stop();
      env.check_window_end();

      if (i % 5 == 4) commit_into_computing();
      else if (i + 1 < cfg.superframes) @(env.hub.superframe_started);
    end
    env.finish();

    evaluate(checked, correct);
    $display(
        "commit figure: %0d commits checked, %0d took effect in exactly the plan of their superframe",
        checked, correct);
    $display("commit refusals sent: %0d late, %0d while pending, %0d over capacity", refused_late,
             refused_pending, refused_capacity);
    if (checked < 5) tb_error("commit", $sformatf("only %0d commits checked", checked));
  endtask

endclass

// -----------------------------------------------------------------------------
// Last carrier of a class disabled: fallback, no service, move to a lower class
// -----------------------------------------------------------------------------
class oc_test_usable_class extends oc_test;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm = 0;
  endfunction

  task logon_held(int unsigned tid, int held_q4, int unsigned class_min);
    env.write_reg(RegEsn0Init, esn0_word(held_q4));
    env.oc_logon(tid, 0, 100, 0, class_min);
    env.collect_responses();
  endtask

  // Ends the window and returns the plan that holds its changes, with the
  // terminals it counted in NO_USABLE_CLASS
  task next_plan(output oc_plan_txn plan, output longint unsigned no_usable);
    sf_t             sf = env.model.next_target;
    longint unsigned earlier;
    longint unsigned later;
    bit              ok;
    read_count(CntNoUsableClass, earlier);
    env.check_window_end();
    @(env.hub.superframe_started);
    env.wait_window(ok);
    read_count(CntNoUsableClass, later);
    no_usable = later - earlier;
    env.wait_emitted(sf, plan);
  endtask

  task check_no_usable(longint unsigned got, int unsigned want, string what);
    if (got != want)
      tb_error("usable", $sformatf("%s: NO_USABLE_CLASS rose by %0d, want %0d", what, got, want));
  endtask

  // Terminal 10: class 2 only. 11: class 2 only, class_min 2. 12: class 2
  // preferred over a usable class 1. 13: class 0.
  task check_all_carriers(oc_plan_txn plan, longint unsigned no_usable);
    check_terminal(plan, 10, 2, 2, 1, "usable");
    check_terminal(plan, 11, 2, 2, 1, "usable");
    check_terminal(plan, 12, 1, 2, 2, "usable");
    check_terminal(plan, 13, 1, 0, 13, "usable");
    check_no_usable(no_usable, 0, "all carriers");
  endtask

  virtual task body();
    oc_plan_txn      plan;
    longint unsigned no_usable;
    bit              ok;

    bring_up();
    stage_modcod_ladder();
    env.oc_stage_carrier(0, 0, 1'b1);
    env.oc_stage_carrier(1, 1, 1'b1);
    env.oc_stage_carrier(2, 2, 1'b1);
    env.oc_commit(cfg.first_sf);
    env.collect_responses();
    logon_held(10, -100, 0);
    logon_held(11, -100, 2);
    logon_held(12, -70, 0);
    logon_held(13, 300, 0);

    env.start_time(cfg.first_sf);
    env.wait_window(ok);
    next_plan(plan, no_usable);
    check_all_carriers(plan, no_usable);

    // Last class-2 carrier off: 10 falls back to class 1, 11 has no class
    // left from its class_min, 12 moves to class 1 without being counted
    env.oc_stage_carrier(2, 2, 1'b0);
    env.oc_commit(env.model.next_target);
    env.collect_responses();
    next_plan(plan, no_usable);
    check_terminal(plan, 10, 3, 1, 0, "usable");
    check_terminal(plan, 11, 0, -1, -1, "usable");
    check_terminal(plan, 12, 3, 1, 0, "usable");
    check_terminal(plan, 13, 1, 0, 13, "usable");
    check_no_usable(no_usable, 2, "class 2 off");

    // No carrier at all: an empty plan, every terminal counted
    env.oc_stage_carrier(0, 0, 1'b0);
    env.oc_stage_carrier(1, 1, 1'b0);
    env.oc_commit(env.model.next_target);
    env.collect_responses();
    next_plan(plan, no_usable);
    if (plan != null && (plan.enabled != 0 || plan.records != 0))
      tb_error("usable", $sformatf("plan without carriers: %s", plan.header_string()));
    check_no_usable(no_usable, 4, "no carrier");

    env.oc_stage_carrier(0, 0, 1'b1);
    env.oc_stage_carrier(1, 1, 1'b1);
    env.oc_stage_carrier(2, 2, 1'b1);
    env.oc_commit(env.model.next_target);
    env.collect_responses();
    next_plan(plan, no_usable);
    check_all_carriers(plan, no_usable);
    env.finish();
  endtask

endclass

// -----------------------------------------------------------------------------
// MODCOD stage and commit pushed just before a plan start
// -----------------------------------------------------------------------------
class oc_test_stage_commit extends oc_test;

  int unsigned cra_kbps[12] = '{25, 50, 100, 101, 199, 200, 250, 400, 777, 1000, 1600, 2500};
  int unsigned payloads[17] = '{
      100,
      256,
      64,
      200,
      1000,
      160,
      80,
      4095,
      333,
      125,
      96,
      512,
      2000,
      75,
      640,
      128,
      101
  };
  int unsigned active_payload;
  int unsigned taken;
  int unsigned refused;
  int unsigned plans_checked;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm = 0;
  endfunction

  // The two pushes start lead_cycles before the tick that starts the plan
  task stage_then_commit(int lead_cycles, int unsigned payload);
    bit                     ok;
    sf_t                    target;
    logic            [31:0] stage_arg0;
    logic            [31:0] data;
    logic            [ 1:0] resp;
    byte unsigned           stage_tag;
    result_e                want;
    longint unsigned        boundary;
    oc_plan_txn             plan;
    int unsigned            expected;

    env.wait_window(ok);
    if (!ok) return;
    target            = env.model.next_target;
    stage_arg0        = '0;
    stage_arg0[27:16] = 12'(-200);
    env.write_reg(RegCmdArg1, payload);
    env.axil.max_delay = 0;
    boundary = env.sys.cycle + env.hub.cycles_to_boundary();
    while (longint'(env.sys.cycle) + lead_cycles < longint'(boundary)) @(posedge env.sys.clk);

    env.write_reg(RegCmdArg0, stage_arg0);
    stage_tag = env.next_tag;
    env.raw_push(OpStageModcod, stage_tag, resp);
    env.write_reg(RegCmdArg0, 32'(target));
    env.raw_push(OpCommit, stage_tag + 1, resp);
    env.axil.max_delay = cfg.axi_delay;
    env.next_tag += 2;
    env.commands += 2;

    want = env.model.execute(OpStageModcod, stage_arg0, payload);
    env.pop_response(data);
    if (data[15:0] != {stage_tag, 4'(OpStageModcod), 4'(want)})
      tb_error("stage", $sformatf(
               "stage response %08h, want tag %0d %s", data, stage_tag, rc_name(want)));

    // The answer tells which side of the start the commit fell on
    env.pop_response(data);
    if (data[15:8] != stage_tag + 1 || data[7:4] != OpCommit) begin
      tb_error("stage", $sformatf("commit response %08h", data));
    end else if (data[3:0] == RcOk) begin
      want = env.model.execute(OpCommit, 32'(target), 0);
      if (want != RcOk) tb_error("stage", $sformatf("commit taken, model says %s", rc_name(want)));
      taken++;
      expected = payload;
    end else begin
      sf_t computing;
      env.wait_plan_computing(computing);
      if (computing != target)
        tb_error("stage", $sformatf("plan %06h computing, expected %06h", computing, target));
      want = env.model.execute(OpCommit, 32'(target), 0);
      if (data[3:0] != want)
        tb_error("stage", $sformatf(
                 "commit answered %s, model %s", rc_name(result_e'(data[3:0])), rc_name(want)));
      refused++;
      expected = active_payload;
    end
    tb_note(0, "stage", $sformatf(
            "%0d cycles ahead: payload %0d commit %s, plan %06h uses payload %0d",
            lead_cycles,
            payload,
            rc_name(
                result_e'(data[3:0])
            ),
            target,
            expected
            ));

    // CRA bursts per terminal from the payload the plan must use
    env.wait_emitted(target, plan);
    foreach (cra_kbps[tid])
      check_terminal(plan, tid, oc_ref_model::bursts_for(cra_kbps[tid], expected), 0, 0, "stage");
    plans_checked++;
    active_payload = expected;
  endtask

  virtual task body();
    bring_up();
    env.write_reg(RegEsn0Init, esn0_word(300));
    env.oc_stage_modcod(0, -200, 128);
    for (int unsigned c = 0; c < 8; c++) env.oc_stage_carrier(c, 0, 1'b1);
    env.oc_commit(cfg.first_sf);
    foreach (cra_kbps[tid]) env.oc_logon(tid, 0, cra_kbps[tid], 0, 0);
    env.collect_responses();
    active_payload = 128;

    env.start_time(cfg.first_sf);
    run_superframes(1, 1'b0);
    // Coarse steps first, then every cycle across the start. A stride of 5
    // through the payloads keeps neighbouring plans apart in burst counts.
    for (int lead_cycles = 44, step = 0; lead_cycles >= -4; step++) begin
      stage_then_commit(lead_cycles, payloads[(5*step)%$size(payloads)]);
      lead_cycles -= (lead_cycles > 20) ? 3 : 1;
    end
    env.finish();
    $display(
        "stage figure: %0d commits taken with their stage, %0d refused as late, %0d plans checked",
        taken, refused, plans_checked);
    if (taken == 0 || refused == 0)
      tb_error("stage", "the sweep did not reach both sides of the plan start");
  endtask

endclass

// -----------------------------------------------------------------------------
// Es/N0 thresholds, smoothing, hysteresis, fade and a partly staged table
// -----------------------------------------------------------------------------
class oc_test_esn0_rules extends oc_test;

  int unsigned checks;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm = 0;
  endfunction

  // MODCOD of the ladder in class 0 for a held value, -1 when none is usable
  static function int ladder_modcod(int held);
    int m;
    if (held < -32) return -1;
    m = (held + 32) / 24;
    return (m > 15) ? 15 : m;
  endfunction

  task logon_held(int unsigned tid, int held_q4);
    env.write_reg(RegEsn0Init, esn0_word(held_q4));
    env.oc_logon(tid, 0, 40, 0, 0);
    env.collect_responses();
  endtask

  task set_mcs(int unsigned hyst_n, int unsigned shift);
    env.write_reg(RegMcsConfig, 8 | (hyst_n << 8) | (shift << 12));
  endtask

  task expect_modcod(oc_plan_txn plan, int unsigned tid, int modcod);
    check_terminal(plan, tid, 1, 0, modcod, "esn0");
    checks++;
  endtask

  task next_plan(output oc_plan_txn plan, output longint unsigned no_usable);
    sf_t             sf = env.model.next_target;
    longint unsigned earlier;
    longint unsigned later;
    bit              ok;
    read_count(CntNoUsableClass, earlier);
    env.ingest.stop();
    env.check_window_end();
    @(env.hub.superframe_started);
    env.wait_window(ok);
    read_count(CntNoUsableClass, later);
    no_usable = later - earlier;
    env.wait_emitted(sf, plan);
  endtask

  task check_no_usable(longint unsigned got, int unsigned want, string what);
    if (got != want)
      tb_error("esn0", $sformatf("%s: NO_USABLE_CLASS rose by %0d, want %0d", what, got, want));
  endtask

  virtual task body();
    int              threshold_modcod[10] = '{4, 5, 5, 4, 5, 5, 5, 4, 5, 4};
    int              run_short       [ 3] = '{100, 100, 100};
    int              run_peak        [ 4] = '{100, 100, 200, 100};
    int              run_rising      [ 4] = '{101, 300, 300, 300};
    int              run_broken      [ 6] = '{100, 100, 30, 100, 100, 100};
    int              run_outlier     [ 4] = '{64, 64, 64, 500};
    oc_plan_txn      plan;
    longint unsigned no_usable;
    bit              ok;

    // The ladder needs H >= 24 m - 32 for MODCOD m in class 0
    bring_up();
    set_mcs(4, 2);
    stage_modcod_ladder();
    env.oc_stage_carrier(0, 0, 1'b1);
    env.oc_commit(cfg.first_sf);

    // One sixteenth below, on and above the MODCOD 5 threshold of 88
    logon_held(1, 87);
    logon_held(2, 88);
    logon_held(3, 89);
    for (int unsigned tid = 4; tid <= 10; tid++) logon_held(tid, 2047);
    logon_held(11, -32);
    logon_held(12, -33);
    logon_held(13, 2047);
    logon_held(14, 2047);
    env.send_esn0(4, 87, 0);
    env.send_esn0(5, 88, 0);
    env.send_esn0(6, 89, 0);
    env.send_esn0(7, 88 + 96, 2);
    env.send_esn0(8, 87 + 96, 2);
    env.send_esn0(9, 88 + 241, 5);
    env.send_esn0(10, 87 + 241, 5);
    env.send_esn0(13, 2047, 5);
    env.send_esn0(14, -2048, 5);
    env.ingest.stop();

    env.start_time(cfg.first_sf);
    env.wait_window(ok);
    env.wait_emitted(cfg.first_sf + sf_t'(cfg.lead), plan);
    foreach (threshold_modcod[i]) expect_modcod(plan, i + 1, threshold_modcod[i]);
    expect_modcod(plan, 11, 0);
    expect_modcod(plan, 12, 0);
    expect_modcod(plan, 13, ladder_modcod(2047 - 241));
    expect_modcod(plan, 14, 0);

    // Steady reports from above and below settle exactly on 88 and 87
    for (int unsigned tid = 20; tid <= 23; tid++) logon_held(tid, 2047);
    env.send_esn0(20, 300, 0);
    env.send_esn0(21, -100, 0);
    env.send_esn0(22, 300, 0);
    env.send_esn0(23, -100, 0);
    for (int i = 0; i < 40; i++) begin
      env.send_esn0(20, 88, 0);
      env.send_esn0(21, 88, 0);
      env.send_esn0(22, 87, 0);
      env.send_esn0(23, 87, 0);
    end
    next_plan(plan, no_usable);
    expect_modcod(plan, 20, 5);
    expect_modcod(plan, 21, 5);
    expect_modcod(plan, 22, 4);
    expect_modcod(plan, 23, 4);
    check_no_usable(no_usable, 2, "steady reports");

    // Without smoothing S is the report: H drops at once and rises after four
    // reports above it, to the lowest of them
    set_mcs(4, 0);
    logon_held(30, 40);
    logon_held(31, 40);
    logon_held(32, 40);
    logon_held(33, 40);
    logon_held(34, 300);
    logon_held(35, 60);
    for (int unsigned tid = 40; tid <= 44; tid++) logon_held(tid, (tid == 43) ? 40 : 100);
    logon_held(50, 100);
    logon_held(60, 2047);
    foreach (run_short[i]) env.send_esn0(30, run_short[i], 0);
    foreach (run_peak[i]) env.send_esn0(31, run_peak[i], 0);
    foreach (run_rising[i]) env.send_esn0(32, run_rising[i], 0);
    foreach (run_broken[i]) env.send_esn0(33, run_broken[i], 0);
    env.send_esn0(34, 50, 0);
    foreach (run_outlier[i]) env.send_esn0(35, run_outlier[i], 0);
    next_plan(plan, no_usable);
    expect_modcod(plan, 30, 3);
    expect_modcod(plan, 31, 5);
    expect_modcod(plan, 32, 5);
    expect_modcod(plan, 33, 2);
    expect_modcod(plan, 34, 3);
    expect_modcod(plan, 35, 4);
    expect_modcod(plan, 40, 5);
    check_no_usable(no_usable, 2, "runs");

    // Fourth report of a run, deep fades to below every MODCOD, and drops
    // across more than 2,047 sixteenths
    env.send_esn0(30, 100, 0);
    env.send_esn0(40, -2000, 0);
    env.send_esn0(41, -2000, 0);
    env.send_esn0(42, 50, 0);
    env.send_esn0(44, -2000, 0);
    env.send_esn0(44, -2000, 0);
    env.send_esn0(50, -2000, 0);
    env.send_esn0(60, -100, 0);
    next_plan(plan, no_usable);
    expect_modcod(plan, 30, 5);
    expect_modcod(plan, 40, 0);
    expect_modcod(plan, 41, 0);
    expect_modcod(plan, 42, 3);
    expect_modcod(plan, 44, 0);
    expect_modcod(plan, 50, 0);
    expect_modcod(plan, 60, 0);
    check_no_usable(no_usable, 7, "fade");

    // Three good reports leave H where it is, and so does one
    for (int i = 0; i < 3; i++) begin
      env.send_esn0(40, 100, 0);
      env.send_esn0(42, 100, 0);
      env.send_esn0(43, 100, 0);
      env.send_esn0(44, 100, 0);
    end
    env.send_esn0(41, 100, 0);
    env.send_esn0(50, 100, 0);
    next_plan(plan, no_usable);
    expect_modcod(plan, 40, 0);
    expect_modcod(plan, 41, 0);
    expect_modcod(plan, 42, 3);
    expect_modcod(plan, 43, 3);
    expect_modcod(plan, 44, 0);
    expect_modcod(plan, 50, 0);
    check_no_usable(no_usable, 7, "fade, three reports");

    // The fourth recovers
    for (int unsigned tid = 40; tid <= 44; tid++) if (tid != 41) env.send_esn0(tid, 100, 0);
    next_plan(plan, no_usable);
    for (int unsigned tid = 40; tid <= 44; tid++) if (tid != 41) expect_modcod(plan, tid, 5);
    expect_modcod(plan, 41, 0);
    check_no_usable(no_usable, 5, "recovered");

    // Reports at one message per cycle. Terminals 2j and 2j+1 share a row of
    // the Es/N0 store: the even one gets three reports, then j messages for
    // other rows pass, then the odd one gets one. Terminal 100 gets three in
    // a row alone.
    for (int unsigned tid = 90; tid <= 100; tid++) logon_held(tid, 40);
    for (int unsigned tid = 110; tid < 120; tid += 2) logon_held(tid, 40);
    env.ingest.gap_percent = 0;
    for (int unsigned j = 0; j < 5; j++) begin
      for (int i = 0; i < 3; i++) env.send_esn0(90 + 2 * j, 100, 0);
      for (int unsigned k = 0; k < j; k++) env.send_esn0(110 + 2 * k, 41, 0);
      env.send_esn0(91 + 2 * j, 100, 0);
    end
    for (int i = 0; i < 3; i++) env.send_esn0(100, 100, 0);
    env.ingest.gap_percent = cfg.ingest_gap;
    next_plan(plan, no_usable);
    for (int unsigned tid = 90; tid <= 100; tid++) expect_modcod(plan, tid, 3);
    check_no_usable(no_usable, 5, "back-to-back reports");

    // hyst_n 0 acts as 1
    set_mcs(0, 0);
    logon_held(36, 40);
    env.send_esn0(36, 200, 0);
    next_plan(plan, no_usable);
    expect_modcod(plan, 36, ladder_modcod(200));

    // Partly staged table: payload 0 disables an entry whatever its requirement
    for (int unsigned m = 0; m < NumModcods; m++) begin
      case (m)
        3:       env.oc_stage_modcod(m, 0, 300);
        7:       env.oc_stage_modcod(m, -100, 200);
        14:      env.oc_stage_modcod(m, 500, 2000);
        15:      env.oc_stage_modcod(m, -300, 0);
        8:       env.oc_stage_modcod(m, -500, 0);
        default: env.oc_stage_modcod(m, -40 + 24 * int'(m), 0);
      endcase
    end
    env.oc_commit(env.model.next_target);
    env.collect_responses();
    next_plan(plan, no_usable);
    expect_modcod(plan, 2, 3);
    expect_modcod(plan, 12, 7);
    expect_modcod(plan, 13, 14);
    expect_modcod(plan, 14, 7);
    expect_modcod(plan, 40, 3);
    expect_modcod(plan, 41, 7);
    expect_modcod(plan, 60, 7);
    check_no_usable(no_usable, 4, "partly staged table");
    env.finish();
    $display("esn0 figure: %0d terminal checks against hand-computed MODCODs", checks);
  endtask

endclass

// -----------------------------------------------------------------------------
// Plans from reset before any carrier is enabled
// -----------------------------------------------------------------------------
class oc_test_no_carrier extends oc_test;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm = 0;
  endfunction

  task next_plan(output oc_plan_txn plan);
    sf_t sf = env.model.next_target;
    bit  ok;
    env.check_window_end();
    @(env.hub.superframe_started);
    env.wait_window(ok);
    env.wait_emitted(sf, plan);
  endtask

  virtual task body();
    oc_plan_txn  plan;
    int unsigned list_beats;
    bit          ok;

    // Tables at their reset values: no carrier enabled
    bring_up();
    stage_modcod_ladder();
    fixed_population(6);
    list_beats = env.list_sink.beats;
    env.start_time(cfg.first_sf);
    env.wait_window(ok);

    // Each buffer is used three times, so neither may stay taken
    for (int unsigned i = 0; i < 6; i++) begin
      next_plan(plan);
      if (plan != null && (plan.enabled != 0 || plan.records != 0))
        tb_error("no_carrier", $sformatf("plan without carriers: %s", plan.header_string()));
    end
    if (env.list_sink.beats != list_beats)
      tb_error("no_carrier", $sformatf(
               "%0d list beats from plans without carriers", env.list_sink.beats - list_beats));

    // The first carriers come in at a commit
    env.oc_stage_carrier(0, 0, 1'b1);
    env.oc_stage_carrier(1, 2, 1'b1);
    env.oc_commit(env.model.next_target);
    env.collect_responses();
    next_plan(plan);
    if (plan != null && (plan.enabled != 64'h3 || plan.records == 0))
      tb_error("no_carrier", $sformatf("first plan with carriers: %s", plan.header_string()));
    if (env.list_sink.beats == list_beats)
      tb_error("no_carrier", "no list beat after the first carriers");
    $display("no-carrier figure: %0d plans done", env.model.plans);
    env.finish();
  endtask

endclass
