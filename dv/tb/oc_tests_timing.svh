// =============================================================================
// oc_tests_timing.svh : guard, hub time, stall, deadline and queue tests
// =============================================================================

// -----------------------------------------------------------------------------
// Guard after a CRA-only plan, and the every-other-slot limit
// -----------------------------------------------------------------------------
class oc_test_edge_guard extends oc_test;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm = 0;
  endfunction

  task next_plan(output oc_plan_txn plan, output longint unsigned unplaced);
    sf_t             sf = env.model.next_target;
    longint unsigned earlier;
    longint unsigned later;
    bit              ok;
    read_count(CntUnplacedCra, earlier);
    env.check_window_end();
    @(env.hub.superframe_started);
    env.wait_window(ok);
    read_count(CntUnplacedCra, later);
    unplaced = later - earlier;
    env.wait_emitted(sf, plan);
  endtask

  function void check_starts(oc_plan_txn plan, int unsigned tid, int unsigned starts[$]);
    entry_queue_t found;
    if (plan == null) return;
    found = terminal_entries(plan, tid);
    if (found.size() != starts.size()) begin
      tb_error("guard", $sformatf(
               "sf %06h tid %0d: %0d bursts, want %0d", plan.sf, tid, found.size(), starts.size()));
      return;
    end
    foreach (found[i])
    if (found[i].start != starts[i])
      tb_error("guard", $sformatf(
               "sf %06h tid %0d burst %0d at unit %0d, want %0d",
               plan.sf,
               tid,
               i,
               found[i].start,
               starts[i]
               ));
  endfunction

  virtual task body();
    oc_plan_txn      plan;
    oc_plan_txn      previous;
    longint unsigned unplaced;
    int unsigned     even_units;
    bit              ok;

    // A short deadline makes every plan CRA-only. Only class 5 is usable,
    // and ten single bursts fill the class-5 carrier, so tid 9 ends at 319.
    bring_up();
    env.write_reg(RegDeadline, 16);
    env.write_reg(RegEsn0Init, esn0_word(-250));
    stage_modcod_ladder();
    env.oc_stage_carrier(0, 5, 1'b1);
    env.oc_commit(cfg.first_sf);
    for (int unsigned tid = 0; tid < 10; tid++) env.oc_logon(tid, 0, 40, 0, 0);
    env.collect_responses();
    env.start_time(cfg.first_sf);
    env.wait_window(ok);
    env.wait_emitted(cfg.first_sf + sf_t'(cfg.lead), previous);
    check_starts(previous, 9, '{288});
    if (previous != null && !previous.cra_only)
      tb_error("guard", $sformatf("plan %06h not CRA-only", previous.sf));

    // Alone, tid 9 would take unit 0, which the CRA-only plan before guards
    for (int unsigned tid = 0; tid < 9; tid++) env.oc_logoff(tid);
    env.collect_responses();
    next_plan(plan, unplaced);
    check_starts(plan, 9, '{32});
    if (plan != null && !plan.cra_only)
      tb_error("guard", $sformatf("plan %06h not CRA-only", plan.sf));

    // Complete plans again. A class-5 CRA of six bursts gets five, and a
    // class-0 CRA of 255 bursts gets every other unit.
    env.write_reg(RegDeadline, 800_000);
    env.oc_logoff(9);
    env.oc_logon(20, 0, 250, 0, 0);
    env.write_reg(RegEsn0Init, esn0_word(-20));
    env.oc_logon(21, 0, 20000, 0, 0);
    env.oc_stage_carrier(1, 0, 1'b1);
    env.oc_commit(env.model.next_target);
    env.collect_responses();
    next_plan(plan, unplaced);
    check_starts(plan, 20, '{0, 64, 128, 192, 256});
    check_terminal(plan, 21, 160, 0, 0, "guard");
    even_units = 0;
    if (plan != null) begin
      foreach (plan.entries[i])
      if (plan.entries[i].tid == 21 && plan.entries[i].start % 2 == 0) even_units++;
      if (even_units != 160)
        tb_error("guard", $sformatf("tid 21 has %0d bursts on even units, want 160", even_units));
      if (adjacent_pairs(plan) != 0)
        tb_error("guard", $sformatf(
                 "sf %06h: %0d adjacent bursts of one terminal", plan.sf, adjacent_pairs(plan)));
    end
    if (unplaced != 96)
      tb_error("guard", $sformatf("UNPLACED_CRA rose by %0d in one plan, want 1 + 95", unplaced));
    $display("guard figure: class-5 CRA of 6 got %0d, class-0 CRA of 255 got %0d, %0d unplaced",
             (plan == null) ? 0 : terminal_entries(plan, 20).size(),
             (plan == null) ? 0 : terminal_entries(plan, 21).size(), unplaced);
    env.finish();
  endtask

endclass

// -----------------------------------------------------------------------------
// Hub time: one corrupted sync, and real jumps forward and back
// -----------------------------------------------------------------------------
class oc_test_time_jump extends oc_test;

  int unsigned jumps;
  int unsigned kept;
  int unsigned restarted;
  int unsigned skipped;
  int unsigned commits_checked;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm      = 0;
    cfg.commit_percent = 0;
  endfunction

  task wait_next_target(sf_t want);
    logic            [31:0] next;
    logic            [31:0] status;
    longint unsigned        begin_cycle = env.sys.cycle;
    forever begin
      env.read_reg(RegNextTarget, next);
      env.read_reg(RegStatus, status);
      if (next[SfW-1:0] == want && !status[2] && !status[3]) return;
      if (env.sys.cycle - begin_cycle > NumUnits * cfg.tick_cycles) begin
        tb_error("time", $sformatf("NEXT_TARGET %06h, want %06h", next[SfW-1:0], want));
        return;
      end
      repeat (16) @(posedge env.sys.clk);
    end
  endtask

  task check_current(sf_t want, string what);
    logic [31:0] data;
    env.read_reg(RegCurrentSf, data);
    if (data[SfW-1:0] != want)
      tb_error("time", $sformatf("%s: CURRENT_SF %06h, want %06h", what, data[SfW-1:0], want));
  endtask

  task corrupted_sync();
    bit  ok;
    sf_t earlier;
    env.wait_window(ok);
    earlier = env.hub.current_sf;
    env.hub.corrupt_next_sync = 1'b1;
    env.check_window_end();
    @(env.hub.superframe_started);
    env.model.counter[CntTimeFaults]++;
    repeat (40) @(posedge env.sys.clk);
    check_current(earlier + 1'b1, "corrupted sync");
    run_superframes(2, 1'b1);

    // A sync between ticks disagrees even with the right number
    env.wait_window(ok);
    env.hub.stray_sync = 1'b1;
    while (env.hub.stray_sync) @(posedge env.sys.clk);
    env.model.counter[CntTimeFaults]++;
    repeat (40) @(posedge env.sys.clk);
    check_current(env.hub.current_sf, "sync between ticks");
    env.check_window_end();
    @(env.hub.superframe_started);
    run_superframes(2, 1'b1);
  endtask

  // Hub time moves by delta superframes at the next boundary
  task jump(int delta, bit with_commit);
    bit                 ok;
    sf_t                old_sf;
    sf_t                now;
    logic        [31:0] data;
    bit                 next_kept;
    int unsigned        late;
    bit                 committed = 1'b0;
    sf_t                commit_sf;
    epoch_t             commit_epoch;
    oc_plan_txn         plan;

    env.wait_window(ok);
    if (!ok) return;
    old_sf = env.hub.current_sf;
    if (with_commit && !env.model.commit_pending) begin
      env.oc_stage_carrier(urand_range(0, 15), urand_range(0, 5), 1'b1);
      trim_capacity();
      env.oc_commit(env.model.next_target + 2);
      env.collect_responses();
      committed    = env.model.commit_pending;
      commit_sf    = env.model.commit_sf;
      commit_epoch = env.model.epoch + 1'b1;
    end
    env.hub.jump_next_sync = delta;
    env.plan_sink.hub = null;
    env.check_window_end();

    // First sync of the new time disagrees and is ignored
    @(env.hub.superframe_started);
    env.model.counter[CntTimeFaults]++;
    wait_next_target(old_sf + sf_t'(cfg.lead) + 2);
    env.predict_through(old_sf + sf_t'(cfg.lead) + 2);
    check_current(old_sf + 1'b1, "first sync of a jump");

    // The second agrees with the first and realigns the count
    @(env.hub.superframe_started);
    env.model.counter[CntTimeFaults]++;
    now = env.hub.current_sf;
    repeat (40) @(posedge env.sys.clk);
    check_current(now, "second sync of a jump");
    next_kept = env.model.realign(now);
    late = env.model.skip_late(now);
    if (next_kept) kept++;
    else begin
      restarted++;
      if (delta < 0) env.scoreboard.restart_order();
    end
    skipped += late;
    jumps++;
    // A commit whose plan cannot have started yet must still be pending
    env.read_reg(RegCommitSf, data);
    if (env.model.commit_pending && !sf_after_or_at(
            now + sf_t'(cfg.lead), env.model.commit_sf
        ) && data != {1'b1, 7'h0, env.model.commit_sf})
      tb_error("time", $sformatf(
               "COMMIT_SF %08h after realignment, want pending for %06h", data, env.model.commit_sf
               ));
    tb_note(0, "time", $sformatf(
            "jump %0d: now %06h, next_target %s at %06h, %0d skipped",
            delta,
            now,
            next_kept ? "kept" : "restarted",
            env.model.next_target,
            late
            ));
    env.plan_sink.hub = env.hub;
    run_superframes(2, 1'b1);

    // The commit takes effect in the plan of its target
    for (
        int i = 0;
        i < 4 && committed && !sf_after_or_at(env.model.next_target - 1'b1, commit_sf);
        i++
    ) begin
      @(env.hub.superframe_started);
      run_superframes(1, 1'b1);
    end
    if (committed && sf_after_or_at(env.model.next_target - 1'b1, commit_sf)) begin
      env.wait_emitted(commit_sf, plan);
      if (plan != null && plan.epoch != commit_epoch)
        tb_error("time", $sformatf(
                 "plan %06h in epoch %0d, want %0d", commit_sf, plan.epoch, commit_epoch));
      if (env.scoreboard.emitted_log.exists(
              commit_sf - 1'b1
          ) && env.scoreboard.emitted_log[commit_sf-1'b1].epoch != commit_epoch - 1'b1)
        tb_error("time", $sformatf("plan %06h already in the epoch of the commit", commit_sf - 1'b1
                 ));
      commits_checked++;
    end
  endtask

  // Emitted order must be the order the model planned in
  function void check_sequence();
    sf_t planned[$] = env.scoreboard.predicted_order;
    sf_t emitted[$] = env.scoreboard.emitted_order;
    string text = "";
    if (planned.size() != emitted.size())
      tb_error("time", $sformatf("%0d plans emitted, %0d planned", emitted.size(), planned.size()));
    foreach (emitted[i]) begin
      if (i < planned.size() && planned[i] != emitted[i]) begin
        tb_error("time", $sformatf(
                 "plan %0d emitted is sf %06h, planned %06h", i, emitted[i], planned[i]));
        break;
      end
    end
    foreach (emitted[i]) begin
      if (i == 0 || emitted[i] != emitted[i-1] + 1'b1)
        text = {
          text, (i == 0) ? "" : $sformatf("..%06h ", emitted[i-1]), $sformatf("%06h", emitted[i])
        };
    end
    if (emitted.size() > 0) text = {text, $sformatf("..%06h", emitted[$])};
    $display("time sequence: %s", text);
  endfunction

  virtual task body();
    bring_up();
    stage_modcod_ladder();
    stage_random_carriers(4);
    env.oc_commit(cfg.first_sf);
    fixed_population(48);
    env.start_time(cfg.first_sf);
    run_superframes(2, 1'b1);

    corrupted_sync();
    jump(2, 1'b1);
    jump(3, 1'b0);
    jump(-2, 1'b1);
    jump(20, 1'b0);
    jump(-20, 1'b1);
    env.finish();
    check_sequence();
    $display(
        "time figure: %0d jumps, next_target kept %0d times and restarted %0d times, %0d targets skipped, %0d commits across a jump checked",
        jumps, kept, restarted, skipped, commits_checked);
  endtask

endclass

// -----------------------------------------------------------------------------
// Output stall: a late plan dropped, late targets skipped, then recovery
// -----------------------------------------------------------------------------
class oc_test_stall extends oc_test;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm = 0;
  endfunction

  // Both streams stop after the header of plan held. Plan held + 1 is
  // computed into the other buffer and must be dropped, and the targets after
  // it that are late when the buffers free must be skipped.
  task episode(int unsigned extra, int unsigned release_unit);
    bit                     ok;
    sf_t                    held;
    sf_t                    release_sf;
    sf_t                    first;
    int unsigned            late;
    logic            [31:0] data;
    longint unsigned        value;
    string                  outcome = "complete";

    env.wait_window(ok);
    held = env.model.next_target;
    env.write_reg(RegIrqStatus, (1 << IrqDropped) | (1 << IrqSkipped) | (1 << IrqDeadline));
    env.plan_sink.hold_after_header(held);
    env.list_sink.hold_after_header(held);
    env.check_window_end();
    @(env.hub.superframe_started);
    @(env.hub.superframe_started);
    repeat (4000) @(posedge env.sys.clk);
    env.read_reg(RegNextTarget, data);
    if (data[SfW-1:0] != held + 2)
      tb_error("stall", $sformatf("NEXT_TARGET %06h, want %06h", data[SfW-1:0], held + 2));
    env.predict_through(held + 2);
    if (!env.plan_sink.ready.held || !env.list_sink.ready.held)
      tb_error("stall", $sformatf("streams not held after the header of %06h", held));
    env.scoreboard.expect_dropped(held + 1'b1);

    // Nothing starts or is skipped while no buffer is free
    release_sf = held + 1'b1 + sf_t'(extra);
    while (env.hub.current_sf != release_sf) begin
      @(env.hub.superframe_started);
      repeat (2000) @(posedge env.sys.clk);
      env.read_reg(RegNextTarget, data);
      if (data[SfW-1:0] != held + 2)
        tb_error("stall", $sformatf("NEXT_TARGET %06h during the stall", data[SfW-1:0]));
      read_count(CntPlansSkipped, value);
      if (value != env.model.counter[CntPlansSkipped])
        tb_error("stall", $sformatf("PLANS_SKIPPED %0d during the stall", value));
    end
    while (env.hub.unit < release_unit) @(posedge env.sys.clk);
    env.plan_sink.release_hold();
    env.list_sink.release_hold();
    late  = env.model.skip_late(release_sf);
    first = env.model.next_target;

    // Released late in the superframe, the first plan can still be computing
    // at the boundary, when its target comes within min_lead. The counters
    // tell whether it completed, was aborted or had to be skipped.
    if (release_unit + 40 > NumUnits) begin
      longint unsigned cra_only;
      @(env.hub.superframe_started);
      repeat (3000) @(posedge env.sys.clk);
      read_count(CntPlansSkipped, value);
      read_count(CntPlansCraOnly, cra_only);
      if (value == env.model.counter[CntPlansSkipped] + 1) begin
        env.model.skip_target();
        late++;
        outcome = "skipped";
      end else if (cra_only == env.model.counter[CntPlansCraOnly] + 1) begin
        env.model.abort_target[first] = 1'b1;
        outcome = "aborted";
      end
    end

    env.wait_window(ok);
    repeat (100) @(posedge env.sys.clk);
    env.read_reg(RegIrqStatus, data);
    if (!data[IrqDropped] || !data[IrqSkipped])
      tb_error("stall", $sformatf("IRQ_STATUS %02h after the stall", data[7:0]));
    if (data[IrqDeadline] != (outcome == "aborted"))
      tb_error("stall", $sformatf("IRQ_STATUS %02h with the first plan %s", data[7:0], outcome));
    if (!tb_irq) tb_error("stall", "irq low with DROPPED and SKIPPED enabled and set");
    read_count(CntPlansDropped, value);
    if (value != env.model.counter[CntPlansDropped])
      tb_error("stall", $sformatf(
               "PLANS_DROPPED %0d, want %0d", value, env.model.counter[CntPlansDropped]));
    read_count(CntPlansSkipped, value);
    if (value != env.model.counter[CntPlansSkipped])
      tb_error("stall", $sformatf(
               "PLANS_SKIPPED %0d, want %0d", value, env.model.counter[CntPlansSkipped]));
    env.write_reg(RegIrqStatus, (1 << IrqDropped) | (1 << IrqSkipped) | (1 << IrqDeadline));
    repeat (4) @(posedge env.sys.clk);
    if (tb_irq) tb_error("stall", "irq still high after clearing");
    env.check_window_end();
    $display(
        "stall figure: held after %06h until %06h unit %0d, 1 plan dropped, %0d skipped, first plan %06h %s",
        held, release_sf, release_unit, late, first, outcome);
  endtask

  virtual task body();
    int unsigned extra = 1;

    void'($value$plusargs("STALL_SF=%d", extra));
    bring_up();
    stage_modcod_ladder();
    stage_random_carriers(4);
    env.oc_commit(cfg.first_sf);
    fixed_population(64);
    env.write_reg(RegIrqEnable, (1 << IrqDropped) | (1 << IrqSkipped));
    env.start_time(cfg.first_sf);
    run_superframes(2, 1'b1);

    episode(extra, 100);
    run_superframes(3, 1'b1);
    episode(0, 300);
    run_superframes(3, 1'b1);
    env.finish();
    $display("stall: %0d plan headers offered after their superframe began",
             env.plan_sink.late_offers);
  endtask

endclass

// -----------------------------------------------------------------------------
// Deadline abort to the CRA-only plan
// -----------------------------------------------------------------------------
class oc_test_deadline extends oc_test;

  int unsigned aborted_checked;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.superframes = 3;
  endfunction

  // Runs one window of random stimulus and checks the plan it fed
  task aborted_plan(bit want_cra_only);
    sf_t        sf = env.model.next_target;
    oc_plan_txn plan;
    bit         ok;
    random_window();
    @(env.hub.superframe_started);
    env.wait_window(ok);
    env.wait_emitted(sf, plan);
    if (plan == null) return;
    if (plan.cra_only != want_cra_only)
      tb_error("deadline", $sformatf(
               "plan %s, want cra_only %0d", plan.header_string(), want_cra_only));
    foreach (plan.entries[i])
      if (plan.entries[i].category != CatCra)
        tb_error("deadline", $sformatf(
                 "sf %06h: %s in a CRA-only plan", plan.sf, entry_string(plan.entries[i])));
    if (want_cra_only) aborted_checked++;
  endtask

  virtual task body();
    bit                     ok;
    logic            [31:0] data;
    longint unsigned        earlier;
    longint unsigned        later;

    bring_up();
    stage_modcod_ladder();
    stage_random_carriers(5);
    env.oc_commit(cfg.first_sf);
    fixed_population(80);
    env.write_reg(RegIrqEnable, 1 << IrqDeadline);
    env.start_time(cfg.first_sf);
    run_superframes(2, 1'b1);

    // DEADLINE below the scan length: every plan is aborted after its CRA pass
    env.wait_window(ok);
    read_count(CntPlansCraOnly, earlier);
    env.read_reg(RegIrqStatus, data);
    if (data[IrqDeadline]) tb_error("deadline", "DEADLINE set before any abort");
    env.write_reg(RegDeadline, 100);
    for (int i = 0; i < 3; i++) aborted_plan(1'b1);
    env.read_reg(RegIrqStatus, data);
    if (!data[IrqDeadline]) tb_error("deadline", $sformatf("IRQ_STATUS %02h", data[7:0]));
    if (!tb_irq) tb_error("deadline", "irq low with DEADLINE enabled and set");
    env.write_reg(RegIrqStatus, 1 << IrqDeadline);
    repeat (4) @(posedge env.sys.clk);
    if (tb_irq) tb_error("deadline", "irq still high after clearing DEADLINE");
    env.write_reg(RegDeadline, 0);
    aborted_plan(1'b1);
    read_count(CntPlansCraOnly, later);
    if (later - earlier != 4)
      tb_error("deadline", $sformatf("PLANS_CRA_ONLY rose by %0d, want 4", later - earlier));

    // Full plans again
    env.write_reg(RegIrqStatus, 1 << IrqDeadline);
    env.write_reg(RegDeadline, 800_000);
    aborted_plan(1'b0);
    aborted_plan(1'b0);
    env.read_reg(RegIrqStatus, data);
    if (data[IrqDeadline]) tb_error("deadline", "DEADLINE raised by a complete plan");
    env.finish();
    $display("deadline figure: %0d aborted plans checked, PLANS_CRA_ONLY rose by %0d",
             aborted_checked, later - earlier);
  endtask

endclass

// -----------------------------------------------------------------------------
// Command queue: reserved responses, pushes across a start, the hold
// -----------------------------------------------------------------------------
class oc_test_cmd_queue extends oc_test;

  bit          pushes_done;
  int unsigned longest_wait;
  int unsigned refused;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm = 0;
  endfunction

  // Pops the oldest response and checks it
  task pop_one();
    logic      [31:0] data;
    response_t        want = env.want_responses.pop_front();
    env.pop_response(data);
    if (data[15:0] != {want.tag, 4'(want.opcode), 4'(want.code)})
      tb_error(
          "queue", $sformatf(
          "response %08h, want tag %0d op %0d %s", data, want.tag, want.opcode, rc_name(want.code)
          ));
  endtask

  task refused_push();
    logic [1:0] resp;
    env.raw_push(OpNop, 8'hEE, resp);
    if (resp != 2'b10) tb_error("queue", $sformatf("push at CMD_FREE 0: bresp %0d", resp));
    env.model.counter[CntCmdOverflow]++;
    refused++;
  endtask

  // Sixteen commands of every kind fill the queue with their responses
  task reservation();
    logic [31:0] data;
    bit          ok;
    bit          found;
    env.wait_window(ok);
    env.collect_responses();
    env.check_free();
    for (int unsigned i = 0; i < CmdDepth; i++) begin
      case (i % 5)
        0: env.push(OpNop, 0, 0);
        1: env.oc_stage_group(i, 20, 200, 2);
        2: env.oc_logon(pick_absent(found), 1, 64, 0, 0);
        3: env.oc_logoff(pick_present(found));
        default: env.push(4'd13, i, 0);
      endcase
      env.check_free();
    end
    refused_push();
    repeat (100) @(posedge env.sys.clk);
    env.read_reg(RegRespCount, data);
    if (data != CmdDepth) tb_error("queue", $sformatf("RESP_COUNT %0d, want 16", data));
    env.read_reg(RegIrqStatus, data);
    if (!data[IrqCmdOverflow]) tb_error("queue", "CMD_OVERFLOW not set");
    pop_one();
    env.check_free();
    env.push(OpNop, 0, 0);
    env.check_free();
    refused_push();
    env.collect_responses();
    env.check_free();
    env.write_reg(RegIrqStatus, 1 << IrqCmdOverflow);
    env.check_window_end();
  endtask

  // Commands and ingest pushed across a plan start. The commands that may land
  // on either side leave the plan unchanged: logons and logoffs of terminals
  // without CRA, group stages without a commit, and VBDC messages.
  task across_start();
    bit              ok;
    longint unsigned boundary;
    env.wait_window(ok);
    for (int unsigned i = 0; i < 8; i++) env.oc_logon(100 + i, 2, 0, 0, 0);
    env.collect_responses();
    env.ingest.gap_percent = 0;
    boundary = env.sys.cycle + env.hub.cycles_to_boundary();
    while (env.sys.cycle + 250 < boundary) @(posedge env.sys.clk);
    pushes_done  = 1'b0;
    longest_wait = 0;
    fork
      begin
        for (int unsigned i = 0; i < 40; i++) begin
          while (env.want_responses.size() >= 12) @(posedge env.sys.clk);
          case (i % 5)
            0: env.push(OpNop, 0, 0);
            1: env.oc_stage_group(i % 32, 10, 100, 1);
            2: env.oc_logon(120 + i, 2, 0, 0, 0);
            3: env.oc_logoff(100 + i / 5);
            default: env.push(4'd11, i, i);
          endcase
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
        while (!pushes_done)
        env.send_message(oc_ingest_driver::message(MsgVbdc, urand_range(0, 47), urand_range(1, 900)
                         ));
        env.ingest.stop();
      end
      watch_ingest();
    join
    env.ingest.gap_percent = cfg.ingest_gap;
    $display("queue: 40 commands and %0d messages across a plan start, ingest held for %0d cycles",
             env.ingest.sent, longest_wait);
  endtask

  task watch_ingest();
    virtual oc_ingest_tb_if vif = env.ingest.vif;
    int unsigned            run = 0;
    while (!pushes_done) begin
      @(posedge env.sys.clk);
      if (vif.tvalid && !vif.tready) run++;
      else begin
        if (run > longest_wait) longest_wait = run;
        run = 0;
      end
    end
  endtask

  // A stage during the hold runs later the drain, a logon waits for its end
  task during_hold();
    bit                     ok;
    bit                     found;
    sf_t                    target;
    logic            [31:0] status;
    logic            [31:0] count;
    longint unsigned        rise;
    longint unsigned        fall;
    longint unsigned        begin_cycle;

    env.wait_window(ok);
    env.collect_responses();
    target = env.model.next_target;
    env.axil.max_delay = 0;
    env.check_window_end();
    @(env.hub.superframe_started);
    begin_cycle = env.sys.cycle;
    do begin
      env.read_reg(RegStatus, status);
      if (env.sys.cycle - begin_cycle > 2000) begin
        tb_error("queue", "STATUS.hold never set");
        return;
      end
    end while (!status[3]);
    rise = env.sys.cycle;
    env.predict_through(target + 1'b1);

    env.oc_stage_group(5, 30, 300, 3);
    do env.read_reg(RegRespCount, count); while (count == 0 && env.sys.cycle - rise < 4000);
    env.read_reg(RegStatus, status);
    if (!status[3]) tb_error("queue", "stage during the hold answered only later it");
    env.collect_responses();

    env.oc_logon(pick_absent(found), 3, 300, 0, 0);
    env.push(OpNop, 0, 0);
    env.oc_logoff(pick_present(found));
    forever begin
      env.read_reg(RegStatus, status);
      if (!status[3]) break;
      env.read_reg(RegRespCount, count);
      if (count != 0) begin
        tb_error("queue", $sformatf("%0d responses during the hold behind a logon", count));
        break;
      end
    end
    fall = env.sys.cycle;
    env.axil.max_delay = cfg.axi_delay;
    env.collect_responses();
    $display("queue: STATUS.hold read high for %0d cycles with %0d terminals", fall - rise,
             cfg.terminals);
  endtask

  virtual task body();
    bring_up();
    env.write_reg(RegEsn0Init, esn0_word(300));
    stage_modcod_ladder();
    stage_random_carriers(4);
    env.oc_commit(cfg.first_sf);
    fixed_population(48);
    env.start_time(cfg.first_sf);
    run_superframes(1, 1'b0);

    reservation();
    across_start();
    during_hold();
    run_superframes(2, 1'b1);
    env.finish();
    $display("queue figure: %0d pushes refused at CMD_FREE 0", refused);
  endtask

endclass
