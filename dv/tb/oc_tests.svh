// =============================================================================
// oc_tests.svh : top-level tests
// =============================================================================

// -----------------------------------------------------------------------------
// Smoke: registers, a few carriers and terminals, one commit, two plans
// -----------------------------------------------------------------------------
class oc_test_smoke extends oc_test;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.superframes = 2;
    cfg.stall_ppm   = 0;
  endfunction

  task check_reset_values();
    logic [31:0] data;
    logic [AxiAddrW-1:0] readable[$] = '{
        RegId,
        RegIrqEnable,
        RegCmdArg0,
        RegCmdArg1,
        RegLead,
        RegMinLead,
        RegDeadline,
        RegMcsConfig,
        RegEsn0Init,
        RegRbdcTimeout,
        RegFcaMax,
        RegVbdcLimit,
        RegEpoch
    };
    logic [AxiAddrW-1:0] unmapped[$] = '{12'h028, 12'h02C, 12'h060, 12'h07C, 12'h0C8, 12'hFFC};

    foreach (readable[i]) env.read_reg(readable[i], data);
    for (int unsigned i = 0; i < NumCounters; i++) begin
      env.read_counter(counter_e'(i), data);
      if (data != 0) tb_error("smoke", $sformatf("counter %0d is %0d after reset", i, data));
    end
    env.read_reg(RegStatus, data);
    if (data[4:0] != 5'b00001) tb_error("smoke", $sformatf("STATUS %02h after init", data));
    env.read_reg(RegCommitSf, data);
    if (data[31]) tb_error("smoke", "commit pending after reset");
    env.read_reg(RegRespCount, data);
    if (data != 0) tb_error("smoke", $sformatf("RESP_COUNT %0d after reset", data));
    env.read_reg(RegResp, data);
    if (data != 0) tb_error("smoke", $sformatf("RESP %08h with an empty queue", data));
    env.check_free();

    // Refused accesses
    foreach (unmapped[i]) begin
      env.read_reg(unmapped[i], data);
      env.write_reg(unmapped[i], $urandom);
    end
    env.write_reg(RegId, 0);
    env.write_reg(RegStatus, 32'hFFFF_FFFF);
    env.write_reg(RegEpoch, 3);
    env.write_reg(RegCntBase, 5);
    foreach (readable[i]) env.read_reg(readable[i], data);

    // LEAD and MIN_LEAD limits
    env.oc_lead(0);
    env.oc_lead(65);
    env.oc_lead(127);
    env.write_reg(RegMinLead, 0);
    env.write_reg(RegMinLead, 100);
    env.oc_lead(64);
    env.oc_lead(1);
    env.read_reg(RegLead, data);
    env.read_reg(RegMinLead, data);

    // Field masks
    env.write_reg(RegMcsConfig, 32'hFFFF_FFFF);
    env.write_reg(RegEsn0Init, 32'hFFFF_F812);
    env.write_reg(RegDeadline, 32'hFFFF_FFFF);
    env.write_reg(RegIrqEnable, 32'hFFFF_FFFF);
    env.write_reg(RegCmdArg0, 32'hA5A5_5A5A);
    foreach (readable[i]) env.read_reg(readable[i], data);
    env.write_reg(RegMcsConfig, 32'h0000_2408);
    env.write_reg(RegEsn0Init, 0);
    env.write_reg(RegDeadline, 800_000);
    env.write_reg(RegIrqEnable, 0);
  endtask

  // Sixteen unread responses fill the queue, and the next push is refused
  task check_queue_full();
    logic [31:0] data;
    logic [ 1:0] resp;
    bit          aborted;

    env.collect_responses();
    for (int unsigned i = 0; i < CmdDepth; i++) env.push(OpNop, 0, 0);
    env.check_free();
    env.axil.write(RegCmdPush, {16'h0, 8'hEE, 4'h0, 4'(OpNop)}, resp, aborted);
    if (resp != 2'b10) tb_error("smoke", $sformatf("push into a full queue: bresp %0d", resp));
    env.model.counter[CntCmdOverflow]++;

    repeat (50) @(posedge env.sys.clk);
    env.read_reg(RegRespCount, data);
    if (data != CmdDepth) tb_error("smoke", $sformatf("RESP_COUNT %0d with a full queue", data));
    env.read_reg(RegIrqStatus, data);
    if (!data[IrqCmdOverflow] || !data[IrqResponse])
      tb_error("smoke", $sformatf("IRQ_STATUS %02h with a full queue", data));
    env.write_reg(RegIrqStatus, (1 << IrqCmdOverflow) | (1 << IrqResponse));
    env.read_reg(RegIrqStatus, data);
    if (data[IrqCmdOverflow] || !data[IrqResponse])
      tb_error("smoke", $sformatf("IRQ_STATUS %02h after clearing the overflow", data));

    env.collect_responses();
    env.check_free();
    env.read_reg(RegIrqStatus, data);
    if (data[IrqResponse]) tb_error("smoke", "RESPONSE still set with no response waiting");
  endtask

  virtual task body();
    logic [31:0] data;
    bit          ok;
    sf_t         first_plan;

    env.wait_init_done();
    check_reset_values();
    bring_up();

    // Tables: three carriers in classes 0, 2 and 5
    stage_modcod_ladder();
    env.oc_stage_carrier(0, 0, 1'b1);
    env.oc_stage_carrier(1, 2, 1'b1);
    env.oc_stage_carrier(2, 5, 1'b1);
    env.oc_stage_carrier(3, 7, 1'b1);
    env.oc_stage_group(1, 100, 5000, 1);
    env.oc_stage_group(1, 100, 400, 1);
    first_plan = cfg.first_sf + sf_t'(cfg.lead);
    env.oc_commit(first_plan);
    env.oc_stage_carrier(4, 1, 1'b1);
    env.oc_commit(first_plan + 1);
    env.push(OpNop, 0, 0);
    env.push(4'd9, 1, 2);
    env.collect_responses();
    env.read_reg(RegCommitSf, data);
    if (data != {1'b1, 7'h0, first_plan})
      tb_error("smoke", $sformatf("COMMIT_SF %08h, want pending for %06h", data, first_plan));

    check_queue_full();

    // Terminals
    env.oc_logon(3, 1, 64, 0, 0);
    env.oc_logon(7, 1, 300, 512, 0);
    env.oc_logon(11, 2, 200, 0, 2);
    env.oc_logon(12, 2, 100, 0, 5);
    env.oc_logon(40, 0, 900, 0, 0);
    env.oc_logon(41, 0, 0, 0, 0);
    env.oc_logon(7, 1, 64, 0, 0);
    env.oc_logon(cfg.terminals, 1, 64, 0, 0);
    env.oc_logoff(8);
    env.oc_logon(9, 1, 64, 0, 6);
    env.collect_responses();
    env.check_free();

    env.send_esn0(3, 60, 0);
    env.send_esn0(7, 250, 1);
    env.send_esn0(11, 400, 3);
    env.send_esn0(40, -30, 0);
    env.send_esn0(40, -30, 0);
    env.send_esn0(9, 100, 0);
    env.send_esn0(41, 100, 6);
    env.send_message(oc_ingest_driver::message(MsgRbdc, 7, 300));
    env.send_message(oc_ingest_driver::message(MsgVbdc, 11, 5000));
    env.ingest.stop();

    // Two plans with one superframe of changes between them
    env.start_time(cfg.first_sf);
    env.wait_window(ok);
    if (ok) begin
      env.oc_logoff(40);
      env.oc_logon(20, 3, 128, 0, 1);
      env.collect_responses();
      env.send_esn0(20, 150, 0);
      env.ingest.stop();
      env.check_window_end();
    end
    run_superframes(cfg.superframes, 1'b0);

    // Interrupt from a finished plan
    env.read_reg(RegIrqStatus, data);
    if (!data[IrqPlanDone]) tb_error("smoke", $sformatf("IRQ_STATUS %02h without PLAN_DONE", data));
    if (tb_irq) tb_error("smoke", "irq high with IRQ_ENABLE 0");
    env.write_reg(RegIrqEnable, 1 << IrqPlanDone);
    repeat (4) @(posedge env.sys.clk);
    if (!tb_irq) tb_error("smoke", "irq low with PLAN_DONE enabled");
    env.finish();
    env.write_reg(RegIrqStatus, 1 << IrqPlanDone);
    repeat (4) @(posedge env.sys.clk);
    if (tb_irq) tb_error("smoke", "irq still high after PLAN_DONE was cleared");
  endtask

endclass

// -----------------------------------------------------------------------------
// Random CRA load with logons, logoffs, table changes and ingest
// -----------------------------------------------------------------------------
class oc_test_cra_random extends oc_test;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.superframes = 12;
  endfunction

  virtual task body();
    int unsigned population;
    bit          found;

    bring_up();
    env.write_reg(RegMcsConfig, urand_range(0, 16) | (urand_range(0, 5) << 8) | (urand_range(0, 3
                  ) << 12));
    stage_modcod_ladder();
    stage_random_carriers(urand_range(3, 12));
    env.oc_commit(cfg.first_sf);
    env.collect_responses();

    population = urand_range(cfg.terminals / 4, cfg.terminals / 2);
    for (int unsigned i = 0; i < population; i++) random_logon(pick_absent(found));
    env.collect_responses();
    for (int unsigned tid = 0; tid < cfg.terminals; tid++)
      if (env.model.term[tid].present && chance(80)) random_report(tid);
    env.ingest.stop();

    env.start_time(cfg.first_sf);
    run_superframes(cfg.superframes, 1'b1);
    env.finish();
  endtask

endclass

// -----------------------------------------------------------------------------
// Commits: exact take-over, late targets and pushes around a plan start
// -----------------------------------------------------------------------------
class oc_test_commit extends oc_test;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.superframes = 3;
  endfunction

  virtual task body();
    bit          ok;
    bit          found;
    sf_t         target;
    sf_t         computing;
    logic [31:0] data;

    bring_up();
    stage_modcod_ladder();
    env.oc_stage_carrier(0, 0, 1'b1);
    env.oc_stage_carrier(1, 1, 1'b1);
    env.oc_commit(cfg.first_sf);
    for (int unsigned i = 0; i < 24; i++) random_logon(pick_absent(found));
    env.collect_responses();
    env.start_time(cfg.first_sf);
    run_superframes(1, 1'b0);

    // A commit aimed two plans ahead takes effect in exactly that plan
    env.wait_window(ok);
    target = env.model.next_target + 2;
    env.oc_stage_carrier(2, 3, 1'b1);
    env.oc_stage_carrier(0, 0, 1'b0);
    env.oc_commit(target);
    env.oc_stage_carrier(5, 0, 1'b1);
    env.oc_commit(target + 1);
    env.collect_responses();
    env.read_reg(RegCommitSf, data);
    if (data != {1'b1, 7'h0, target})
      tb_error("commit", $sformatf("COMMIT_SF %08h, want pending for %06h", data, target));
    env.check_window_end();
    run_superframes(4, 1'b0);
    check_epochs(target);

    // A target under computation or behind it is late
    env.wait_window(ok);
    @(env.hub.superframe_started);
    env.wait_plan_computing(computing);
    env.oc_commit(computing);
    env.oc_commit(computing - 1);
    env.oc_commit(computing + 1);
    env.oc_stage_carrier(6, 2, 1'b1);
    env.collect_responses();
    run_superframes(3, 1'b0);

    // Pushes swept across the plan start: an accepted commit for the starting
    // plan must take effect in it, a refused one is COMMIT_LATE.
    for (int offset = -6; offset <= 10; offset++) commit_at_start(offset);
    run_superframes(2, 1'b0);
    env.finish();
  endtask

  // The first plan of the new epoch must be the commit's target
  task check_epochs(sf_t target);
    oc_scoreboard    sb = env.scoreboard;
    longint unsigned begin_cycle = env.sys.cycle;
    while (!sb.emitted_epoch.exists(
        target
    ) && env.sys.cycle - begin_cycle < 200_000)
      repeat (64) @(posedge env.sys.clk);
    if (!sb.emitted_epoch.exists(target) || !sb.emitted_epoch.exists(target - 1))
      tb_error("commit", $sformatf("plans %06h and %06h not both emitted", target - 1, target));
    else if (sb.emitted_epoch[target] != sb.emitted_epoch[target-1] + 1'b1)
      tb_error("commit", $sformatf(
               "epochs %0d then %0d across the commit target %06h",
               sb.emitted_epoch[target-1],
               sb.emitted_epoch[target],
               target
               ));
  endtask

  task commit_at_start(int offset);
    bit                     ok;
    sf_t                    target;
    logic            [31:0] data;
    response_t              want;
    longint unsigned        boundary;
    int unsigned            lead_cycles;

    env.wait_window(ok);
    if (!ok) return;
    target = env.model.next_target;
    env.oc_stage_carrier(7, urand_range(0, 5), chance(50));
    env.collect_responses();
    env.write_reg(RegCmdArg0, 32'(target));
    env.write_reg(RegCmdArg1, 0);

    // The push write is started near the tick that starts the next plan
    boundary = env.sys.cycle + env.hub.cycles_to_boundary();
    lead_cycles = (offset < 0) ? -offset : 0;
    while (env.sys.cycle + lead_cycles + 2 < boundary + ((offset > 0) ? offset : 0))
      @(posedge env.sys.clk);
    env.axil.max_delay = 0;
    begin
      logic [1:0] resp;
      bit         aborted;
      env.axil.write(RegCmdPush, {16'h0, env.next_tag, 4'h0, 4'(OpCommit)}, resp, aborted);
    end
    env.axil.max_delay = cfg.axi_delay;

    // The design's answer tells which side of the start the push fell on;
    // the model follows it and the plans then show whether it was honoured.
    do env.read_reg(RegResp, data); while (!data[31]);
    if (data[15:8] != env.next_tag || data[7:4] != OpCommit)
      tb_error("commit", $sformatf("response %08h to the swept commit", data));
    if (data[3:0] == RcOk) begin
      void'(env.model.execute(OpCommit, 32'(target), 0));
      tb_note(0, "commit", $sformatf(
              "offset %0d: commit for %06h taken before its start", offset, target));
    end else begin
      sf_t computing;
      env.wait_plan_computing(computing);
      if (computing != target)
        tb_error("commit", $sformatf("plan %06h computing, expected %06h", computing, target));
      want.code = env.model.execute(OpCommit, 32'(target), 0);
      if (data[3:0] != want.code)
        tb_error(
            "commit", $sformatf(
            "swept commit answered %s, model %s", rc_name(result_e'(data[3:0])), rc_name(want.code)
            ));
      tb_note(
          0, "commit", $sformatf(
          "offset %0d: commit for %06h refused as %s", offset, target, rc_name(result_e'(data[3:0]))
          ));
    end
    env.next_tag++;
    env.commands++;
  endtask

endclass

// -----------------------------------------------------------------------------
// Reset in mid-traffic and an access on every port in the first cycle after it
// -----------------------------------------------------------------------------
class oc_test_reset extends oc_test;

  bit          stop_traffic;
  int unsigned traffic_running;
  bit          write_done;
  bit          read_done;
  bit          ingest_done;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.superframes = 2;
    cfg.stall_ppm   = 0;
  endfunction

  task setup();
    bit found;
    bring_up();
    stage_modcod_ladder();
    stage_random_carriers(6);
    env.oc_commit(cfg.first_sf);
    for (int unsigned i = 0; i < cfg.terminals / 3; i++) random_logon(pick_absent(found));
    env.collect_responses();
    for (int unsigned tid = 0; tid < cfg.terminals; tid++)
      if (env.model.term[tid].present) random_report(tid);
    env.ingest.stop();
  endtask

  // Register reads and ingest that run until the reset cuts them
  task traffic();
    logic [31:0] data;
    traffic_running = 2;
    fork
      begin
        while (!stop_traffic && env.sys.rst_n) env.read_reg(RegStatus, data);
        traffic_running--;
      end
      begin
        while (!stop_traffic && env.sys.rst_n) begin
          bit found;
          env.send_message(oc_ingest_driver::message(MsgVbdc, pick_present(found), 100));
        end
        traffic_running--;
      end
    join_none
  endtask

  virtual task body();
    virtual oc_axil_tb_if          axil = env.axil.vif;
    virtual oc_ingest_tb_if        ingest = env.ingest.vif;
    longint unsigned               released;
    longint unsigned               accepted;
    longint unsigned               last_not_done;
    logic                   [31:0] data;
    int unsigned                   reset_cycles;

    setup();
    env.start_time(cfg.first_sf);
    run_superframes(cfg.superframes, 1'b1);

    // Wait for a plan on the stream, with traffic on the other ports
    stop_traffic = 1'b0;
    env.plan_sink.ready.ready_percent = 20;
    traffic();
    @(env.hub.superframe_started);
    while (env.plan_sink.current == null) @(posedge env.sys.clk);
    begin
      int unsigned delay = urand_range(0, 300);
      while (delay > 0 && env.plan_sink.current != null) begin
        @(posedge env.sys.clk);
        delay--;
      end
    end
    tb_note(0, "reset", $sformatf(
            "reset with %0d records of sf %06h taken",
            env.plan_sink.current.entries.size(),
            env.plan_sink.current.sf
            ));

    // Reset, with every input transfer offered throughout
    // The cut drivers drop their valids as they leave, so the offered
    // transfers are driven once they have all gone.
    env.sys.rst_n <= 1'b0;
    stop_traffic = 1'b1;
    do @(posedge env.sys.clk); while (traffic_running != 0);
    @(posedge env.sys.clk);
    env.forget();
    axil.awaddr <= RegIrqEnable;
    axil.awvalid <= 1'b1;
    axil.wdata <= 32'h55;
    axil.wvalid <= 1'b1;
    axil.araddr <= RegStatus;
    axil.arvalid <= 1'b1;
    axil.bready <= 1'b1;
    axil.rready <= 1'b1;
    ingest.tdata <= oc_ingest_driver::message(MsgEsn0, 5, 32'h100);
    ingest.tvalid <= 1'b1;
    reset_cycles = urand_range(4, 40);
    for (int unsigned i = 0; i < reset_cycles; i++) begin
      @(posedge env.sys.clk);
      if ((axil.awvalid && axil.awready) || (axil.wvalid && axil.wready) ||
          (axil.arvalid && axil.arready) || (ingest.tvalid && ingest.tready) ||
          axil.bvalid || axil.rvalid)
        tb_error("reset", "transfer during reset");
    end
    env.sys.rst_n <= 1'b1;
    released = env.sys.cycle + 1;
    env.plan_sink.ready.ready_percent = cfg.plan_ready;

    // First cycle after reset: each offered transfer must complete correctly
    write_done = 1'b0;
    read_done = 1'b0;
    ingest_done = 1'b0;
    fork
      begin
        bit aw_done = 1'b0;
        bit w_done = 1'b0;
        while (!(aw_done && w_done)) begin
          @(posedge env.sys.clk);
          if (axil.awvalid && axil.awready) begin
            aw_done = 1'b1;
            axil.awvalid <= 1'b0;
          end
          if (axil.wvalid && axil.wready) begin
            w_done = 1'b1;
            axil.wvalid <= 1'b0;
          end
        end
        while (!axil.bvalid) @(posedge env.sys.clk);
        if (axil.bresp != 2'b00) tb_error("reset", "first write after reset refused");
        void'(env.model.write_register(RegIrqEnable, 32'h55));
        axil.bready <= 1'b0;
        write_done = 1'b1;
      end
      begin
        do @(posedge env.sys.clk); while (!(axil.arvalid && axil.arready));
        axil.arvalid <= 1'b0;
        while (!axil.rvalid) @(posedge env.sys.clk);
        if (axil.rresp != 2'b00 || axil.rdata[4:1] != 4'b0000)
          tb_error("reset", $sformatf(
                   "first STATUS read after reset: resp %0d data %08h", axil.rresp, axil.rdata));
        if (!axil.rdata[0]) last_not_done = released;
        axil.rready <= 1'b0;
        read_done = 1'b1;
      end
      begin
        do @(posedge env.sys.clk); while (!(ingest.tvalid && ingest.tready));
        accepted = env.sys.cycle;
        ingest.tvalid <= 1'b0;
        void'(env.model.ingest(oc_ingest_driver::message(MsgEsn0, 5, 32'h100), 0));
        ingest_done = 1'b1;
      end
    join_none

    // Sweep: the message may be taken only once init_done reads 1
    last_not_done = 0;
    for (int unsigned i = 0; i < 5000 && !(write_done && read_done); i++) @(posedge env.sys.clk);
    if (!(write_done && read_done)) begin
      tb_error("reset", $sformatf(
               "first accesses after reset stuck: write %0d read %0d aw %b/%b w %b/%b b %b/%b ar %b/%b r %b/%b",
               write_done,
               read_done,
               axil.awvalid,
               axil.awready,
               axil.wvalid,
               axil.wready,
               axil.bvalid,
               axil.bready,
               axil.arvalid,
               axil.arready,
               axil.rvalid,
               axil.rready
               ));
      return;
    end
    forever begin
      longint unsigned issued = env.sys.cycle;
      env.read_reg(RegStatus, data);
      if (data[0]) break;
      last_not_done = issued;
    end
    wait (ingest_done);
    tb_note(0, "reset", $sformatf(
            "init_done within %0d cycles, ingest taken %0d cycles after reset",
            env.sys.cycle - released,
            accepted - released
            ));
    if (accepted <= last_not_done)
      tb_error("reset", $sformatf(
               "ingest taken at cycle %0d, STATUS.init_done still 0 at %0d", accepted, last_not_done
               ));
    env.read_reg(RegIrqEnable, data);
    repeat (20) @(posedge env.sys.clk);
    env.read_counter(CntIngestDropped, data);
    if (data != 1)
      tb_error("reset", $sformatf("INGEST_DROPPED %0d after the message offered in reset", data));

    // Back to planning from scratch
    setup();
    env.write_reg(RegIrqEnable, 0);
    env.start_time(cfg.first_sf + 24'h1000);
    run_superframes(cfg.superframes, 1'b1);
    env.finish();
  endtask

endclass

// -----------------------------------------------------------------------------
// Guard across the superframe boundary, on one carrier and across carriers
// -----------------------------------------------------------------------------
class oc_test_edge extends oc_test;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm = 0;
  endfunction

  // Next plan, checking that the seeded unit 0 moved a burst
  task next_plan(string what, bit seeded);
    int unsigned earlier = env.model.placer.seed_rejects;
    bit          ok;
    env.check_window_end();
    @(env.hub.superframe_started);
    env.wait_window(ok);
    if (seeded && env.model.placer.seed_rejects == earlier)
      tb_error("edge", $sformatf("%s: the seeded unit moved no burst", what));
  endtask

  virtual task body();
    bit ok;

    // Es/N0 so low that only class 5 has a usable MODCOD
    bring_up();
    env.write_reg(RegEsn0Init, esn0_word(-250));
    stage_modcod_ladder();
    env.oc_stage_carrier(0, 5, 1'b1);
    env.oc_commit(cfg.first_sf);
    for (int unsigned tid = 0; tid < 10; tid++) env.oc_logon(tid, 0, 40, 0, 0);
    env.collect_responses();

    // Ten single bursts fill the class-5 carrier, so tid 9 ends at unit 319
    env.start_time(cfg.first_sf);
    env.wait_window(ok);
    for (int unsigned tid = 0; tid < 9; tid++) env.oc_logoff(tid);
    env.collect_responses();

    // Alone, tid 9 would take slot 0 again but its guard covers unit 0
    next_plan("same carrier", 1'b1);
    for (int unsigned tid = 0; tid < 9; tid++) env.oc_logon(tid, 0, 40, 0, 0);
    env.collect_responses();
    next_plan("refill", 1'b0);

    // Class 5 goes away: tid 9 falls back to a class-0 carrier at unit 1
    for (int unsigned tid = 0; tid < 9; tid++) env.oc_logoff(tid);
    env.oc_stage_carrier(0, 5, 1'b0);
    env.oc_stage_carrier(1, 0, 1'b1);
    env.oc_commit(env.model.next_target);
    env.collect_responses();
    next_plan("other carrier", 1'b1);
    env.finish();
  endtask

endclass

// -----------------------------------------------------------------------------
// One corrupted hub sync: TIME_FAULT, and planning goes on unchanged
// -----------------------------------------------------------------------------
class oc_test_time_fault extends oc_test;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.superframes = 3;
  endfunction

  virtual task body();
    logic [31:0] data;
    bit          found;

    bring_up();
    stage_modcod_ladder();
    stage_random_carriers(4);
    env.oc_commit(cfg.first_sf);
    for (int unsigned i = 0; i < 40; i++) random_logon(pick_absent(found));
    env.collect_responses();
    env.start_time(cfg.first_sf);
    run_superframes(2, 1'b1);

    env.hub.corrupt_next_sync = 1'b1;
    @(env.hub.superframe_started);
    env.model.counter[CntTimeFaults]++;
    repeat (20) @(posedge env.sys.clk);
    env.read_reg(RegIrqStatus, data);
    if (!data[IrqTimeFault])
      tb_error("time", $sformatf("IRQ_STATUS %02h without TIME_FAULT", data));
    env.write_reg(RegIrqStatus, 1 << IrqTimeFault);
    env.read_reg(RegIrqStatus, data);
    if (data[IrqTimeFault]) tb_error("time", "TIME_FAULT not cleared by writing 1");
    run_superframes(cfg.superframes, 1'b1);
    env.finish();
  endtask

endclass

// -----------------------------------------------------------------------------
// Es/N0 on threshold plus margin, smoothing and hysteresis
// -----------------------------------------------------------------------------
class oc_test_esn0 extends oc_test;

  function new(oc_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    cfg.stall_ppm = 0;
  endfunction

  task logon_at(int unsigned tid, int held_q4);
    env.write_reg(RegEsn0Init, esn0_word(held_q4));
    env.oc_logon(tid, 0, 40, 0, 0);
    env.collect_responses();
  endtask

  task next_window();
    bit ok;
    env.ingest.stop();
    env.check_window_end();
    @(env.hub.superframe_started);
    env.wait_window(ok);
  endtask

  virtual task body();
    bit ok;

    // MODCOD 5 needs 80 + margin 8 = 88, in class 0 and referred from class 2
    bring_up();
    env.write_reg(RegMcsConfig, 8 | (3 << 8) | (2 << 12));
    stage_modcod_ladder();
    env.oc_stage_carrier(0, 0, 1'b1);
    env.oc_commit(cfg.first_sf);
    for (int unsigned tid = 1; tid <= 4; tid++) logon_at(tid, 2047);
    logon_at(5, 300);
    logon_at(6, -100);
    logon_at(7, -100);
    logon_at(8, 0);

    env.send_esn0(1, 88, 0);
    env.send_esn0(2, 87, 0);
    env.send_esn0(3, 88 + 96, 2);
    env.send_esn0(4, 89, 0);
    env.send_esn0(4, 88, 0);
    env.send_esn0(5, 88, 0);
    env.send_esn0(6, 150, 0);
    env.send_esn0(6, 300, 0);
    env.send_esn0(7, 200, 0);
    env.send_esn0(8, 2047, 5);
    env.ingest.stop();
    env.start_time(cfg.first_sf);
    env.wait_window(ok);

    // Third report of the run: H rises to the lowest smoothed value seen
    env.send_esn0(6, 160, 0);
    env.send_esn0(7, 200, 0);
    env.send_esn0(8, -2048, 0);
    next_window();

    // Steady reports from above and from below settle exactly on 88
    env.send_esn0(7, -20, 0);
    for (int i = 0; i < 24; i++) begin
      env.send_esn0(1, 88, 0);
      env.send_esn0(7, 88, 0);
      env.send_esn0(6, 88, 0);
    end
    next_window();
    for (int i = 0; i < 4; i++) env.send_esn0(7, 88, 0);
    next_window();
    for (int unsigned tid = 1; tid <= 8; tid++) tb_note(1, "esn0", env.model.describe(tid));
    env.finish();
  endtask

endclass

// -----------------------------------------------------------------------------
// Full size: 8,192 terminals, 4,090 slots, every class demanded
// -----------------------------------------------------------------------------
class oc_test_full extends oc_test;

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

  // The specification gives about 18,000 cycles of hold at full size, which
  // the demodulators must buffer, so more than a tenth over it fails.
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
        "full-size hold: STATUS.hold read high for %0d cycles with %0d terminals (about 18000 specified)",
        hold, cfg.terminals);
    if (cfg.terminals == NumTerminals && hold > 19_800)
      tb_error("full", $sformatf("hold of %0d cycles, over 18000 by more than 10%%", hold));
  endtask

  virtual task body();
    // Carriers per class: 4 x 320 + 7 x 160 + 10 x 80 + 12 x 40 + 12 x 20 + 17 x 10 slots
    int unsigned        per_class   [NumClasses] = '{4, 7, 10, 12, 12, 17};
    int unsigned        carrier = 0;
    logic        [31:0] cycles;
    logic        [31:0] records;
    bit                 ok;

    bring_up();
    env.write_reg(RegEsn0Init, esn0_word(2047));
    stage_modcod_ladder();
    foreach (per_class[k])
      for (int unsigned i = 0; i < per_class[k]; i++) env.oc_stage_carrier(carrier++, k, 1'b1);
    env.oc_commit(cfg.first_sf);
    env.collect_responses();
    tb_note(0, "full", $sformatf("%0d carriers, %0d slots", carrier, env.model.shadow.slots()));

    // Every tid present; class_min and Es/N0 spread the preferred classes
    for (int unsigned tid = 0; tid < cfg.terminals; tid++)
      env.oc_logon(tid, tid % NumGroups, urand_range(40, 400), urand_range(0, 2048),
                   (tid % 3 == 0) ? urand_range(0, 5) : 0);
    env.collect_responses();
    for (int unsigned tid = 0; tid < cfg.terminals; tid++) random_report(tid);
    env.ingest.stop();

    env.start_time(cfg.first_sf);
    measure_hold();
    for (int unsigned plans = 0; plans < cfg.superframes; plans++) begin
      int unsigned seen = env.plan_sink.plans;
      while (env.plan_sink.plans == seen) repeat (256) @(posedge env.sys.clk);
      env.read_counter(CntLastPlanCycles, cycles);
      env.read_counter(CntLastPlanRecords, records);
      $display("full-size plan %0d: %0d cycles from start to end (target 800000), %0d records",
               plans, cycles, records);
      if (cycles > 800_000)
        tb_error("full", $sformatf("plan took %0d cycles, over the 800000-cycle target", cycles));
    end
    env.finish();
  endtask

endclass
