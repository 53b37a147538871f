// =============================================================================
// oc_tests_corner.svh : register, drain, deadline and reset corner tests
// =============================================================================

// -----------------------------------------------------------------------------
// Misaligned accesses and a read of CMD_PUSH
// -----------------------------------------------------------------------------
class oc_test_register_edges extends oc_test;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.superframes = 2;
    cfg.stall_ppm   = 0;
  endfunction

  task check_resp_count(int unsigned want, string what);
    logic [31:0] data;
    env.read_reg(RegRespCount, data);
    if (data != want)
      tb_error("edges", $sformatf("%s: RESP_COUNT %0d, want %0d", what, data, want));
  endtask

  // Reads at byte offsets 1 to 3 of every word up to the last counter must
  // be refused and must not pop RESP
  task misaligned_reads();
    logic [31:0] data;
    for (int unsigned word = 0; word < RegCntBase + 4 * NumCounters; word += 4)
      for (int unsigned offset = 1; offset < 4; offset++)
        env.read_reg(AxiAddrW'(word + offset), data);
  endtask

  // Writes at byte offsets 1 to 3 must be refused and change nothing. The
  // value is legal for every register at the aligned address, and at
  // CMD_PUSH it would push a LOGON.
  task misaligned_writes();
    logic [AxiAddrW-1:0] targets[$] = '{
        RegIrqEnable,
        RegCmdArg0,
        RegCmdArg1,
        RegCmdPush,
        RegLead,
        RegMinLead,
        RegDeadline,
        RegMcsConfig,
        RegEsn0Init,
        RegRbdcTimeout,
        RegFcaMax,
        RegVbdcLimit
    };
    logic [31:0] data;
    foreach (targets[i])
      for (int unsigned offset = 1; offset < 4; offset++)
        env.write_reg(targets[i] + AxiAddrW'(offset), 32'h0000_0A05);
    foreach (targets[i]) if (targets[i] != RegCmdPush) env.read_reg(targets[i], data);
  endtask

  virtual task body();
    logic [31:0] data;
    logic [ 1:0] resp;

    bring_up();

    // Full queue with CMD_OVERFLOW set
    for (int unsigned i = 0; i < CmdDepth; i++) env.push(OpNop, 0, 0);
    env.raw_push(OpNop, 8'hEE, resp);
    if (resp != 2'b10) tb_error("edges", $sformatf("push into a full queue: bresp %0d", resp));
    env.model.counter[CntCmdOverflow]++;
    repeat (50) @(posedge env.sys.clk);
    check_resp_count(CmdDepth, "full queue");

    // Misaligned RESP reads pop nothing and IRQ_STATUS writes clear nothing
    for (int unsigned offset = 1; offset < 4; offset++)
      env.read_reg(RegResp + AxiAddrW'(offset), data);
    check_resp_count(CmdDepth, "after misaligned RESP reads");
    for (int unsigned offset = 1; offset < 4; offset++)
      env.write_reg(RegIrqStatus + AxiAddrW'(offset), 32'hFFFF_FFFF);
    env.read_reg(RegIrqStatus, data);
    if (!data[IrqCmdOverflow])
      tb_error("edges", $sformatf("IRQ_STATUS %02h after misaligned writes of ones", data[7:0]));
    env.collect_responses();
    env.write_reg(RegIrqStatus, 1 << IrqCmdOverflow);

    // CMD_PUSH reads as 0 and pushes nothing
    for (int unsigned i = 0; i < 4; i++) env.read_reg(RegCmdPush, data);
    env.check_free();

    misaligned_writes();
    repeat (50) @(posedge env.sys.clk);
    check_resp_count(0, "after misaligned writes");
    env.check_free();
    misaligned_reads();

    // Planning is unaffected
    stage_modcod_ladder();
    stage_random_carriers(4);
    env.oc_commit(cfg.first_sf);
    fixed_population(32);
    env.start_time(cfg.first_sf);
    run_superframes(cfg.superframes, 1'b1);
    env.finish();
  endtask

endclass

// -----------------------------------------------------------------------------
// STATUS read on every cycle around plan starts
// -----------------------------------------------------------------------------
class oc_test_status_bits extends oc_test;

  int unsigned reads;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm = 0;
  endfunction

  // The hold lies inside the plan, so hold without plan_active is never read
  task check_status(logic [31:0] status, int offset);
    reads++;
    if (status[3] && !status[2])
      tb_error(
          "status", $sformatf(
          "STATUS %02h %0d cycles after the boundary: hold without plan_active", status[7:0], offset
          ));
  endtask

  virtual task body();
    longint unsigned        boundary;
    logic            [31:0] status;
    int unsigned            ready_percent;
    bit                     ok;

    bring_up();
    stage_modcod_ladder();
    env.oc_stage_carrier(0, 0, 1'b1);
    env.oc_commit(cfg.first_sf);
    fixed_population(16);
    env.start_time(cfg.first_sf);
    run_superframes(1, 1'b0);

    // Back-to-back reads take three cycles, so three phases read every cycle
    ready_percent          = env.axil.ready_percent;
    env.axil.max_delay     = 0;
    env.axil.ready_percent = 100;
    for (int phase = 0; phase < 6; phase++) begin
      env.wait_window(ok);
      if (!ok) break;
      boundary = next_boundary();
      wait_cycle(boundary + phase);
      while (env.sys.cycle < boundary + 60) begin
        env.read_reg(RegStatus, status);
        check_status(status, int'(env.sys.cycle - boundary));
      end
      do begin
        env.read_reg(RegStatus, status);
        check_status(status, int'(env.sys.cycle - boundary));
      end while (status[2]);
    end
    env.axil.ready_percent = ready_percent;
    env.axil.max_delay     = cfg.axi_delay;
    run_superframes(1, 1'b0);
    env.finish();
    $display("status figure: %0d STATUS reads around 6 plan starts", reads);
  endtask

endclass

// -----------------------------------------------------------------------------
// COMMIT against the slot limit, in order with its other checks
// -----------------------------------------------------------------------------
class oc_test_capacity extends oc_test;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm = 0;
  endfunction

  task commit_expecting(sf_t sf, result_e want, string what);
    env.oc_commit(sf);
    if (env.want_responses[$].code != want)
      tb_error("capacity", $sformatf(
               "%s: model answers %s for %0d slots, want %s",
               what,
               rc_name(
                   env.want_responses[$].code
               ),
               env.model.shadow.slots(),
               rc_name(
                   want
               )
               ));
    env.collect_responses();
    tb_note(0, "capacity", $sformatf(
            "%s: %0d shadow slots, %s", what, env.model.shadow.slots(), rc_name(want)));
  endtask

  task check_not_pending(string what);
    logic [31:0] data;
    env.read_reg(RegStatus, data);
    if (data[4] != env.model.commit_pending)
      tb_error("capacity", $sformatf("%s: STATUS.commit_pending %0d", what, data[4]));
    env.read_reg(RegCommitSf, data);
    if (data[31] != env.model.commit_pending)
      tb_error("capacity", $sformatf("%s: COMMIT_SF %08h", what, data));
  endtask

  virtual task body();
    bit ok;

    bring_up();
    stage_modcod_ladder();

    // 64 and 26 class-0 carriers overflow a 13-bit sum of slots to 4,096 and 128
    for (int unsigned c = 0; c < NumCarriers; c++) env.oc_stage_carrier(c, 0, 1'b1);
    commit_expecting(cfg.first_sf, RcCapacity, "64 class-0 carriers");
    for (int unsigned c = 26; c < NumCarriers; c++) env.oc_stage_carrier(c, 0, 1'b0);
    commit_expecting(cfg.first_sf, RcCapacity, "26 class-0 carriers");
    for (int unsigned c = 13; c < 26; c++) env.oc_stage_carrier(c, 0, 1'b0);
    commit_expecting(cfg.first_sf, RcCapacity, "13 class-0 carriers");
    check_not_pending("after CAPACITY");

    // 12 x 320 + 160 + 80 + 10 = 4,090 is the largest plan, 10 more is refused
    env.oc_stage_carrier(12, 1, 1'b1);
    env.oc_stage_carrier(13, 2, 1'b1);
    env.oc_stage_carrier(14, 5, 1'b1);
    env.oc_stage_carrier(15, 5, 1'b1);
    commit_expecting(cfg.first_sf, RcCapacity, "4,100 slots");
    env.oc_stage_carrier(15, 5, 1'b0);
    commit_expecting(cfg.first_sf, RcOk, "4,090 slots");
    fixed_population(64);
    env.start_time(cfg.first_sf);
    run_superframes(2, 1'b0);

    // With time valid, COMMIT_LATE comes before CAPACITY, and COMMIT_PENDING first
    env.wait_window(ok);
    env.oc_stage_carrier(15, 4, 1'b1);
    commit_expecting(env.model.next_target - 1, RcCommitLate, "late and 4,110 slots");
    commit_expecting(env.model.next_target + 1, RcCapacity, "4,110 slots");
    check_not_pending("after CAPACITY with time valid");
    env.oc_stage_carrier(15, 4, 1'b0);
    env.oc_stage_carrier(0, 3, 1'b1);
    commit_expecting(env.model.next_target + 1, RcOk, "3,810 slots");
    env.oc_stage_carrier(1, 0, 1'b1);
    commit_expecting(env.model.next_target + 2, RcCommitPending, "second commit");
    env.check_window_end();
    run_superframes(4, 1'b0);
    env.finish();
  endtask

endclass

// -----------------------------------------------------------------------------
// Terminal commands pushed during the store sweep after reset
// -----------------------------------------------------------------------------
class oc_test_early_logon extends oc_test;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm = 0;
  endfunction

  virtual task body();
    logic            [31:0] status;
    logic            [31:0] count;
    longint unsigned        begin_cycle = env.sys.cycle;
    bit                     ok;
    oc_plan_txn             plan;

    // Straight out of reset, before STATUS.init_done
    env.axil.max_delay = 0;
    env.oc_logon(5, 1, 300, 0, 0);
    env.oc_logon(6, 2, 200, 0, 1);
    env.oc_logoff(7);
    env.oc_logon(5, 1, 64, 0, 0);
    env.oc_logoff(6);
    env.oc_logon(6, 2, 64, 0, 0);
    env.read_reg(RegStatus, status);
    if (status[0])
      tb_error("early", $sformatf(
               "STATUS.init_done already set %0d cycles after reset", env.sys.cycle - begin_cycle));

    // No response may come before the sweep ends
    forever begin
      env.read_reg(RegRespCount, count);
      env.read_reg(RegStatus, status);
      if (count != 0 && !status[0]) begin
        tb_error("early", $sformatf("%0d responses before STATUS.init_done", count));
        break;
      end
      if (status[0] || env.sys.cycle - begin_cycle > 100_000) break;
    end
    $display(
        "early figure: 6 terminal commands pushed in the sweep, init_done read after %0d cycles",
        env.sys.cycle - begin_cycle);
    env.axil.max_delay = cfg.axi_delay;
    env.collect_responses();

    // The terminal logged on in the sweep is planned, the one logged off is not
    bring_up();
    stage_modcod_ladder();
    env.oc_stage_carrier(0, 0, 1'b1);
    env.oc_stage_carrier(1, 2, 1'b1);
    env.oc_commit(cfg.first_sf);
    fixed_population(4);
    env.send_esn0(5, 120, 0);
    env.ingest.stop();
    env.start_time(cfg.first_sf);
    env.wait_window(ok);
    env.wait_emitted(cfg.first_sf + sf_t'(cfg.lead), plan);
    if (plan != null && terminal_entries(plan, 5).size() == 0)
      tb_error("early", $sformatf("sf %06h: no burst for tid 5", plan.sf));
    check_terminal(plan, 6, 0, -1, -1, "early");
    run_superframes(2, 1'b1);
    env.finish();
  endtask

endclass

// -----------------------------------------------------------------------------
// LEAD written while a plan computes, a stall on a plan's last beat, and
// RBDC requests that expire around the change
// -----------------------------------------------------------------------------
class oc_test_lead_change extends oc_test;

  localparam int unsigned StallCycles = 4000;

  // RBDC terminals of group 31. Expiring and Lapsed are stamped two
  // superframes before the change and Lasting one, so with RBDC_TIMEOUT 2
  // the first two are found expired in the plan computing at the change and
  // Lasting in the first plan started a superframe later. Expiring is renewed
  // in its expiry superframe while that plan computes.
  localparam int unsigned RbdcTimeout = 2;
  localparam int unsigned RbdcKbps    = 600;
  localparam int unsigned Expiring    = 64;
  localparam int unsigned Lasting     = 65;
  localparam int unsigned Lapsed      = 66;

  sf_t                    change_sf;
  sf_t                    changed_plan;
  sf_t                    stamp         [int unsigned];
  sf_t                    renewal_stamp;
  int unsigned            rbdc_checks;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm      = 0;
    cfg.commit_percent = 0;
  endfunction

  // Returns current_sf in the cycle the message was taken
  task send_rbdc(int unsigned tid, output sf_t taken);
    env.send_message(oc_ingest_driver::message(MsgRbdc, tid, RbdcKbps));
    taken = env.monitor.cycle_sf;
  endtask

  // Returns the target of the plan that was computing when LEAD was written
  // and PLANS_DONE from before its start. With renew set, Lasting is stamped
  // in the quiet window before, and Expiring is renewed after the scan.
  task lead_in_plan(int unsigned lead, output sf_t computing, output logic [31:0] done_before,
                    input bit renew = 1'b0);
    logic            [31:0] status;
    logic            [31:0] done_after;
    longint unsigned        begin_cycle;
    bit                     ok;

    env.wait_window(ok);
    if (renew) send_rbdc(Lasting, stamp[Lasting]);
    env.ingest.stop();
    env.read_counter(CntPlansDone, done_before);
    env.check_window_end();
    @(env.hub.superframe_started);
    env.axil.max_delay = 0;
    begin_cycle = env.sys.cycle;
    do env.read_reg(RegStatus, status); while (!status[2] && env.sys.cycle - begin_cycle < 4000);
    env.wait_plan_computing(computing);
    if (renew) begin
      send_rbdc(Expiring, renewal_stamp);
      env.ingest.stop();
      change_sf     = env.plan_start_sf[computing];
      changed_plan  = computing;
    end
    env.oc_lead(lead);
    env.read_counter(CntPlansDone, done_after);
    env.axil.max_delay = cfg.axi_delay;
    if (!status[2] || done_after != done_before)
      tb_error("lead", $sformatf("LEAD %0d written after plan %06h had finished", lead, computing));
    else
      tb_note(0, "lead", $sformatf("LEAD %0d written while plan %06h computed", lead, computing));
  endtask

  // Three targets planned back to back. The first holds its last beat until
  // the second has been computed behind it.
  task longer_lead();
    sf_t                    computing;
    oc_plan_txn             first;
    oc_plan_txn             second;
    oc_plan_txn             last;
    logic            [31:0] done_before;
    logic            [31:0] done_during;
    logic            [31:0] status;
    logic            [31:0] next;
    longint unsigned        begin_cycle;
    bit                     ok;

    env.wait_window(ok);
    send_rbdc(Expiring, stamp[Expiring]);
    send_rbdc(Lapsed, stamp[Lapsed]);
    env.ingest.stop();
    env.check_window_end();
    @(env.hub.superframe_started);

    lead_in_plan(7, computing, done_before, 1'b1);
    env.plan_sink.stall_last_beat(computing + 1, StallCycles);
    begin_cycle = env.sys.cycle;
    while (env.plan_sink.last_beat_waited < StallCycles * 3 / 4 &&
           env.sys.cycle - begin_cycle < 40_000)
      @(posedge env.sys.clk);
    env.read_counter(CntPlansDone, done_during);
    env.read_reg(RegStatus, status);
    env.read_reg(RegNextTarget, next);
    if (env.plan_sink.last_beat_waited < StallCycles * 3 / 4)
      tb_error("lead", $sformatf("last beat of %06h never held", computing + 1));
    else if (done_during < done_before + 3)
      tb_error("lead", $sformatf(
               "last beat of %06h held: %0d plans done since %06h started, want %06h done too",
               computing + 1,
               done_during - done_before,
               computing,
               computing + 2
               ));
    tb_note(0, "lead", $sformatf(
            "last beat of %06h held: %0d plans done since %06h started, STATUS %02h, NEXT_TARGET %06h",
            computing + 1,
            done_during - done_before,
            computing,
            status[7:0],
            next[SfW-1:0]
            ));

    env.wait_window(ok);
    env.wait_emitted(computing + 3, last);
    env.wait_emitted(computing + 1, first);
    env.wait_emitted(computing + 2, second);
    if (first != null && second != null)
      $display(
          "lead figure: last beat of %06h held %0d cycles, header of %06h %0d cycles later",
          first.sf,
          env.plan_sink.last_beat_waited,
          second.sf,
          second.first_cycle - first.last_cycle
      );
  endtask

  // ---------------------------------------------------------------------------
  // RBDC age across the change
  // ---------------------------------------------------------------------------
  // The request is live when current_sf at the plan's start, as seen at the
  // ingest port, lies less than RBDC_TIMEOUT after its stamp.
  function bit rbdc_live(sf_t target, int unsigned tid);
    sf_t request = (tid == Expiring && target != changed_plan - 1'b1 && target != changed_plan) ?
        renewal_stamp : stamp[tid];
    return sf_t'(env.plan_start_sf[target] - request) < RbdcTimeout;
  endfunction

  task check_rbdc_age();
    int unsigned tids           [3] = '{Expiring, Lasting, Lapsed};
    bit          lasting_expired = 1'b0;
    oc_plan_txn  plan;

    for (sf_t target = changed_plan - 1'b1; target != changed_plan + 6; target++) begin
      env.wait_emitted(target, plan);
      if (plan == null || !env.plan_start_sf.exists(target)) begin
        tb_error("lead", $sformatf("no start or no emission seen for plan %06h", target));
        continue;
      end
      foreach (tids[i]) begin
        int unsigned count = 0;
        bit          live;
        if (tids[i] == Lasting && target == changed_plan - 1'b1) continue;
        live = rbdc_live(target, tids[i]);
        foreach (plan.entries[j])
          if (plan.entries[j].tid == tids[i] && plan.entries[j].category == CatRbdc) count++;
        if ((count > 0) != live)
          tb_error("lead", $sformatf(
                   "plan %06h started in %06h: tid %0d has %0d RBDC bursts, request %s",
                   target,
                   env.plan_start_sf[target],
                   tids[i],
                   count,
                   live ? "live" : "expired"
                   ));
        if (tids[i] == Lasting && !live) lasting_expired = 1'b1;
        rbdc_checks++;
      end
      tb_note(0, "lead", $sformatf(
              "plan %06h started in %06h: RBDC live for Expiring %0d Lasting %0d Lapsed %0d",
              target,
              env.plan_start_sf[target],
              rbdc_live(target, Expiring),
              target == changed_plan - 1'b1 ? 0 : rbdc_live(target, Lasting),
              rbdc_live(target, Lapsed)
              ));
    end

    // The cases must have been reached
    if (!rbdc_live(changed_plan - 1'b1, Expiring) || rbdc_live(changed_plan, Expiring) ||
        !rbdc_live(changed_plan + 1'b1, Expiring) || !rbdc_live(changed_plan, Lasting) ||
        !rbdc_live(changed_plan + 1'b1, Lasting) || !lasting_expired)
      tb_error("lead", $sformatf(
               "RBDC cases not reached: change in %06h, stamps %06h %06h %06h, renewal %06h",
               change_sf,
               stamp[Expiring],
               stamp[Lasting],
               stamp[Lapsed],
               renewal_stamp
               ));
  endtask

  // Planning pauses until the target comes within the shorter lead
  task shorter_lead();
    sf_t         computing;
    sf_t         origin;
    logic [31:0] done_before;
    logic [31:0] status;
    logic [31:0] next;

    lead_in_plan(3, computing, done_before);
    origin = env.hub.current_sf;
    for (int unsigned i = 1; i <= 3; i++) begin
      @(env.hub.superframe_started);
      repeat (3000) @(posedge env.sys.clk);
      env.read_reg(RegNextTarget, next);
      env.read_reg(RegStatus, status);
      if (next[SfW-1:0] != computing + 1 || status[2])
        tb_error("lead", $sformatf(
                 "superframe %06h with LEAD 3: NEXT_TARGET %06h STATUS %02h, want %06h and idle",
                 origin + i,
                 next[SfW-1:0],
                 status[7:0],
                 computing + 1
                 ));
    end
    run_superframes(3, 1'b0);
  endtask

  virtual task body();
    bit ok;

    bring_up();
    env.write_reg(RegRbdcTimeout, RbdcTimeout);
    stage_modcod_ladder();
    env.oc_stage_carrier(0, 0, 1'b1);
    env.oc_stage_carrier(1, 1, 1'b1);
    env.oc_stage_carrier(2, 4, 1'b1);
    env.oc_stage_group(31, 200, 200, 0);
    env.oc_commit(cfg.first_sf);
    fixed_population(64);
    for (int unsigned tid = Expiring; tid <= Lapsed; tid++) env.oc_logon(tid, 31, 0, 4096, 0);
    env.collect_responses();
    env.start_time(cfg.first_sf);
    run_superframes(2, 1'b0);

    longer_lead();
    run_superframes(3, 1'b0);
    check_rbdc_age();
    shorter_lead();

    // Back to the first lead between plans
    env.wait_window(ok);
    env.oc_lead(cfg.lead);
    env.check_window_end();
    run_superframes(3, 1'b0);
    env.finish();
    $display("lead figure: RBDC age checked for %0d terminal plans around the change in %06h",
             rbdc_checks, change_sf);
  endtask

endclass

// -----------------------------------------------------------------------------
// Deadline passing during the CRA pass
// -----------------------------------------------------------------------------
class oc_test_abort_cra extends oc_test_demand;

  int unsigned aborted;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm   = 0;
    cfg.tick_cycles = 100;
  endfunction

  task plan_cycles(output int unsigned cycles, output oc_plan_txn plan);
    logic [31:0] value;
    next_plan(plan);
    env.read_counter(CntLastPlanCycles, value);
    cycles = value;
  endtask

  task aborted_plan(int unsigned deadline, string what, output int unsigned cycles);
    sf_t                    sf = env.model.next_target;
    oc_plan_txn             plan;
    longint unsigned        earlier;
    longint unsigned        later;
    logic            [31:0] data;

    env.write_reg(RegDeadline, deadline);
    env.write_reg(RegIrqStatus, 1 << IrqDeadline);
    read_count(CntPlansCraOnly, earlier);
    env.model.abort_target[sf] = 1'b1;
    plan_cycles(cycles, plan);
    read_count(CntPlansCraOnly, later);
    env.read_reg(RegIrqStatus, data);
    if (later != earlier + 1 || !data[IrqDeadline])
      tb_error("abort", $sformatf(
               "%s: PLANS_CRA_ONLY rose by %0d, IRQ_STATUS %02h", what, later - earlier, data[7:0]
               ));

    // The CRA pass runs to its end past the deadline
    if (cycles < deadline)
      tb_error(
          "abort", $sformatf(
          "%s: plan %06h ended after %0d cycles, before DEADLINE %0d", what, sf, cycles, deadline));
    if (plan == null) return;
    if (!plan.cra_only) tb_error("abort", $sformatf("%s: plan %06h not CRA-only", what, sf));
    foreach (plan.entries[i])
      if (plan.entries[i].category != CatCra)
        tb_error("abort", $sformatf("%s: %s in a CRA-only plan", what, entry_string(plan.entries[i])
                 ));
    aborted++;
    $display(
        "abort figure: DEADLINE %0d (%s), plan %06h ended after %0d cycles with %0d CRA records",
        deadline, what, sf, cycles, plan.records);
  endtask

  virtual task body();
    oc_plan_txn  plan;
    int unsigned scan_only;
    int unsigned with_cra;
    int unsigned complete;
    int unsigned fca;
    int unsigned cra_end;
    int unsigned cycles;
    bit          ok;

    // 128 terminals with CRA ask for 8 class-0 bursts each, 1,024 of 1,280
    // slots, and FCA fills the rest when the plan is complete
    bring_up();
    env.write_reg(RegFcaMax, 0);
    env.write_reg(RegIrqEnable, 1 << IrqDeadline);
    stage_modcod_ladder();
    stage_carriers('{4, 0, 0, 0, 0, 0});
    for (int unsigned g = 0; g < 4; g++) env.oc_stage_group(g, 0, NumSlots, 1);
    env.oc_commit(cfg.first_sf);
    for (int unsigned tid = 0; tid < 128; tid++) env.oc_logon(tid, tid % 4, 0, 0, 0);
    env.collect_responses();
    env.start_time(cfg.first_sf);
    env.wait_window(ok);

    // Plan lengths without and with the CRA pass
    plan_cycles(scan_only, plan);
    for (int unsigned tid = 128; tid < 256; tid++) env.oc_logon(tid, tid % 4, 550, 0, 0);
    env.collect_responses();
    plan_cycles(with_cra, plan);
    env.write_reg(RegFcaMax, 4);
    plan_cycles(complete, plan);
    fca = category_count(plan, -1, CatFca);
    $display(
        "abort figure: %0d cycles without CRA, %0d with %0d CRA bursts, %0d with %0d FCA bursts",
        scan_only, with_cra, category_count(plan, -1, CatCra), complete, fca);
    if (fca == 0) tb_error("abort", "complete plan without FCA bursts");
    if (with_cra < scan_only + 1000)
      tb_error("abort", $sformatf("CRA pass of %0d cycles is too short", with_cra - scan_only));

    // The first aborted plan ends when its CRA pass does, which places the others
    aborted_plan(scan_only + (with_cra - scan_only) / 2, "middle of the CRA pass", cra_end);
    aborted_plan(scan_only, "early in the CRA pass", cycles);
    aborted_plan(cra_end - (cra_end - scan_only) / 8, "late in the CRA pass", cycles);

    env.write_reg(RegDeadline, 800_000);
    next_plan(plan);
    if (plan != null && (plan.cra_only || category_count(plan, -1, CatFca) == 0))
      tb_error("abort", $sformatf("plan %06h after the aborts: %s", plan.sf, plan.header_string()));
    env.finish();
    $display("abort figure: %0d plans aborted in the CRA pass checked", aborted);
  endtask

endclass

// -----------------------------------------------------------------------------
// LOGON and LOGOFF queued before a plan start, executed in its drain
// -----------------------------------------------------------------------------
class oc_test_drain_commands extends oc_test;

  int unsigned drained;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm = 0;
  endfunction

  // The pushes end before the boundary, but the MODCOD stages ahead of the
  // terminal commands keep them queued until the start
  task queued_at_start(int unsigned logon_tid, int unsigned logoff_tid, bit logoff_first);
    longint unsigned        boundary;
    logic            [31:0] status;
    logic            [31:0] count;
    sf_t                    sf;
    oc_plan_txn             plan;
    bit                     ok;

    env.wait_window(ok);
    if (!ok) return;
    env.collect_responses();
    sf       = env.model.next_target;
    boundary = next_boundary();
    wait_cycle(boundary - 240);
    env.axil.max_delay = 0;
    restage_ladder(CmdDepth - 2);
    if (logoff_first) env.oc_logoff(logoff_tid);
    env.oc_logon(logon_tid, 3, 400, 0, 0);
    if (!logoff_first) env.oc_logoff(logoff_tid);
    if (env.sys.cycle + 2 >= boundary)
      tb_error("drain", $sformatf(
               "pushes ended %0d cycles after the boundary", env.sys.cycle - boundary));

    wait_cycle(boundary + 30);
    env.read_reg(RegStatus, status);
    env.read_reg(RegRespCount, count);
    env.axil.max_delay = cfg.axi_delay;
    if (!status[3] || count >= CmdDepth)
      tb_error("drain", $sformatf(
               "plan %06h: STATUS %02h and %0d responses after the start, queue not drained by it",
               sf,
               status[7:0],
               count
               ));
    else drained++;
    env.collect_responses();

    // Both are in the snapshot of the plan that started
    env.wait_window(ok);
    env.wait_emitted(sf, plan);
    if (plan == null) return;
    if (terminal_entries(plan, logon_tid).size() == 0)
      tb_error("drain", $sformatf(
               "sf %06h: no burst for tid %0d logged on in the drain", sf, logon_tid));
    check_terminal(plan, logoff_tid, 0, -1, -1, "drain");
    tb_note(0, "drain", $sformatf(
            "plan %06h: %0d commands still queued at its start", sf, CmdDepth - count));
  endtask

  virtual task body();
    bring_up();
    stage_modcod_ladder();
    env.oc_stage_carrier(0, 0, 1'b1);
    env.oc_stage_carrier(1, 0, 1'b1);
    env.oc_commit(cfg.first_sf);
    fixed_population(32);
    env.start_time(cfg.first_sf);
    run_superframes(2, 1'b0);

    queued_at_start(200, 3, 1'b0);
    queued_at_start(201, 4, 1'b1);
    queued_at_start(3, 200, 1'b0);
    run_superframes(2, 1'b1);
    env.finish();
    $display("drain figure: terminal commands executed in %0d of 3 drains", drained);
  endtask

endclass

// -----------------------------------------------------------------------------
// Reset in the scan and in the CRA pass, then planning from scratch
// -----------------------------------------------------------------------------
class oc_test_reset_in_plan extends oc_test;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm   = 0;
    cfg.tick_cycles = 60;
  endfunction

  // Half the terminals ask for 14 class-0 bursts each, which keeps the CRA
  // pass busy for several thousand cycles
  task setup(sf_t first_sf);
    bring_up();
    stage_modcod_ladder();
    for (int unsigned c = 0; c < 4; c++) env.oc_stage_carrier(c, 0, 1'b1);
    env.oc_commit(first_sf);
    for (int unsigned tid = 0; tid < cfg.terminals; tid++)
      env.oc_logon(tid, tid % NumGroups, (tid % 2 == 1) ? 1000 : 0, 0, 0);
    env.collect_responses();
    env.start_time(first_sf);
    run_superframes(2, 1'b0);
  endtask

  // Reset once the plan of the next superframe is in its scan, or past it
  task reset_in(bit in_scan);
    logic            [31:0] status;
    longint unsigned        begin_cycle;
    bit                     ok;
    sf_t                    target;
    int unsigned            cycles = urand_range(2, 30);

    env.wait_window(ok);
    target = env.model.next_target;
    env.oc_stage_carrier(5, 3, 1'b1);
    env.oc_commit(target + 3);
    env.collect_responses();
    env.check_window_end();
    @(env.hub.superframe_started);
    env.axil.max_delay = 0;
    begin_cycle = env.sys.cycle;
    do env.read_reg(RegStatus, status); while (!status[2] && env.sys.cycle - begin_cycle < 4000);
    if (in_scan) begin
      repeat (100) @(posedge env.sys.clk);
    end else begin
      do env.read_reg(RegStatus, status); while (status[3] && env.sys.cycle - begin_cycle < 20_000);
      repeat (1000) @(posedge env.sys.clk);
    end
    env.read_reg(RegStatus, status);
    env.axil.max_delay = cfg.axi_delay;
    if (!status[2] || status[3] != in_scan)
      tb_error("reset", $sformatf(
               "plan %06h not %s before the reset: STATUS %02h",
               target,
               in_scan ? "in its scan" : "past its scan",
               status[7:0]
               ));
    tb_note(0, "reset", $sformatf(
            "reset for %0d cycles, %0d cycles into plan %06h",
            cycles,
            env.sys.cycle - begin_cycle,
            target
            ));
    env.reset(cycles);
    check_after_reset();
  endtask

  // The plan, the pending commit and the streams start again from nothing
  task check_after_reset();
    logic [31:0] data;
    int unsigned plan_beats = env.plan_sink.beats;
    int unsigned list_beats = env.list_sink.beats;

    env.wait_init_done();
    env.read_reg(RegStatus, data);
    if (data[4:0] != 5'b00001) tb_error("reset", $sformatf("STATUS %02h after reset", data[7:0]));
    env.read_reg(RegCommitSf, data);
    if (data != 0) tb_error("reset", $sformatf("COMMIT_SF %08h after reset", data));
    env.read_reg(RegCurrentSf, data);
    if (data != 0) tb_error("reset", $sformatf("CURRENT_SF %08h after reset", data));
    env.read_reg(RegEpoch, data);
    for (int unsigned i = 0; i < NumCounters; i++) begin
      env.read_counter(counter_e'(i), data);
      if (data != 0)
        tb_error("reset", $sformatf("%s = %0d after reset", oc_env::counter_name(i), data));
    end
    env.check_free();
    repeat (2000) @(posedge env.sys.clk);
    if (env.plan_sink.beats != plan_beats || env.list_sink.beats != list_beats)
      tb_error("reset", $sformatf(
               "%0d plan and %0d list beats after reset without a plan",
               env.plan_sink.beats - plan_beats,
               env.list_sink.beats - list_beats
               ));
  endtask

  virtual task body();
    setup(cfg.first_sf);
    reset_in(1'b1);
    setup(cfg.first_sf + 24'h001000);
    reset_in(1'b0);
    setup(cfg.first_sf + 24'h002000);
    run_superframes(2, 1'b1);
    env.finish();
    $display(
        "reset figure: plans cut by reset in the scan and in the CRA pass, %0d plans on the stream cut",
        env.plan_sink.cut_by_reset);
  endtask

endclass

// -----------------------------------------------------------------------------
// Realigning sync pair whose second sync comes in a plan's drain
// -----------------------------------------------------------------------------
class oc_test_realign_drain extends oc_test_time_jump;

  int unsigned drain_hits;
  int unsigned aborted;
  int unsigned dropped;

  function new(oc_env env);
    super.new(env);
  endfunction

  // LEAD + 1 starts plan P just ahead of the second sync, behind a queue of
  // MODCOD stages that it must execute before its scan
  task drain_jump(int delta);
    int unsigned            lead = env.model.lead;
    sf_t                    old_sf;
    sf_t                    target;
    sf_t                    now;
    longint unsigned        boundary;
    logic            [31:0] status;
    logic            [31:0] count;
    bit                     ok;
    bit                     late;
    bit                     next_kept;

    env.wait_window(ok);
    if (!ok) return;
    env.collect_responses();
    old_sf = env.hub.current_sf;
    target = old_sf + sf_t'(lead) + 2;
    env.hub.jump_next_sync = delta;
    env.plan_sink.hub = null;
    env.check_window_end();

    // First sync of the new time disagrees and is ignored
    @(env.hub.superframe_started);
    env.model.counter[CntTimeFaults]++;
    wait_next_target(target);
    env.predict_through(target);
    check_current(old_sf + 1'b1, "first sync of a jump");

    boundary = next_boundary();
    wait_cycle(boundary - 250);
    env.axil.max_delay = 0;
    restage_ladder(CmdDepth - 1);
    if (env.sys.cycle + 40 < boundary) wait_cycle(boundary - 40);
    env.oc_lead(lead + 1);
    do
      env.read_reg(RegStatus, status);
    while (status[3:2] == 2'b00 && env.sys.cycle + 8 < boundary);
    if (status[3:2] == 2'b00 || env.sys.cycle + 2 >= boundary)
      tb_error("time", $sformatf(
               "plan %06h not started before the second sync: STATUS %02h %0d cycles before it",
               target,
               status[7:0],
               boundary - env.sys.cycle
               ));
    wait_cycle(boundary + 30);
    env.read_reg(RegRespCount, count);
    env.axil.max_delay = cfg.axi_delay;
    if (count >= CmdDepth - 1)
      tb_error("time", $sformatf("queue of plan %06h drained before the second sync", target));
    else drain_hits++;

    // The second sync realigns; P is late when it now lies within min_lead
    now = env.hub.current_sf;
    env.model.counter[CntTimeFaults]++;
    late = !sf_after_or_at(target, now + sf_t'(env.model.late_limit()));
    if (late) begin
      env.model.abort_target[target] = 1'b1;
      aborted++;
    end
    env.predict_through(target + 1'b1);
    next_kept = env.model.realign(now);
    skipped += env.model.skip_late(now);
    if (sf_after_or_at(now, target)) begin
      env.scoreboard.expect_dropped(target);
      dropped++;
    end
    if (next_kept) kept++;
    else restarted++;
    jumps++;
    env.collect_responses();
    check_current(now, "second sync of a jump");
    tb_note(0, "time", $sformatf(
            "jump %0d with plan %06h draining: now %06h, %s, next_target %s at %06h",
            delta,
            target,
            now,
            late ? "plan late" : "plan in time",
            next_kept ? "kept" : "restarted",
            env.model.next_target
            ));

    run_superframes(2, 1'b0);
    env.plan_sink.hub = env.hub;
    env.wait_window(ok);
    env.oc_lead(lead);
    env.check_window_end();
    run_superframes(2, 1'b0);
  endtask

  virtual task body();
    bring_up();
    stage_modcod_ladder();
    stage_random_carriers(4);
    env.oc_commit(cfg.first_sf);
    fixed_population(48);
    env.start_time(cfg.first_sf);
    run_superframes(2, 1'b0);

    drain_jump(2);
    drain_jump(3);
    drain_jump(-1);
    drain_jump(20);
    env.finish();
    check_sequence();
    $display(
        "realign figure: %0d jumps with the second sync in a drain (%0d seen), next_target kept %0d and restarted %0d times, %0d plans aborted as late, %0d dropped",
        jumps, drain_hits, kept, restarted, aborted, dropped);
  endtask

endclass

// -----------------------------------------------------------------------------
// Ingest ready low for one cycle per terminal command in the store
// -----------------------------------------------------------------------------
class oc_test_ingest_ready extends oc_test;

  longint unsigned low_cycles;
  bit              counting;
  bit              stop_messages;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm  = 0;
    cfg.ingest_gap = 0;
  endfunction

  task count_low();
    forever begin
      @(negedge env.sys.clk);
      if (counting && env.sys.rst_n && env.ingest.vif.tready !== 1'b1) low_cycles++;
    end
  endtask

  // Every kind of message, valid or dropped, back to back. The commands go to
  // tids 4 to 7, which the messages leave alone, because the model applies a
  // command when it is pushed and the block some cycles later.
  task messages();
    int unsigned n = 0;
    while (!stop_messages) begin
      int unsigned tid = urand_range(8, 15);
      case (n % 6)
        0: env.send_esn0(tid, int'(urand_range(0, 300)) - 100, urand_range(0, 5));
        1: env.send_message(oc_ingest_driver::message(MsgVbdc, tid, urand_range(1, 3000)));
        2: env.send_message(oc_ingest_driver::message(MsgRbdc, tid, urand_range(1, 500)));
        3: env.send_message(oc_ingest_driver::message(MsgVbdc, cfg.terminals, 100));
        4: env.send_message(oc_ingest_driver::message(msg_type_e'(4'h7), tid, 0));
        default: env.send_esn0(tid, 0, 7);
      endcase
      n++;
    end
  endtask

  // One command with the low cycles it must cause
  task command(logic [3:0] opcode, int unsigned tid, int unsigned class_min, result_e want);
    longint unsigned earlier = low_cycles;
    result_e         code;
    int unsigned     expected;
    if (opcode == OpLogon) env.oc_logon(tid, 3, 64, 0, class_min);
    else if (opcode == OpLogoff) env.oc_logoff(tid);
    else env.push(opcode, 0, 0);
    code = env.want_responses[$].code;
    env.collect_responses();
    repeat (8) @(posedge env.sys.clk);
    expected = ((opcode == OpLogon || opcode == OpLogoff) && code != RcRange) ? 1 : 0;
    if (code != want)
      tb_error("ready", $sformatf("op %0d tid %0d: model code %s, case meant %s", opcode, tid,
                                  rc_name(code), rc_name(want)));
    if (low_cycles - earlier != expected)
      tb_error("ready", $sformatf("op %0d tid %0d answered %s: ready low %0d cycles, want %0d",
                                  opcode, tid, rc_name(code), low_cycles - earlier, expected));
    $display("ready figure: op %0d tid %0d answered %s, ready low %0d cycles", opcode, tid,
             rc_name(code), low_cycles - earlier);
  endtask

  virtual task body();
    longint unsigned earlier;

    // No hub time, so no plan starts and nothing holds the port
    bring_up();
    for (int unsigned tid = 8; tid < 12; tid++) env.oc_logon(tid, 1, 64, 200, 0);
    env.collect_responses();
    fork
      count_low();
    join_none
    low_cycles    = 0;
    counting      = 1'b1;
    stop_messages = 1'b0;
    fork
      messages();
    join_none

    command(OpLogon, 5, 0, RcOk);
    command(OpLogon, 5, 1, RcTidBusy);
    command(OpLogoff, 6, 0, RcTidAbsent);
    command(OpLogoff, 5, 0, RcOk);
    command(OpLogon, 5, 0, RcTidBusy);
    command(OpLogoff, 5, 0, RcTidAbsent);
    command(OpLogon, cfg.terminals, 0, RcRange);
    command(OpLogon, 7, 6, RcRange);
    command(OpLogoff, cfg.terminals + 1, 0, RcRange);
    command(OpNop, 0, 0, RcOk);
    command(OpLogon, 4, 2, RcOk);

    // Messages and register traffic alone
    earlier = low_cycles;
    repeat (2000) @(posedge env.sys.clk);
    if (low_cycles != earlier)
      tb_error("ready", $sformatf("ready low %0d cycles with no command", low_cycles - earlier));
    stop_messages = 1'b1;
    repeat (20) @(posedge env.sys.clk);
    counting = 1'b0;
    $display("ready figure: %0d messages sent, ready low %0d cycles in all", env.messages,
             low_cycles);
    env.finish();
  endtask

endclass

// =============================================================================
// LOGON and LOGOFF queued back to back
// =============================================================================
class oc_test_logon_spacing extends oc_test;

  longint unsigned low_at      [$];
  bit              counting;
  bit              stop_messages;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm  = 0;
    cfg.ingest_gap = 0;
    cfg.axi_delay  = 0;
  endfunction

  task record_low();
    forever begin
      @(negedge env.sys.clk);
      if (counting && env.sys.rst_n && env.ingest.vif.tready !== 1'b1) low_at.push_back(tb_cycle);
    end
  endtask

  // Es/N0 reports at full rate take a credit of the store each, as a LOGON does
  task messages();
    while (!stop_messages) env.send_esn0(urand_range(8, 15), int'(urand_range(0, 300)) - 100, 0);
  endtask

  virtual task body();
    int unsigned stores = 0;
    int unsigned closest = 0;

    // No hub time, so no plan starts and nothing holds the port
    bring_up();
    for (int unsigned tid = 8; tid < 16; tid++) env.oc_logon(tid, 1, 64, 200, 0);
    env.collect_responses();
    fork
      record_low();
    join_none
    counting      = 1'b1;
    stop_messages = 1'b0;
    fork
      messages();
    join_none

    // Modcod restages keep the executor busy while the terminal commands
    // queue up behind them, so these then run with no gap in the queue
    // (at most 15 commands, or push waits for the responses).
    restage_ladder(4);
    env.oc_logon(16, 2, 64, 0, 0);
    env.oc_logon(17, 2, 64, 0, 1);
    env.oc_logon(16, 2, 64, 0, 0);
    env.oc_logoff(16);
    env.oc_logon(cfg.terminals, 2, 64, 0, 0);
    env.oc_logoff(18);
    env.oc_logoff(17);
    env.oc_logoff(17);
    env.oc_logon(16, 2, 64, 0, 0);
    env.oc_logon(19, 2, 64, 0, 3);
    env.oc_logoff(19);
    foreach (env.want_responses[i])
      if (env.want_responses[i].opcode inside {OpLogon, OpLogoff} &&
          env.want_responses[i].code != RcRange)
        stores++;
    env.collect_responses();
    repeat (20) @(posedge env.sys.clk);
    stop_messages = 1'b1;
    repeat (20) @(posedge env.sys.clk);
    counting = 1'b0;

    // One low cycle per store access, never two adjacent
    if (low_at.size() != stores)
      tb_error("spacing", $sformatf("ingest ready low %0d cycles for %0d LOGON and LOGOFF",
                                    low_at.size(), stores));
    for (int unsigned i = 1; i < low_at.size(); i++) begin
      int unsigned gap = int'(low_at[i] - low_at[i-1]);
      if (closest == 0 || gap < closest) closest = gap;
      if (gap < 2)
        tb_error("spacing", $sformatf("ingest ready low in cycles %0d and %0d", low_at[i-1],
                                      low_at[i]));
    end
    $display("spacing figure: %0d LOGON and LOGOFF, ready low %0d cycles, closest %0d cycles apart",
             stores, low_at.size(), closest);
    env.finish();
  endtask

endclass
