// =============================================================================
// oc_env.svh : drivers, models and the host-software calls
// =============================================================================

class oc_env;

  oc_tb_cfg            cfg;
  virtual oc_sys_tb_if sys;
  oc_axil_master       axil;
  oc_ingest_driver     ingest;
  oc_hub_driver        hub;
  oc_hub_monitor       monitor;
  oc_plan_sink         plan_sink;
  oc_list_sink         list_sink;
  oc_ref_model         model;
  oc_scoreboard        scoreboard;

  // Commands in flight, oldest first
  response_t           want_responses   [$];
  byte unsigned        next_tag;
  int unsigned         commands;
  int unsigned         messages;

  // Quiet window of the current superframe
  sf_t                 window_sf;
  int unsigned         last_plan_cycles;
  int unsigned         vbdc_checks;

  // current_sf at the start of each predicted plan, by target
  sf_t                 plan_start_sf    [sf_t];

  function new(int unsigned terminals, virtual oc_sys_tb_if sys, virtual oc_axil_tb_if axil_vif,
               virtual oc_ingest_tb_if ingest_vif, virtual oc_plan_tb_if plan_vif,
               virtual oc_list_tb_if list_vif, virtual oc_hub_tb_if hub_vif);
    cfg              = new(terminals);
    this.sys         = sys;
    axil             = new(axil_vif);
    ingest           = new(ingest_vif);
    hub              = new(hub_vif);
    monitor          = new(hub_vif, ingest_vif);
    scoreboard       = new();
    plan_sink        = new(plan_vif, scoreboard);
    list_sink        = new(list_vif, scoreboard);
    model            = new(terminals);
    scoreboard.model = model;
    plan_sink.hub    = hub;
  endfunction

  // ---------------------------------------------------------------------------
  // Start and reset
  // ---------------------------------------------------------------------------
  function void apply_knobs();
    axil.max_delay                = cfg.axi_delay;
    ingest.gap_percent            = cfg.ingest_gap;
    plan_sink.ready.ready_percent = cfg.plan_ready;
    plan_sink.ready.stall_ppm     = cfg.stall_ppm;
    plan_sink.ready.stall_max     = cfg.stall_max;
    list_sink.ready.ready_percent = cfg.list_ready;
    list_sink.ready.stall_ppm     = cfg.stall_ppm;
    list_sink.ready.stall_max     = cfg.stall_max;
  endfunction

  task start();
    apply_knobs();
    axil.idle();
    ingest.idle();
    hub.idle();
    plan_sink.idle();
    list_sink.idle();
    fork
      hub.run();
      monitor.run();
      plan_sink.run();
      list_sink.run();
    join_none
    reset(20);
  endtask

  task reset(int unsigned cycles);
    sys.rst_n <= 1'b0;
    repeat (cycles) @(posedge sys.clk);
    sys.rst_n <= 1'b1;
    forget();
    @(posedge sys.clk);
  endtask

  // Everything the block loses at reset
  function void forget();
    hub.stop();
    monitor.starts.delete();
    plan_start_sf.delete();
    model.reset();
    scoreboard.flush();
    want_responses.delete();
  endfunction

  task wait_init_done(int unsigned limit = 100_000);
    logic            [31:0] status;
    longint unsigned        begin_cycle = sys.cycle;
    do begin
      read_reg(RegStatus, status);
      if (sys.cycle - begin_cycle > limit) begin
        tb_error("env", "STATUS.init_done never set");
        return;
      end
    end while (!status[0]);
    tb_note(1, "env", $sformatf("init_done after %0d cycles", sys.cycle - begin_cycle));
  endtask

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  task write_reg(logic [AxiAddrW-1:0] addr, logic [31:0] data);
    logic [1:0] resp;
    logic [1:0] want;
    bit         aborted;

    // A queued LOGON reads ESN0_INIT only when it executes
    if (addr == RegEsn0Init) collect_responses();
    axil.write(addr, data, resp, aborted);
    if (aborted) return;
    want = model.write_register(addr, data);
    if (addr != RegCmdArg0 && addr != RegCmdArg1 && addr != RegCmdPush)
      tb_note(2, "axil", $sformatf("write %03h <= %08h", addr, data));
    if (resp !== want)
      tb_error("axil", $sformatf("write %03h <= %08h: bresp %0d, want %0d", addr, data, resp, want
               ));
  endtask

  task read_reg(logic [AxiAddrW-1:0] addr, output logic [31:0] data);
    logic [ 1:0] resp;
    logic [ 1:0] want;
    logic [31:0] want_data;
    bit          known;
    bit          aborted;
    axil.read(addr, data, resp, aborted);
    if (aborted) return;
    want = model.read_register(addr, want_data, known);
    if (resp !== want)
      tb_error("axil", $sformatf("read %03h: rresp %0d, want %0d", addr, resp, want));
    else if ((known || resp != 2'b00) && data !== want_data)
      tb_error("axil", $sformatf("read %03h: %08h, want %08h", addr, data, want_data));
  endtask

  task read_counter(counter_e index, output logic [31:0] value);
    read_reg(RegCntBase + 4 * index, value);
  endtask

  // ---------------------------------------------------------------------------
  // Command queue
  // ---------------------------------------------------------------------------
  task push(logic [3:0] opcode, logic [31:0] arg0, logic [31:0] arg1);
    response_t want;
    if (want_responses.size() >= CmdDepth) collect_responses();
    if (model.reg_arg0 !== arg0) write_reg(RegCmdArg0, arg0);
    if (model.reg_arg1 !== arg1) write_reg(RegCmdArg1, arg1);
    want.tag    = next_tag;
    want.opcode = opcode_e'(opcode);
    want.code   = model.execute(opcode, arg0, arg1);
    if ((opcode == OpLogon || opcode == OpLogoff) && want.code != RcRange) monitor.store_pushed++;
    tb_note(
        2, "command", $sformatf(
        "tag %0d op %0d arg0 %08h arg1 %08h: %s", next_tag, opcode, arg0, arg1, rc_name(want.code)
        ));
    write_reg(RegCmdPush, {16'h0, next_tag, 4'h0, opcode});
    want_responses.push_back(want);
    next_tag++;
    commands++;
  endtask

  task collect_responses(int unsigned limit = 200_000);
    longint unsigned        begin_cycle = sys.cycle;
    logic            [31:0] data;
    while (want_responses.size() > 0) begin
      read_reg(RegResp, data);
      if (!sys.rst_n) return;
      if (data[31]) begin
        response_t want = want_responses.pop_front();
        if (data[15:8] != want.tag || data[7:4] != want.opcode || data[3:0] != want.code)
          tb_error("command", $sformatf(
                   "response tag %0d op %0d %s, want tag %0d op %0d %s",
                   data[15:8],
                   data[7:4],
                   rc_name(
                       result_e'(data[3:0])
                   ),
                   want.tag,
                   want.opcode,
                   rc_name(
                       want.code
                   )
                   ));
        begin_cycle = sys.cycle;
      end else begin
        repeat (4) @(posedge sys.clk);
        if (sys.cycle - begin_cycle > limit) begin
          tb_error("command", $sformatf("no response for %0d commands", want_responses.size()));
          want_responses.delete();
          return;
        end
      end
    end
  endtask

  task command(logic [3:0] opcode, logic [31:0] arg0, logic [31:0] arg1);
    push(opcode, arg0, arg1);
    collect_responses();
  endtask

  // Push written straight to CMD_PUSH, leaving the model and the expected
  // responses to the caller
  task raw_push(logic [3:0] opcode, byte unsigned tag, output logic [1:0] resp);
    bit aborted;
    axil.write(RegCmdPush, {16'h0, tag, 4'h0, opcode}, resp, aborted);
  endtask

  // Pops one response, waiting for it
  task pop_response(output logic [31:0] data, input int unsigned limit = 200_000);
    longint unsigned begin_cycle = sys.cycle;
    do begin
      read_reg(RegResp, data);
      if (sys.cycle - begin_cycle > limit) begin
        tb_error("command", "no response");
        return;
      end
    end while (!data[31]);
  endtask

  task check_free();
    logic [31:0] data;
    read_reg(RegCmdFree, data);
    if (data != CmdDepth - want_responses.size())
      tb_error("command", $sformatf(
               "CMD_FREE %0d with %0d commands outstanding", data, want_responses.size()));
  endtask

  // ---------------------------------------------------------------------------
  // Host calls
  // ---------------------------------------------------------------------------
  task oc_stage_carrier(int unsigned index, int unsigned carrier_class, bit enable);
    push(OpStageCarrier, (32'(enable) << 16) | (32'(carrier_class & 7) << 8) | 32'(index & 63), 0);
  endtask

  task oc_stage_modcod(int unsigned index, int esn0_req_q4, int unsigned payload_bytes);
    logic [31:0] arg0 = '0;
    arg0[3:0]   = 4'(index);
    arg0[27:16] = 12'(esn0_req_q4);
    push(OpStageModcod, arg0, 32'(payload_bytes & 12'hFFF));
  endtask

  task oc_stage_group(int unsigned index, int unsigned guarantee, int unsigned cap,
                      int unsigned weight);
    push(OpStageGroup, (32'(weight & 255) << 8) | 32'(index & 31),
         (32'(cap & 13'h1FFF) << 16) | 32'(guarantee & 13'h1FFF));
  endtask

  task oc_commit(sf_t sf);
    push(OpCommit, 32'(sf), 0);
  endtask

  task oc_logon(int unsigned tid, int unsigned group, int unsigned cra_kbps,
                int unsigned rbdc_max_kbps, int unsigned class_min);
    push(OpLogon, (32'(class_min & 7) << 24) | (32'(group & 31) << 16) | 32'(tid & 13'h1FFF),
         (32'(rbdc_max_kbps & 16'hFFFF) << 16) | 32'(cra_kbps & 16'hFFFF));
  endtask

  task oc_logoff(int unsigned tid);
    push(OpLogoff, 32'(tid & 13'h1FFF), 0);
  endtask

  task oc_lead(int unsigned lead);
    write_reg(RegLead, 32'(lead));
  endtask

  // ---------------------------------------------------------------------------
  // Ingest
  // ---------------------------------------------------------------------------
  task send_message(logic [IngestW-1:0] data);
    bit aborted;
    ingest.send(data, aborted);
    if (!aborted) begin
      bit applied = model.ingest(data, monitor.cycle_sf);
      tb_note(2, "ingest", $sformatf("%016h %s", data, applied ? "applied" : "dropped"));
      messages++;
    end
  endtask

  task send_esn0(int unsigned tid, int value_q4, int unsigned measured_class);
    logic [31:0] value = '0;
    value[11:0]  = 12'(value_q4);
    value[18:16] = 3'(measured_class);
    send_message(oc_ingest_driver::message(MsgEsn0, tid, value));
  endtask

  // ---------------------------------------------------------------------------
  // Time and quiet windows
  // ---------------------------------------------------------------------------
  task start_time(sf_t first_sf);
    hub.start(first_sf, cfg.tick_cycles);
    model.time_valid  = 1'b1;
    model.next_target = first_sf + sf_t'(model.lead);
    window_sf         = first_sf - 1;
  endtask

  // Model plans for every target the block has started
  task predict_through(sf_t next_target);
    int unsigned count = 0;
    while (model.next_target != next_target) begin
      if (!sf_after_or_at(next_target, model.next_target) || count > 64) begin
        tb_error("env", $sformatf(
                 "NEXT_TARGET %06h, model expects %06h or later", next_target, model.next_target));
        model.next_target = next_target;
        return;
      end
      wait_decision();
      scoreboard.add_expected(model.plan(model.next_target, start_of(model.next_target)));
      count++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Emission or drop of the last computed plan
  // ---------------------------------------------------------------------------
  // A plan starts only into a buffer that both streams have finished, so by
  // the time the next plan has started, the last one has been decided. Its
  // header offered on the plan stream means emission, and a rise of
  // PLANS_DROPPED means a drop.
  task try_decision(output bit done);
    sf_t         sf = model.passes.awaiting_sf;
    logic [31:0] value;

    done = !model.passes.awaiting;
    if (done) return;
    if (plan_sink.offered.exists(sf)) begin
      plan_sink.offered.delete(sf);
      model.passes.plan_emitted(sf);
      done = 1'b1;
      return;
    end
    read_counter(CntPlansDropped, value);
    if (!sys.rst_n || value == 32'(model.counter[CntPlansDropped])) return;
    tb_note(1, "env", $sformatf("sf %06h dropped at emission", sf));
    scoreboard.expect_dropped(sf);
    done = 1'b1;
  endtask

  task wait_decision(int unsigned limit = 2000);
    longint unsigned begin_cycle = sys.cycle;
    bit              done;
    forever begin
      try_decision(done);
      if (done || !sys.rst_n) return;
      if (sys.cycle - begin_cycle > limit) begin
        tb_error("env", $sformatf(
                 "sf %06h neither offered nor dropped %0d cycles after the next plan started",
                 model.passes.awaiting_sf,
                 limit
                 ));
        model.passes.plan_emitted(model.passes.awaiting_sf);
        return;
      end
      repeat (8) @(posedge sys.clk);
    end
  endtask

  // current_sf at the start of the plan for target, from the oldest start
  // seen at the ingest port. A started plan must lie within the lead and
  // not before the late limit.
  function sf_t start_of(sf_t target);
    plan_start_t start;
    if (monitor.starts.size() == 0) begin
      tb_error("env", $sformatf("plan %06h predicted, but no plan start was seen", target));
      return target - sf_t'(model.lead);
    end
    start = monitor.starts.pop_front();
    if (!sf_after_or_at(start.sf + sf_t'(model.lead), target) ||
        !sf_after_or_at(target, start.sf + sf_t'(model.late_limit())))
      tb_error("env", $sformatf(
               "plan %06h started in superframe %06h unit %0d, outside LEAD %0d and late limit %0d",
               target,
               start.sf,
               start.unit,
               model.lead,
               model.late_limit()
               ));
    tb_note(1, "env", $sformatf(
            "plan %06h started in superframe %06h unit %0d", target, start.sf, start.unit));
    plan_start_sf[target] = start.sf;
    return start.sf;
  endfunction

  // Waits until the plan of this superframe is done and no start can come
  // before the next boundary. Changes made from then on until window_open()
  // turns false belong to the next plan.
  task wait_window(output bit ok, input int unsigned max_superframes = 4);
    longint unsigned        begin_cycle = sys.cycle;
    logic            [31:0] next;
    logic            [31:0] status;
    sf_t                    seen_sf;
    ok = 1'b0;
    forever begin
      if (hub.unit + 10 >= cfg.window_last_unit) @(hub.superframe_started);
      seen_sf = hub.current_sf;
      read_reg(RegNextTarget, next);
      read_reg(RegStatus, status);
      if (!sys.rst_n) return;
      if (hub.current_sf == seen_sf && hub.unit + 10 < cfg.window_last_unit &&
          next[SfW-1:0] == seen_sf + sf_t'(model.lead) + 1 && !status[2] && !status[3]) begin
        predict_through(next[SfW-1:0]);
        window_sf = seen_sf;
        ok        = 1'b1;
        check_plan_registers(status);
        if (scoreboard.expected.num() == 0) check_vbdc_conservation();
        return;
      end
      repeat (8) @(posedge sys.clk);
      if (sys.cycle - begin_cycle > longint'(max_superframes) * NumUnits * cfg.tick_cycles) begin
        tb_error("env", $sformatf(
                 "no quiet window: NEXT_TARGET %06h STATUS %02h current %06h unit %0d",
                 next[SfW-1:0],
                 status[7:0],
                 hub.current_sf,
                 hub.unit
                 ));
        return;
      end
    end
  endtask

  // Registers that must agree with the model between plans
  task check_plan_registers(logic [31:0] status);
    logic [31:0] data;
    if (status[4] != model.commit_pending)
      tb_error("env", $sformatf(
               "STATUS.commit_pending %0d, model %0d", status[4], model.commit_pending));
    if (status[1:0] != 2'b11) tb_error("env", $sformatf("STATUS %02h while planning", status[7:0]));
    read_reg(RegEpoch, data);
    read_reg(RegCommitSf, data);
    if (data[31] != model.commit_pending || (data[31] && data[SfW-1:0] != model.commit_sf))
      tb_error(
          "env", $sformatf(
          "COMMIT_SF %08h, model pending %0d for %06h", data, model.commit_pending, model.commit_sf
          ));
    read_reg(RegCurrentSf, data);
    if (data[SfW-1:0] != hub.current_sf)
      tb_error("env", $sformatf("CURRENT_SF %06h, hub time %06h", data[SfW-1:0], hub.current_sf));
  endtask

  function bit window_open();
    return sys.rst_n && hub.current_sf == window_sf && hub.unit < cfg.window_last_unit;
  endfunction

  function void check_window_end();
    if (hub.current_sf != window_sf)
      tb_error("env", $sformatf(
               "stimulus of superframe %06h ran into the next plan start", window_sf));
  endfunction

  // Predicts the plan that has just started, for stimulus aimed into it
  task wait_plan_computing(output sf_t target);
    logic            [31:0] next;
    logic            [31:0] status;
    longint unsigned        begin_cycle = sys.cycle;
    forever begin
      read_reg(RegStatus, status);
      read_reg(RegNextTarget, next);
      if (next[SfW-1:0] == hub.current_sf + sf_t'(model.lead) + 1) break;
      if (sys.cycle - begin_cycle > 4 * NumUnits * cfg.tick_cycles) begin
        tb_error("env", "no plan start seen");
        break;
      end
    end
    tb_note(1, "env", $sformatf(
            "plan %06h started, %s", next[SfW-1:0] - 1, status[2] ? "computing" : "already done"));
    predict_through(next[SfW-1:0]);
    target = next[SfW-1:0] - 1;
  endtask

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  // Stops hub time, lets the last plans finish and leave, and checks counters.
  task finish(int unsigned allowed_missing = 0);
    logic            [31:0] next;
    logic            [31:0] status;
    logic            [31:0] value;
    longint unsigned        begin_cycle;

    collect_responses();
    ingest.stop();
    hub.stop();

    // Quiet block
    begin_cycle = sys.cycle;
    forever begin
      read_reg(RegNextTarget, next);
      read_reg(RegStatus, status);
      if (!status[2] && !status[3] && (!model.time_valid ||
                                       next[SfW-1:0] == hub.current_sf + sf_t'(model.lead) + 1))
        break;
      repeat (16) @(posedge sys.clk);
      if (sys.cycle - begin_cycle > 4_000_000) begin
        tb_error("env", "block never went quiet");
        break;
      end
    end
    if (model.time_valid) predict_through(next[SfW-1:0]);

    // Emission, or a drop of the last plan
    begin_cycle = sys.cycle;
    while ((scoreboard.expected.num() > allowed_missing || scoreboard.list_plan.num() > 0) &&
           sys.cycle - begin_cycle < 2_000_000) begin
      bit done;
      repeat (64) @(posedge sys.clk);
      try_decision(done);
    end
    repeat (200) @(posedge sys.clk);
    scoreboard.final_check(allowed_missing);
    if (scoreboard.expected.num() == 0) check_vbdc_conservation();

    // Counters the model predicts
    foreach (model.counter[i]) begin
      if (i inside {CntPlansDone, CntIngestDropped, CntVbdcClipped, CntVbdcDiscarded,
                    CntNoUsableClass, CntUnplacedCra, CntUnplacedRbdc, CntUnplacedVbdc,
                    CntUnplacedFca, CntPlansCraOnly, CntPlansSkipped, CntPlansDropped,
                    CntTimeFaults, CntCmdOverflow, CntVbdcGranted, CntVbdcDropped}) begin
        read_counter(counter_e'(i), value);
        if (value != 32'(model.counter[i]))
          tb_error("counter", $sformatf(
                   "%s = %0d, model %0d", counter_name(i), value, model.counter[i]));
      end
    end
    check_free();

    // Figures of the last plan
    read_counter(CntLastPlanCycles, value);
    last_plan_cycles = value;
    read_counter(CntLastPlanRecords, value);
    if (scoreboard.last_emitted != null && value != scoreboard.last_emitted.records)
      tb_error("counter", $sformatf(
               "LAST_PLAN_RECORDS %0d, last plan emitted held %0d",
               value,
               scoreboard.last_emitted.records
               ));
  endtask

  // Bytes in = granted + discarded + clipped + backlog, read between plans
  // with no plan waiting for emission. The bytes of a dropped plan are still
  // in the backlog, so VBDC_DROPPED takes no part. The counters wrap, so the
  // sums are compared modulo 2^32.
  task check_vbdc_conservation();
    logic            [31:0] granted;
    logic            [31:0] discarded;
    logic            [31:0] clipped;
    longint unsigned        backlog = model.passes.backlog_total();
    longint unsigned        twice = model.passes.settle_shortfall + model.passes.pending_shortfall();
    read_counter(CntVbdcGranted, granted);
    read_counter(CntVbdcDiscarded, discarded);
    read_counter(CntVbdcClipped, clipped);
    if (!sys.rst_n) return;

    // A VBDC_LIMIT lowered below a backlog clips bytes that a plan has already
    // granted, and their settlement then finds too little backlog. Those
    // bytes are counted twice, both those settled and those still pending,
    // so the model's shortfall is added to the input.
    if (32'(model.vbdc_in + twice) != 32'(granted + discarded + clipped + backlog))
      tb_error("vbdc", $sformatf(
               "%0d bytes in (%0d counted twice), granted %0d discarded %0d clipped %0d backlog %0d",
               model.vbdc_in,
               twice,
               granted,
               discarded,
               clipped,
               backlog
               ));
    vbdc_checks++;
  endtask

  // Waits until the plan of superframe sf has been emitted
  task wait_emitted(sf_t sf, output oc_plan_txn plan, input int unsigned limit = 200_000);
    longint unsigned begin_cycle = sys.cycle;
    plan = null;
    while (!scoreboard.emitted_log.exists(
        sf
    )) begin
      repeat (32) @(posedge sys.clk);
      if (sys.cycle - begin_cycle > limit) begin
        tb_error("env", $sformatf("plan sf %06h never emitted", sf));
        return;
      end
    end
    plan = scoreboard.emitted_log[sf];
  endtask

  static function string counter_name(int unsigned index);
    counter_e name = counter_e'(index);
    return name.name();
  endfunction

  function void report(string extra = "");
    $display(
        "summary: plans %0d matched %0d failed, %0d records, %0d lists, %0d commands, %0d messages, model %0d plans %0d bursts %0d unplaced %0d seeded rejects, %0d edge checks %s",
        scoreboard.plans_matched, scoreboard.plans_failed, scoreboard.records_matched,
        scoreboard.lists_matched, commands, messages, model.plans, model.bursts,
        model.counter[CntUnplacedCra], model.placer.seed_rejects, scoreboard.cross_plan_checks,
        extra);
    $display(
        "backpressure: plan %0d stalls %0d cycles, list %0d stalls %0d cycles; last plan %0d cycles",
        plan_sink.ready.stalls, plan_sink.ready.stalled_cycles, list_sink.ready.stalls,
        list_sink.ready.stalled_cycles, last_plan_cycles);
    $display("VBDC conservation checked %0d times", vbdc_checks);
    $display("plan starts seen at the ingest port %0d, ingest ready low for one cycle %0d times",
             monitor.start_count, monitor.store_stalls);
    $display("control outputs checked known in %0d cycles out of reset", tb_known_checks);
    if (tb_errors == 0) $display("PASS %s", tb_test_name);
    else $display("FAIL %s with %0d errors", tb_test_name, tb_errors);
  endfunction

endclass
