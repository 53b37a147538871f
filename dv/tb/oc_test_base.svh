// =============================================================================
// oc_test_base.svh : common test flow and random stimulus
// =============================================================================

class oc_test;

  oc_env          env;
  oc_tb_cfg       cfg;
  oc_logon_item   logon_item;
  oc_carrier_item carrier_item;
  oc_modcod_item  modcod_item;

  function new(oc_env env);
    this.env     = env;
    cfg          = env.cfg;
    logon_item   = new();
    carrier_item = new();
    modcod_item  = new();
  endfunction

  virtual function void set_defaults();
  endfunction

  virtual task body();
  endtask

  task run();
    set_defaults();
    cfg.load_plusargs();
    $display("test %s: %s", tb_test_name, cfg.describe());
    env.start();
    body();
    env.report();
  endtask

  // ---------------------------------------------------------------------------
  // Bring-up
  // ---------------------------------------------------------------------------
  task bring_up();
    env.wait_init_done();
    env.oc_lead(cfg.lead);
    env.write_reg(RegMinLead, cfg.min_lead);
  endtask

  // Requirements rise by 1.5 dB and payloads by 68 bytes per entry
  task stage_modcod_ladder();
    for (int unsigned m = 0; m < NumModcods; m++)
      env.oc_stage_modcod(m, -40 + 24 * int'(m), 120 + 68 * m);
  endtask

  // Ladder entries staged again with the same values. Each waits for its
  // reciprocal, about 20 cycles, so a run of them keeps the queue busy.
  task restage_ladder(int unsigned count);
    for (int unsigned m = 0; m < count; m++)
      env.oc_stage_modcod(m, -40 + 24 * int'(m), 120 + 68 * m);
  endtask

  task stage_random_carriers(int unsigned count);
    for (int unsigned c = 0; c < count; c++) env.oc_stage_carrier(c, urand_range(0, 5), 1'b1);
    trim_capacity();
  endtask

  // Disables shadow carriers until the commit check passes
  task trim_capacity();
    while (env.model.shadow.slots() > NumSlots && !env.model.commit_pending) begin
      int unsigned c = urand_range(0, NumCarriers - 1);
      if (env.model.shadow.carrier_enable[c]) env.oc_stage_carrier(c, 0, 1'b0);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Population
  // ---------------------------------------------------------------------------
  function int unsigned pick_present(output bit found);
    int unsigned tid;
    found = 1'b0;
    for (int unsigned attempt = 0; attempt < 64; attempt++) begin
      tid = urand_range(0, cfg.terminals - 1);
      if (env.model.term[tid].present && !env.model.term[tid].leaving) begin
        found = 1'b1;
        return tid;
      end
    end
    return tid;
  endfunction

  function int unsigned pick_absent(output bit found);
    int unsigned tid;
    found = 1'b0;
    for (int unsigned attempt = 0; attempt < 64; attempt++) begin
      tid = urand_range(0, cfg.terminals - 1);
      if (!env.model.term[tid].present) begin
        found = 1'b1;
        return tid;
      end
    end
    return tid;
  endfunction

  // Terminals 0 to count-1 with CRA, spread over groups and class_min 0 to 2
  task fixed_population(int unsigned count);
    for (int unsigned tid = 0; tid < count; tid++)
      env.oc_logon(tid, tid % NumGroups, urand_range(16, 400), urand_range(0, 1024), tid % 3);
    env.collect_responses();
    for (int unsigned tid = 0; tid < count; tid++) random_report(tid);
    env.ingest.stop();
  endtask

  task random_logon(int unsigned tid);
    if (!logon_item.randomize()) tb_error("test", "logon arguments not solved");
    env.oc_logon(tid, logon_item.group, logon_item.cra_kbps, logon_item.rbdc_max_kbps,
                 logon_item.class_min);
  endtask

  function int random_esn0();
    return int'(urand_range(0, 520)) - 140;
  endfunction

  // Measured at a random class, so the offset must be taken off again
  task random_report(int unsigned tid);
    int unsigned k = urand_range(0, 5);
    env.send_esn0(tid, sat12(random_esn0() + int'(ClassOffsetQ4[k])), k);
  endtask

  // ---------------------------------------------------------------------------
  // Checks on emitted plans
  // ---------------------------------------------------------------------------
  static function entry_queue_t terminal_entries(oc_plan_txn plan, int unsigned tid);
    entry_queue_t found;
    foreach (plan.entries[i]) if (plan.entries[i].tid == tid) found.push_back(plan.entries[i]);
    return found;
  endfunction

  // Bursts of one terminal: their number, and class and MODCOD unless negative
  function void check_terminal(oc_plan_txn plan, int unsigned tid, int unsigned count,
                               int burst_class, int modcod, string what);
    entry_queue_t found;
    if (plan == null) return;
    found = terminal_entries(plan, tid);
    if (found.size() != count) begin
      tb_error(what, $sformatf(
               "sf %06h tid %0d: %0d bursts, want %0d", plan.sf, tid, found.size(), count));
      return;
    end
    foreach (found[i]) begin
      if ((burst_class >= 0 && found[i].burst_class != burst_class) ||
          (modcod >= 0 && found[i].modcod != modcod)) begin
        tb_error(what, $sformatf(
                 "sf %06h: %s, want class %0d MODCOD %0d",
                 plan.sf,
                 entry_string(
                     found[i]
                 ),
                 burst_class,
                 modcod
                 ));
        return;
      end
    end
    tb_note(1, what, $sformatf("sf %06h tid %0d: %0d bursts as expected", plan.sf, tid, count));
  endfunction

  // Pairs of bursts of one terminal in neighbouring slots of one carrier
  static function int unsigned adjacent_pairs(oc_plan_txn plan);
    int unsigned pairs = 0;
    foreach (plan.entries[i]) begin
      for (int unsigned j = i + 1; j < plan.entries.size(); j++) begin
        entry_t a = plan.entries[i];
        entry_t b = plan.entries[j];
        if (b.carrier != a.carrier) break;
        if (b.tid == a.tid && b.start == a.start + (1 << a.burst_class)) pairs++;
      end
    end
    return pairs;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycles around a superframe boundary
  // ---------------------------------------------------------------------------
  function longint unsigned next_boundary();
    return env.sys.cycle + env.hub.cycles_to_boundary();
  endfunction

  task wait_cycle(longint unsigned cycle);
    while (env.sys.cycle < cycle) @(posedge env.sys.clk);
  endtask

  task read_count(counter_e index, output longint unsigned value);
    logic [31:0] data;
    env.read_counter(index, data);
    value = data;
  endtask

  // ---------------------------------------------------------------------------
  // Random stimulus of one quiet window
  // ---------------------------------------------------------------------------
  task random_command();
    int unsigned roll = $urandom % 100;
    int unsigned tid;
    bit          found;

    if (roll < 40) begin
      tid = pick_absent(found);
      if (chance(5) && cfg.terminals < NumTerminals)
        env.oc_logon(urand_range(cfg.terminals, NumTerminals - 1), 0, 64, 0, 0);
      else if (chance(3)) env.oc_logon(tid, 0, 64, 0, urand_range(6, 7));
      else random_logon(chance(10) ? urand_range(0, cfg.terminals - 1) : tid);
    end else if (roll < 60) begin
      tid = pick_present(found);
      if (chance(10)) tid = urand_range(0, 8191);
      env.oc_logoff(tid);
    end else if (roll < 64) begin
      env.push(chance(50) ? 4'(OpNop) : 4'(urand_range(7, 15)), $urandom, $urandom);
    end else if (roll < 70) begin
      random_register();
    end else if (roll < 70 + cfg.commit_percent) begin
      random_table_change();
    end else begin
      random_logon(pick_absent(found));
    end
  endtask

  task random_register();
    case ($urandom % 4)
      // hyst_n and the smoothing shift stay as set at the start of the test
      0:
      env.write_reg(RegMcsConfig, urand_range(0, 24
                    ) | (env.model.hyst_n << 8) | (env.model.smooth_shift << 12));
      1: env.write_reg(RegEsn0Init, esn0_word(random_esn0()));
      2: env.write_reg(RegRbdcTimeout, urand_range(0, 12));
      default: env.write_reg(RegVbdcLimit, urand_range(1000, 24'hFFFFFF));
    endcase
  endtask

  task random_table_change();
    int unsigned changes = urand_range(1, 3);
    for (int unsigned i = 0; i < changes; i++) begin
      int unsigned roll = $urandom % 100;
      if (roll < 60) begin
        if (!carrier_item.randomize()) tb_error("test", "carrier arguments not solved");
        env.oc_stage_carrier(carrier_item.index, carrier_item.carrier_class, carrier_item.enable);
      end else if (roll < 90) begin
        if (!modcod_item.randomize()) tb_error("test", "MODCOD arguments not solved");
        env.oc_stage_modcod(modcod_item.index, modcod_item.esn0_req, modcod_item.payload);
      end else begin
        env.oc_stage_group(urand_range(0, 31), urand_range(0, 4200), urand_range(0, 4200),
                           urand_range(0, 8));
      end
    end
    if (chance(70)) trim_capacity();
    if (chance(10)) env.oc_commit(env.model.next_target - sf_t'(urand_range(1, 3)));
    else env.oc_commit(env.model.next_target + sf_t'(urand_range(0, 3)));
  endtask

  task random_message();
    int unsigned roll = $urandom % 100;
    int unsigned tid;
    bit          found;
    tid = pick_present(found);
    if (!found || chance(8)) tid = urand_range(0, 8191);

    if (roll < 55) begin
      if (chance(3)) env.send_esn0(tid, random_esn0(), urand_range(6, 7));
      else random_report(tid);
    end else if (roll < 70) begin
      env.send_message(oc_ingest_driver::message(MsgRbdc, tid, urand_range(0, 5000)));
    end else if (roll < 85) begin
      env.send_message(oc_ingest_driver::message(MsgVbdc, tid, urand_range(0, 200_000)));
    end else begin
      env.send_message(oc_ingest_driver::message(
                       msg_type_e'(chance(30) ? 0 : urand_range(4, 15)), tid, $urandom));
    end
  endtask

  task random_window();
    int unsigned count = urand_range(0, cfg.max_commands);
    for (int unsigned i = 0; i < count && env.window_open(); i++) random_command();
    env.collect_responses();
    count = urand_range(0, cfg.max_messages);
    for (int unsigned i = 0; i < count && env.window_open(); i++) random_message();
    env.ingest.stop();
    env.check_window_end();
  endtask

  // One quiet window per superframe, with or without random stimulus
  task run_superframes(int unsigned count, bit stimulus);
    bit ok;
    for (int unsigned i = 0; i < count; i++) begin
      env.wait_window(ok);
      if (!ok) return;
      if (stimulus) random_window();
      if (i + 1 < count) @(env.hub.superframe_started);
    end
  endtask

endclass
