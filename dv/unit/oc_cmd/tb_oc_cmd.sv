// =============================================================================
// tb_oc_cmd.sv : command queue and tables unit testbench
// =============================================================================

// The check helpers take int and longint arguments, and register fields are
// widened or cut to them on purpose.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module tb_oc_cmd;
  import oc_pkg::*;

  localparam int unsigned Terminals = 256;
  localparam int unsigned RandomOps = 600;
  localparam int unsigned InitCycles = 40;
  localparam int unsigned WatchdogCycles = 1_000_000;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;
  localparam int unsigned UnplacedMax = (1 << BurstCountW) - 1;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------
  logic                clk;
  logic                rst_n;

  logic [AxiAddrW-1:0] awaddr;
  logic                awvalid;
  logic                awready;
  logic [AxiDataW-1:0] wdata;
  logic                wvalid;
  logic                wready;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;
  logic [AxiAddrW-1:0] araddr;
  logic                arvalid;
  logic                arready;
  logic [AxiDataW-1:0] rdata;
  logic [         1:0] rresp;
  logic                rvalid;
  logic                rready;
  logic                irq;

  oc_tables_if tables ();
  oc_commit_if commit ();
  oc_termcmd_if termcmd ();
  oc_plan_ctrl_if plan ();
  oc_event_if events ();

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  oc_cmd #(
      .Terminals(Terminals)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (awaddr),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (4'hF),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_araddr (araddr),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .tables        (tables.cmd),
      .commit        (commit.cmd),
      .termcmd       (termcmd.cmd),
      .plan          (plan.cmd),
      .events        (events.cmd),
      .irq           (irq)
  );

  // ---------------------------------------------------------------------------
  // Divider on its own, for the full payload sweep
  // ---------------------------------------------------------------------------
  logic     sweep_in_valid;
  logic     sweep_in_ready;
  payload_t sweep_payload;
  logic     sweep_out_valid;
  logic     sweep_out_ready;
  recip_t   sweep_recip;
  logic     sweep_busy;

  oc_recip_div u_sweep_div (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (sweep_in_valid),
      .in_ready  (sweep_in_ready),
      .in_payload(sweep_payload),
      .out_valid (sweep_out_valid),
      .out_ready (sweep_out_ready),
      .out_recip (sweep_recip),
      .busy      (sweep_busy)
  );

  // ---------------------------------------------------------------------------
  // Error count
  // ---------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;

  task automatic expect_eq(input string what, input longint got, input longint want);
    checks++;
    if (got !== want) begin
      errors++;
      $error("%s: got 0x%0h, expected 0x%0h", what, got, want);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Register port driver
  // ---------------------------------------------------------------------------
  // Signals change at the falling edge, and a handshake is decided by the
  // values seen just after it, which hold until the rising edge.
  task automatic settle();
    #1;
  endtask

  task automatic axi_write(input logic [AxiAddrW-1:0] addr, input logic [AxiDataW-1:0] data,
                           output logic [1:0] resp);
    fork
      begin
        repeat ($urandom_range(0, 2)) @(negedge clk);
        awvalid = 1'b1;
        awaddr  = addr;
        settle();
        while (!awready) begin
          @(negedge clk);
          settle();
        end
        @(negedge clk);
        awvalid = 1'b0;
        awaddr  = 'x;
      end
      begin
        repeat ($urandom_range(0, 2)) @(negedge clk);
        wvalid = 1'b1;
        wdata  = data;
        settle();
        while (!wready) begin
          @(negedge clk);
          settle();
        end
        @(negedge clk);
        wvalid = 1'b0;
        wdata  = 'x;
      end
    join
    repeat ($urandom_range(0, 2)) @(negedge clk);
    bready = 1'b1;
    settle();
    while (!bvalid) begin
      @(negedge clk);
      settle();
    end
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axi_read(input logic [AxiAddrW-1:0] addr, output logic [AxiDataW-1:0] data,
                          output logic [1:0] resp);
    repeat ($urandom_range(0, 1)) @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    settle();
    while (!arready) begin
      @(negedge clk);
      settle();
    end
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 'x;
    repeat ($urandom_range(0, 2)) @(negedge clk);
    rready = 1'b1;
    settle();
    while (!rvalid) begin
      @(negedge clk);
      settle();
    end
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic write_ok(input logic [AxiAddrW-1:0] addr, input logic [AxiDataW-1:0] data);
    logic [1:0] resp;
    axi_write(addr, data, resp);
    expect_eq($sformatf("BRESP of write 0x%03h", addr), resp, Okay);
  endtask

  task automatic write_err(input logic [AxiAddrW-1:0] addr, input logic [AxiDataW-1:0] data);
    logic [1:0] resp;
    axi_write(addr, data, resp);
    expect_eq($sformatf("BRESP of write 0x%03h", addr), resp, Slverr);
  endtask

  task automatic read_expect(input logic [AxiAddrW-1:0] addr, input logic [AxiDataW-1:0] want);
    logic [AxiDataW-1:0] data;
    logic [1:0] resp;
    axi_read(addr, data, resp);
    expect_eq($sformatf("RRESP of read 0x%03h", addr), resp, Okay);
    expect_eq($sformatf("read 0x%03h", addr), data, want);
  endtask

  task automatic read_value(input logic [AxiAddrW-1:0] addr, output logic [AxiDataW-1:0] data);
    logic [1:0] resp;
    axi_read(addr, data, resp);
    expect_eq($sformatf("RRESP of read 0x%03h", addr), resp, Okay);
  endtask

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] carrier_arg(int idx, int rate_class, bit enable);
    return {15'd0, enable, 5'd0, 3'(rate_class), 2'd0, 6'(idx)};
  endfunction

  function automatic logic [31:0] modcod_arg0(int idx, int esn0_req);
    return {4'd0, 12'(esn0_req), 12'd0, 4'(idx)};
  endfunction

  function automatic logic [31:0] group_arg0(int idx, int weight);
    return {16'd0, 8'(weight), 3'd0, 5'(idx)};
  endfunction

  function automatic logic [31:0] group_arg1(int guarantee, int cap);
    return {3'd0, 13'(cap), 3'd0, 13'(guarantee)};
  endfunction

  function automatic logic [31:0] logon_arg0(int tid, int group, int class_min);
    return {5'd0, 3'(class_min), 3'd0, 5'(group), 3'd0, 13'(tid)};
  endfunction

  task automatic push(input int opcode, input int tag, input logic [31:0] arg0,
                      input logic [31:0] arg1, output logic [1:0] resp);
    write_ok(RegCmdArg0, arg0);
    write_ok(RegCmdArg1, arg1);
    axi_write(RegCmdPush, {16'd0, 8'(tag), 4'd0, 4'(opcode)}, resp);
  endtask

  task automatic push_ok(input int opcode, input int tag, input logic [31:0] arg0,
                         input logic [31:0] arg1);
    logic [1:0] resp;
    push(opcode, tag, arg0, arg1, resp);
    expect_eq($sformatf("BRESP of push tag %0d", tag), resp, Okay);
  endtask

  // Poll RESP until a response arrives, then check it
  task automatic expect_resp(input int opcode, input int tag, input int code);
    logic [31:0] data;
    int polls = 0;
    do begin
      read_value(RegResp, data);
      polls++;
    end while (!data[31] && polls < 200);
    expect_eq($sformatf("response to tag %0d", tag), data, {
              1'b1, 15'd0, 8'(tag), 4'(opcode), 4'(code)});
  endtask

  task automatic command(input int opcode, input int tag, input logic [31:0] arg0,
                         input logic [31:0] arg1, input int code);
    push_ok(opcode, tag, arg0, arg1);
    expect_resp(opcode, tag, code);
  endtask

  // ---------------------------------------------------------------------------
  // Terminal store stand-in
  // ---------------------------------------------------------------------------
  bit      present           [Terminals];
  bit      leaving           [Terminals];
  int      init_count;
  int      rsp_delay;
  bit      rsp_waiting;
  result_e rsp_code_next;
  int      term_requests;
  bit      term_during_hold;
  bit      term_stall = 1'b0;

  function automatic result_e term_apply(bit logon, int tid);
    if (logon) begin
      if (present[tid] || leaving[tid]) return RcTidBusy;
      present[tid] = 1'b1;
      return RcOk;
    end
    if (!present[tid] || leaving[tid]) return RcTidAbsent;
    leaving[tid] = 1'b1;
    return RcOk;
  endfunction

  initial begin
    termcmd.req_ready = 1'b0;
    termcmd.rsp_valid = 1'b0;
    termcmd.rsp_code  = RcOk;
    termcmd.init_done = 1'b0;
    rsp_waiting       = 1'b0;
    init_count        = 0;
    term_requests     = 0;
    forever begin
      @(negedge clk);
      termcmd.rsp_valid = 1'b0;
      if (!rst_n) begin
        termcmd.init_done = 1'b0;
        termcmd.req_ready = 1'b0;
        init_count        = 0;
        rsp_waiting       = 1'b0;
        foreach (present[i]) begin
          present[i] = 1'b0;
          leaving[i] = 1'b0;
        end
        continue;
      end
      if (init_count < InitCycles) init_count++;
      termcmd.init_done = (init_count >= InitCycles);

      if (rsp_waiting) begin
        if (rsp_delay == 0) begin
          termcmd.rsp_valid = 1'b1;
          termcmd.rsp_code  = rsp_code_next;
          rsp_waiting       = 1'b0;
        end else begin
          rsp_delay--;
        end
      end

      termcmd.req_ready = !rsp_waiting && !term_stall && termcmd.init_done &&
          ($urandom_range(0, 2) != 0);
      settle();
      if (termcmd.req_valid && termcmd.req_ready) begin
        term_requests++;
        if (plan.hold && !commit.swap_req && !dut.drain_active) term_during_hold = 1'b1;
        rsp_code_next = term_apply(termcmd.req_logon, int'(termcmd.req_tid));
        rsp_delay     = $urandom_range(0, 3);
        if (rsp_delay == 0 && !termcmd.rsp_valid) begin
          termcmd.rsp_valid = 1'b1;
          termcmd.rsp_code  = rsp_code_next;
        end else begin
          rsp_waiting = 1'b1;
          if (rsp_delay > 0) rsp_delay--;
        end
      end
    end
  end

  // The scan at the end of the hold removes leaving terminals
  initial begin
    forever begin
      @(negedge plan.hold);
      foreach (leaving[i]) begin
        if (leaving[i]) begin
          leaving[i] = 1'b0;
          present[i] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer stand-in
  // ---------------------------------------------------------------------------
  int swap_done_count;
  int plans_started;

  initial begin
    swap_done_count = 0;
    plans_started   = 0;
    forever begin
      @(negedge clk);
      if (commit.swap_done === 1'b1) swap_done_count++;
    end
  end

  task automatic seq_idle();
    commit.time_valid  = 1'b0;
    commit.next_target = '0;
    commit.swap_req    = 1'b0;
    commit.swap_target = '0;
    plan.hold          = 1'b0;
    plan.done          = 1'b0;
    plan.current_sf    = '0;
  endtask

  // Start a plan for P at the next falling edge, one cycle of swap_req
  task automatic start_plan(input sf_t target);
    @(negedge clk);
    commit.swap_req    = 1'b1;
    commit.swap_target = target;
    plan.hold          = 1'b1;
    plans_started++;
    @(negedge clk);
    commit.swap_req    = 1'b0;
    commit.swap_target = 'x;
  endtask

  // Rest of the plan: swap done, next_target advance, scan end, plan done
  task automatic finish_plan(input sf_t target, input int advance_delay, input int scan_cycles);
    while (swap_done_count < plans_started) @(negedge clk);
    repeat (advance_delay) @(negedge clk);
    commit.next_target = target + 1'b1;
    repeat (scan_cycles) @(negedge clk);
    plan.hold = 1'b0;
    repeat ($urandom_range(1, 5)) @(negedge clk);
    plan.done = 1'b1;
    @(negedge clk);
    plan.done = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  task automatic events_idle();
    events.ingest_dropped       = 1'b0;
    events.vbdc_clipped         = 1'b0;
    events.vbdc_clipped_bytes   = '0;
    events.vbdc_discarded       = 1'b0;
    events.vbdc_discarded_bytes = '0;
    events.no_usable_class      = 1'b0;
    events.unplaced             = '0;
    events.unplaced_bursts      = 8'd1;
    events.plan_done            = 1'b0;
    events.plan_cra_only        = 1'b0;
    events.plan_skipped         = 1'b0;
    events.time_fault           = 1'b0;
    events.plan_cycles          = '0;
    events.plan_dropped         = 1'b0;
    events.vbdc_granted         = 1'b0;
    events.vbdc_dropped         = 1'b0;
    events.vbdc_bytes           = '0;
    events.plan_emitted         = 1'b0;
    events.plan_records         = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  typedef struct {
    bit enable[NumCarriers];
    int rate_class[NumCarriers];
    int esn0_req[NumModcods];
    int payload[NumModcods];
    int guarantee[NumGroups];
    int cap[NumGroups];
    int weight[NumGroups];
  } bank_t;

  typedef struct {
    int tag;
    int opcode;
    int code;
  } expected_t;

  bank_t     model_shadow;
  bank_t     model_active;
  bit        model_pending;
  sf_t       model_commit_sf;
  int        model_epoch;
  bit        model_time_valid;
  sf_t       model_next_target;
  bit        model_present     [Terminals];
  bit        model_leaving     [Terminals];
  int        model_reserved;
  expected_t expected          [        $];

  function automatic void model_reset();
    model_shadow      = '{default: 0};
    model_active      = model_shadow;
    model_pending     = 1'b0;
    model_commit_sf   = '0;
    model_epoch       = 0;
    model_time_valid  = 1'b0;
    model_next_target = '0;
    model_reserved    = 0;
    expected.delete();
    foreach (model_present[i]) begin
      model_present[i] = 1'b0;
      model_leaving[i] = 1'b0;
    end
  endfunction

  function automatic int model_slots();
    int sum = 0;
    for (int c = 0; c < NumCarriers; c++) begin
      if (model_shadow.enable[c]) sum += NumUnits >> model_shadow.rate_class[c];
    end
    return sum;
  endfunction

  function automatic int model_recip(int payload);
    if (payload == 0) return 0;
    return (1 << RecipShift) / (25 * payload);
  endfunction

  function automatic int model_command(int opcode, logic [31:0] arg0, logic [31:0] arg1);
    int tid;
    case (opcode)
      OpNop:   return RcOk;
      OpStageCarrier: begin
        if (model_pending) return RcCommitPending;
        if (arg0[10:8] > 5) return RcRange;
        model_shadow.enable[arg0[5:0]]     = arg0[16];
        model_shadow.rate_class[arg0[5:0]] = int'(arg0[10:8]);
        return RcOk;
      end
      OpStageModcod: begin
        if (model_pending) return RcCommitPending;
        model_shadow.esn0_req[arg0[3:0]] = int'(arg0[27:16]);
        model_shadow.payload[arg0[3:0]]  = int'(arg1[11:0]);
        return RcOk;
      end
      OpStageGroup: begin
        if (model_pending) return RcCommitPending;
        if (arg1[12:0] > 4096 || arg1[28:16] > 4096) return RcRange;
        model_shadow.guarantee[arg0[4:0]] = int'(arg1[12:0]);
        model_shadow.cap[arg0[4:0]]       = int'(arg1[28:16]);
        model_shadow.weight[arg0[4:0]]    = int'(arg0[15:8]);
        return RcOk;
      end
      OpCommit: begin
        if (model_pending) return RcCommitPending;
        if (model_time_valid && !sf_at_or_after(arg0[23:0], model_next_target)) return RcCommitLate;
        if (model_slots() > NumSlots) return RcCapacity;
        model_pending   = 1'b1;
        model_commit_sf = arg0[23:0];
        return RcOk;
      end
      OpLogon: begin
        tid = int'(arg0[12:0]);
        if (tid >= Terminals || arg0[26:24] > 5) return RcRange;
        if (model_present[tid] || model_leaving[tid]) return RcTidBusy;
        model_present[tid] = 1'b1;
        return RcOk;
      end
      OpLogoff: begin
        tid = int'(arg0[12:0]);
        if (tid >= Terminals) return RcRange;
        if (!model_present[tid] || model_leaving[tid]) return RcTidAbsent;
        model_leaving[tid] = 1'b1;
        return RcOk;
      end
      default: return RcBadOpcode;
    endcase
  endfunction

  // Plan start as the model sees it: after the commands queued before it
  function automatic void model_plan(sf_t target);
    if (model_pending && sf_at_or_after(target, model_commit_sf)) begin
      model_active  = model_shadow;
      model_epoch   = (model_epoch + 1) % 256;
      model_pending = 1'b0;
    end
    model_next_target = target + 1'b1;
    foreach (model_leaving[i]) begin
      if (model_leaving[i]) begin
        model_leaving[i] = 1'b0;
        model_present[i] = 1'b0;
      end
    end
  endfunction

  task automatic check_active(input string when);
    for (int c = 0; c < NumCarriers; c++) begin
      expect_eq($sformatf("%s carrier %0d enable", when, c), tables.carrier_enable[c],
                model_active.enable[c]);
      expect_eq($sformatf("%s carrier %0d class", when, c), tables.carrier_class[c],
                model_active.rate_class[c]);
    end
    for (int m = 0; m < NumModcods; m++) begin
      expect_eq($sformatf("%s modcod %0d esn0", when, m), unsigned'(tables.modcod_esn0_req[m]),
                model_active.esn0_req[m]);
      expect_eq($sformatf("%s modcod %0d payload", when, m), tables.modcod_payload[m],
                model_active.payload[m]);
      expect_eq($sformatf("%s modcod %0d recip", when, m), tables.modcod_recip[m], model_recip(
                model_active.payload[m]));
    end
    for (int g = 0; g < NumGroups; g++) begin
      expect_eq($sformatf("%s group %0d guarantee", when, g), tables.group_guarantee[g],
                model_active.guarantee[g]);
      expect_eq($sformatf("%s group %0d cap", when, g), tables.group_cap[g], model_active.cap[g]);
      expect_eq($sformatf("%s group %0d weight", when, g), tables.group_weight[g],
                model_active.weight[g]);
    end
    expect_eq($sformatf("%s epoch", when), tables.epoch, model_epoch);
  endtask

  // Push through the model, check BRESP, and queue the expected response
  int next_tag = 0;

  task automatic model_push(input int opcode, input logic [31:0] arg0, input logic [31:0] arg1);
    logic [1:0] resp;
    int tag = next_tag;
    next_tag = (next_tag + 1) % 256;
    push(opcode, tag, arg0, arg1, resp);
    if (model_reserved >= CmdDepth) begin
      expect_eq("BRESP of push into full queue", resp, Slverr);
    end else begin
      expect_eq("BRESP of push", resp, Okay);
      model_reserved++;
      expected.push_back('{tag: tag, opcode: opcode, code: model_command(opcode, arg0, arg1)});
    end
  endtask

  task automatic model_pop();
    logic [31:0] data;
    expected_t want;
    read_value(RegResp, data);
    if (!data[31]) return;
    if (expected.size() == 0) begin
      errors++;
      $error("unexpected response 0x%08h", data);
      return;
    end
    want = expected.pop_front();
    model_reserved--;
    expect_eq($sformatf("response to tag %0d", want.tag), data, {
              1'b1, 15'd0, 8'(want.tag), 4'(want.opcode), 4'(want.code)});
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n   = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    seq_idle();
    events_idle();
    model_reset();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    logic [31:0] data;
    logic [ 1:0] resp;

    // Read issued in the first cycle after reset
    @(negedge clk);
    rst_n   = 1'b0;
    arvalid = 1'b1;
    araddr  = RegId;
    repeat (3) begin
      @(negedge clk);
      settle();
      expect_eq("ARREADY in reset", arready, 0);
      expect_eq("AWREADY in reset", awready, 0);
    end
    @(negedge clk);
    rst_n = 1'b1;
    settle();
    expect_eq("ARREADY in first cycle after reset", arready, 1);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    settle();
    while (!rvalid) begin
      @(negedge clk);
      settle();
    end
    expect_eq("ID read at reset exit", rdata, IdValue);
    @(negedge clk);
    rready = 1'b0;

    read_expect(RegStatus, 32'h0);
    read_expect(RegIrqStatus, 32'h0);
    read_expect(RegIrqEnable, 32'h0);
    read_expect(RegCmdArg0, 32'h0);
    read_expect(RegCmdArg1, 32'h0);
    read_expect(RegCmdFree, 32'd16);
    read_expect(RegResp, 32'h0);
    read_expect(RegRespCount, 32'h0);
    read_expect(RegLead, 32'd16);
    read_expect(RegMinLead, 32'd2);
    read_expect(RegDeadline, 32'd800_000);
    read_expect(RegMcsConfig, 32'h0000_2408);
    read_expect(RegEsn0Init, 32'h0);
    read_expect(RegRbdcTimeout, 32'd8);
    read_expect(RegFcaMax, 32'd4);
    read_expect(RegVbdcLimit, 32'h000F_FFFF);
    read_expect(RegEpoch, 32'h0);
    read_expect(RegCommitSf, 32'h0);
    for (int i = 0; i < NumCounters; i++) read_expect(RegCntBase + 12'(4 * i), 32'h0);
    expect_eq("cfg lead", tables.cfg.lead, 16);
    expect_eq("cfg vbdc_limit", tables.cfg.vbdc_limit, 24'h0F_FFFF);
    check_active("after reset");

    repeat (InitCycles) @(negedge clk);
    read_expect(RegStatus, 32'h1);
    axi_read(12'h028, data, resp);
    expect_eq("RRESP unmapped", resp, Slverr);
    expect_eq("RDATA unmapped", data, 0);
  endtask

  task automatic test_registers();
    logic [31:0] data;
    logic [1:0] resp;
    logic [AxiAddrW-1:0] refused[] = '{
        RegId,
        RegStatus,
        RegCmdFree,
        RegResp,
        RegRespCount,
        RegCurrentSf,
        RegNextTarget,
        RegEpoch,
        RegCommitSf,
        RegCntBase,
        12'h0C4,
        12'h028,
        12'h0C8,
        12'hFFC,
        12'h019
    };

    write_ok(RegLead, 32'd64);
    read_expect(RegLead, 32'd64);
    write_err(RegLead, 32'd65);
    write_err(RegLead, 32'd0);
    read_expect(RegLead, 32'd64);
    write_ok(RegLead, 32'd1);
    write_ok(RegMinLead, 32'd7);
    write_err(RegMinLead, 32'd0);
    read_expect(RegMinLead, 32'd7);
    write_ok(RegDeadline, 32'hFFFF_FFFF);
    read_expect(RegDeadline, 32'h00FF_FFFF);
    write_ok(RegMcsConfig, 32'hFFFF_FFFF);
    read_expect(RegMcsConfig, 32'h0000_7FFF);
    write_ok(RegEsn0Init, 32'hFFFF_FF80);
    read_expect(RegEsn0Init, 32'h0000_0F80);
    write_ok(RegRbdcTimeout, 32'h1234_5677);
    read_expect(RegRbdcTimeout, 32'h77);
    write_ok(RegFcaMax, 32'h0000_0109);
    read_expect(RegFcaMax, 32'h09);
    write_ok(RegVbdcLimit, 32'hAB12_3456);
    read_expect(RegVbdcLimit, 32'h0012_3456);
    write_ok(RegCmdArg0, 32'hDEAD_BEEF);
    write_ok(RegCmdArg1, 32'h0123_4567);
    read_expect(RegCmdArg0, 32'hDEAD_BEEF);
    read_expect(RegCmdArg1, 32'h0123_4567);

    expect_eq("cfg lead", tables.cfg.lead, 1);
    expect_eq("cfg min_lead", tables.cfg.min_lead, 7);
    expect_eq("cfg deadline", tables.cfg.deadline, 24'hFF_FFFF);
    expect_eq("cfg margin", tables.cfg.margin, 8'hFF);
    expect_eq("cfg hyst_n", tables.cfg.hyst_n, 4'hF);
    expect_eq("cfg smooth_shift", tables.cfg.smooth_shift, 3'h7);
    expect_eq("cfg esn0_init", unsigned'(tables.cfg.esn0_init), 12'hF80);
    expect_eq("cfg rbdc_timeout", tables.cfg.rbdc_timeout, 8'h77);
    expect_eq("cfg fca_max", tables.cfg.fca_max, 8'h09);
    expect_eq("cfg vbdc_limit", tables.cfg.vbdc_limit, 24'h12_3456);

    // Read-only, unmapped and misaligned addresses
    foreach (refused[i]) write_err(refused[i], 32'hFFFF_FFFF);
    axi_read(12'h0C8, data, resp);
    expect_eq("RRESP past last counter", resp, Slverr);
    axi_read(12'h031, data, resp);
    expect_eq("RRESP misaligned", resp, Slverr);
    read_expect(RegCmdPush, 32'h0);
    read_expect(RegLead, 32'd1);
    read_expect(RegCmdFree, 32'd16);

    // Status inputs
    commit.time_valid  = 1'b1;
    commit.next_target = 24'hABCDEF;
    plan.current_sf    = 24'h123456;
    read_expect(RegCurrentSf, 32'h0012_3456);
    read_expect(RegNextTarget, 32'h00AB_CDEF);
    read_expect(RegStatus, 32'h3);
    commit.time_valid  = 1'b0;
    commit.next_target = '0;
  endtask

  task automatic test_basic_commands();
    command(OpNop, 1, 0, 0, RcOk);
    command(9, 2, 0, 0, RcBadOpcode);
    command(15, 3, 0, 0, RcBadOpcode);
    command(OpStageCarrier, 4, carrier_arg(3, 6, 1), 0, RcRange);
    command(OpStageCarrier, 5, carrier_arg(3, 7, 0), 0, RcRange);
    command(OpStageGroup, 6, group_arg0(2, 9), group_arg1(4097, 10), RcRange);
    command(OpStageGroup, 7, group_arg0(2, 9), group_arg1(10, 4097), RcRange);
    command(OpStageGroup, 8, group_arg0(2, 9), group_arg1(4096, 4096), RcOk);
    command(OpLogon, 9, logon_arg0(Terminals, 0, 0), 0, RcRange);
    command(OpLogon, 10, logon_arg0(5, 0, 6), 0, RcRange);
    command(OpLogoff, 11, logon_arg0(8191, 0, 0), 0, RcRange);
    model_shadow.guarantee[2] = 4096;
    model_shadow.cap[2]       = 4096;
    model_shadow.weight[2]    = 9;

    // Several responses queued, read in order
    push_ok(OpNop, 20, 0, 0);
    push_ok(12, 21, 0, 0);
    push_ok(OpNop, 22, 0, 0);
    repeat (20) @(negedge clk);
    read_expect(RegRespCount, 32'd3);
    read_expect(RegCmdFree, 32'd13);
    read_expect(RegIrqStatus, 32'h20);
    expect_resp(OpNop, 20, RcOk);
    expect_resp(12, 21, RcBadOpcode);
    expect_resp(OpNop, 22, RcOk);
    read_expect(RegResp, 32'h0);
    read_expect(RegCmdFree, 32'd16);
    read_expect(RegIrqStatus, 32'h0);
  endtask

  task automatic test_terminals();
    command(OpLogon, 30, logon_arg0(17, 3, 1), {16'd4096, 16'd64}, RcOk);
    expect_eq("logon group", termcmd.req_group, 3);
    expect_eq("logon class_min", termcmd.req_class_min, 1);
    expect_eq("logon cra", termcmd.req_cra_kbps, 64);
    expect_eq("logon rbdc max", termcmd.req_rbdc_max_kbps, 4096);
    command(OpLogon, 31, logon_arg0(17, 3, 1), 0, RcTidBusy);
    command(OpLogoff, 32, logon_arg0(18, 0, 0), 0, RcTidAbsent);
    command(OpLogoff, 33, logon_arg0(17, 0, 0), 0, RcOk);
    command(OpLogoff, 34, logon_arg0(17, 0, 0), 0, RcTidAbsent);
    command(OpLogon, 35, logon_arg0(17, 0, 0), 0, RcTidBusy);
    command(OpLogon, 36, logon_arg0(Terminals - 1, 31, 5), 0, RcOk);
    model_present[Terminals-1] = 1'b1;
    model_present[17]          = 1'b1;
    model_leaving[17]          = 1'b1;
  endtask

  task automatic test_reciprocals();
    int payloads[NumModcods] = '{
        1,
        2,
        3,
        25,
        100,
        880,
        1000,
        1024,
        2047,
        2048,
        3000,
        4000,
        4094,
        4095,
        0,
        167
    };
    for (int m = 0; m < NumModcods; m++) begin
      command(OpStageModcod, 40 + m, modcod_arg0(m, m * 37 - 200), 32'hFFFF_F000 | payloads[m],
              RcOk);
      model_shadow.esn0_req[m] = (m * 37 - 200) & 12'hFFF;
      model_shadow.payload[m]  = payloads[m];
    end
  endtask

  task automatic test_capacity();
    // 13 class-0 carriers hold 4,160 slots
    for (int c = 0; c < 13; c++) begin
      command(OpStageCarrier, 60 + c, carrier_arg(c, 0, 1), 0, RcOk);
      model_shadow.enable[c]     = 1'b1;
      model_shadow.rate_class[c] = 0;
    end
    command(OpCommit, 80, 32'h0000_0010, 0, RcCapacity);

    // Restaging carrier 12 as class 5 leaves 3,850 slots
    command(OpStageCarrier, 81, carrier_arg(12, 5, 1), 0, RcOk);
    model_shadow.rate_class[12] = 5;
    command(OpStageCarrier, 82, carrier_arg(40, 1, 1), 0, RcOk);
    command(OpStageCarrier, 83, carrier_arg(41, 2, 1), 0, RcOk);
    command(OpStageCarrier, 84, carrier_arg(41, 2, 0), 0, RcOk);
    model_shadow.enable[40]     = 1'b1;
    model_shadow.rate_class[40] = 1;
    model_shadow.rate_class[41] = 2;
    expect_eq("model slots", model_slots(), 4010);
    command(OpStageCarrier, 85, carrier_arg(42, 3, 1), 0, RcOk);
    model_shadow.enable[42]     = 1'b1;
    model_shadow.rate_class[42] = 3;
    command(OpStageCarrier, 86, carrier_arg(43, 3, 1), 0, RcOk);
    model_shadow.enable[43]     = 1'b1;
    model_shadow.rate_class[43] = 3;
    expect_eq("model slots", model_slots(), 4090);
    command(OpStageCarrier, 87, carrier_arg(44, 5, 1), 0, RcOk);
    model_shadow.enable[44]     = 1'b1;
    model_shadow.rate_class[44] = 5;
    expect_eq("model slots", model_slots(), 4100);
    command(OpCommit, 88, 32'h0000_0010, 0, RcCapacity);
    command(OpStageCarrier, 89, carrier_arg(44, 5, 0), 0, RcOk);
    model_shadow.enable[44] = 1'b0;
  endtask

  task automatic test_commit_and_swap();
    sf_t target;
    logic [31:0] data;

    // Before the first hub sync any target is accepted
    commit.time_valid = 1'b0;
    model_time_valid  = 1'b0;
    command(OpCommit, 90, 32'hFF00_0300, 0, RcOk);
    model_pending   = 1'b1;
    model_commit_sf = 24'h000300;
    read_expect(RegCommitSf, 32'h8000_0300);
    read_expect(RegStatus, 32'h11);
    command(OpCommit, 91, 32'h0000_0400, 0, RcCommitPending);
    command(OpStageCarrier, 92, carrier_arg(1, 1, 1), 0, RcCommitPending);
    command(OpStageModcod, 93, modcod_arg0(1, 1), 32'd5, RcCommitPending);
    command(OpStageGroup, 94, group_arg0(1, 1), group_arg1(1, 1), RcCommitPending);
    command(OpNop, 95, 0, 0, RcOk);

    // A plan before the commit target leaves the banks alone
    commit.time_valid  = 1'b1;
    commit.next_target = 24'h0002FE;
    model_time_valid   = 1'b1;
    model_next_target  = 24'h0002FE;
    target             = 24'h0002FE;
    start_plan(target);
    model_plan(target);
    finish_plan(target, 2, 10);
    read_expect(RegEpoch, 32'h0);
    read_expect(RegCommitSf, 32'h8000_0300);
    check_active("plan before target");

    // Serial compare: 0x2FF is before 0x300, 0x301 is after
    target = 24'h0002FF;
    start_plan(target);
    model_plan(target);
    finish_plan(target, 0, 4);
    check_active("plan just before target");
    target = 24'h000301;
    start_plan(target);
    read_value(RegStatus, data);
    expect_eq("STATUS during plan", data[3:0], 4'hF);
    model_plan(target);
    finish_plan(target, 1, 3);
    check_active("plan after target");
    read_expect(RegEpoch, 32'h1);
    read_expect(RegCommitSf, 32'h0000_0300);
    read_expect(RegStatus, 32'h3);

    // Late and on-time commits against next_target 0x302
    command(OpCommit, 96, 32'h0000_0301, 0, RcCommitLate);
    command(OpCommit, 97, 32'h0080_0302, 0, RcCommitLate);
    command(OpCommit, 98, 32'h0000_0302, 0, RcOk);
    model_pending   = 1'b1;
    model_commit_sf = 24'h000302;
    command(OpStageCarrier, 99, carrier_arg(2, 2, 1), 0, RcCommitPending);
    target = 24'h000302;
    start_plan(target);
    model_plan(target);
    finish_plan(target, 0, 3);
    check_active("second swap");
  endtask

  // Commands queued behind a stalled logon are drained at the start, with a
  // division still running, and the swap comes after them
  task automatic test_drain();
    sf_t target = commit.next_target;
    logic [1:0] resp;

    term_stall = 1'b1;
    push_ok(OpLogon, 99, logon_arg0(70, 2, 0), 0);
    push_ok(OpStageModcod, 100, modcod_arg0(7, 104), 32'd880);
    push_ok(OpStageCarrier, 101, carrier_arg(40, 2, 1), 0);
    push_ok(OpStageModcod, 102, modcod_arg0(8, -33), 32'd123);
    push_ok(OpCommit, 103, {8'd0, target}, 0);
    void'(model_command(OpLogon, logon_arg0(70, 2, 0), 0));
    void'(model_command(OpStageModcod, modcod_arg0(7, 104), 32'd880));
    void'(model_command(OpStageCarrier, carrier_arg(40, 2, 1), 0));
    void'(model_command(OpStageModcod, modcod_arg0(8, -33), 32'd123));
    expect_eq("model commit in drain", model_command(OpCommit, {8'd0, target}, 0), RcOk);
    read_expect(RegRespCount, 32'd0);
    write_ok(RegCmdArg0, {8'd0, target});
    term_stall = 1'b0;
    while (!dut.divider_busy) @(negedge clk);

    // The push in the start cycle belongs to the next plan, so its commit
    // for P is late
    fork
      axi_write(RegCmdPush, {16'd0, 8'd104, 4'd0, 4'(OpCommit)}, resp);
      begin
        settle();
        while (!dut.cmd_push_valid) begin
          @(negedge clk);
          settle();
        end
        expect_eq("divider busy at the start", dut.divider_busy, 1);
        commit.swap_req    = 1'b1;
        commit.swap_target = target;
        plan.hold          = 1'b1;
        plans_started++;
        @(negedge clk);
        commit.swap_req = 1'b0;
      end
    join
    expect_eq("BRESP of push in start cycle", resp, Okay);
    model_plan(target);
    finish_plan(target, 3, 20);
    check_active("drain");
    expect_resp(OpLogon, 99, RcOk);
    expect_resp(OpStageModcod, 100, RcOk);
    expect_resp(OpStageCarrier, 101, RcOk);
    expect_resp(OpStageModcod, 102, RcOk);
    expect_resp(OpCommit, 103, RcOk);
    expect_resp(OpCommit, 104, RcCommitLate);
  endtask

  // The head popped in the start cycle counts toward the drain, and a push
  // after the start waits for the swap to finish
  task automatic test_drain_pop();
    sf_t target = commit.next_target;
    int  epoch = model_epoch;

    term_stall = 1'b1;
    push_ok(OpLogon, 140, logon_arg0(80, 2, 0), 0);
    for (int i = 0; i < 8; i++) push_ok(OpNop, 141 + i, 0, 0);
    write_ok(RegCmdArg0, {8'd0, target});
    term_stall = 1'b0;
    settle();
    while (!(dut.cmd_pop_valid && dut.cmd_pop_ready)) begin
      @(negedge clk);
      settle();
    end
    commit.swap_req    = 1'b1;
    commit.swap_target = target;
    plan.hold          = 1'b1;
    plans_started++;
    @(negedge clk);
    commit.swap_req = 1'b0;
    write_ok(RegCmdPush, {16'd0, 8'd149, 4'd0, 4'(OpCommit)});
    expect_eq("drain still open after the push", dut.drain_active, 1);
    void'(model_command(OpLogon, logon_arg0(80, 2, 0), 0));
    model_plan(target);
    finish_plan(target, 0, 10);
    expect_resp(OpLogon, 140, RcOk);
    for (int i = 0; i < 8; i++) expect_resp(OpNop, 141 + i, RcOk);
    expect_resp(OpCommit, 149, RcCommitLate);
    expect_eq("epoch after drain with pop", model_epoch, epoch);
    check_active("drain with pop");
  endtask

  // A logon queued before the start runs in the drain. One pushed after the
  // start waits for the end of the hold and blocks the NOP behind it.
  task automatic test_hold();
    sf_t target = commit.next_target;
    int requests;
    logic [31:0] data;

    push_ok(OpLogon, 110, logon_arg0(40, 1, 0), 0);
    start_plan(target);
    model_plan(target);
    fork
      finish_plan(target, 0, 300);
      begin
        repeat (20) @(negedge clk);
        requests = term_requests;
        push_ok(OpLogon, 111, logon_arg0(41, 1, 0), 0);
        push_ok(OpNop, 112, 0, 0);
        push_ok(OpLogoff, 113, logon_arg0(40, 1, 0), 0);
        repeat (30) @(negedge clk);
        read_expect(RegRespCount, 32'd1);
        expect_eq("requests during hold", term_requests, requests);
        read_expect(RegStatus, 32'h0F);
      end
    join
    expect_resp(OpLogon, 110, RcOk);
    expect_resp(OpLogon, 111, RcOk);
    expect_resp(OpNop, 112, RcOk);
    expect_resp(OpLogoff, 113, RcOk);
    model_present[40] = 1'b1;
    model_present[41] = 1'b1;
    model_leaving[40] = 1'b1;
    read_value(RegStatus, data);
    expect_eq("plan_active after done", data[2], 0);
  endtask

  task automatic test_overflow();
    logic [1:0] resp;
    for (int i = 0; i < CmdDepth; i++) push_ok(OpNop, 120 + i, 0, 0);
    read_expect(RegCmdFree, 32'd0);
    push(OpNop, 200, 0, 0, resp);
    expect_eq("BRESP of push into full queue", resp, Slverr);
    read_expect(RegCntBase + 12'(4 * CntCmdOverflow), 32'd1);
    read_expect(RegIrqStatus, 32'h30);
    write_ok(RegIrqEnable, 32'h10);
    repeat (2) @(negedge clk);
    expect_eq("irq on overflow", irq, 1);
    write_ok(RegIrqStatus, 32'h7F);
    repeat (2) @(negedge clk);
    expect_eq("irq after clear", irq, 0);
    read_expect(RegIrqStatus, 32'h20);
    write_ok(RegIrqEnable, 32'h20);
    repeat (2) @(negedge clk);
    expect_eq("irq on response level", irq, 1);
    for (int i = 0; i < CmdDepth; i++) expect_resp(OpNop, 120 + i, RcOk);
    repeat (2) @(negedge clk);
    expect_eq("irq after responses read", irq, 0);
    write_ok(RegIrqEnable, 32'h0);
  endtask

  task automatic pulse_events(input int which, input logic [31:0] amount);
    @(negedge clk);
    case (which)
      0:             events.plan_done = 1'b1;
      1:             events.plan_cra_only = 1'b1;
      2:             events.plan_skipped = 1'b1;
      3:             events.plan_dropped = 1'b1;
      4:             events.time_fault = 1'b1;
      5:             events.ingest_dropped = 1'b1;
      6: begin
        events.vbdc_clipped       = 1'b1;
        events.vbdc_clipped_bytes = vbdc_clip_t'(amount);
      end
      7: begin
        events.vbdc_discarded       = 1'b1;
        events.vbdc_discarded_bytes = amount[23:0];
      end
      8:             events.no_usable_class = 1'b1;
      9, 10, 11, 12: events.unplaced[which-9] = 1'b1;
      13: begin
        events.vbdc_granted = 1'b1;
        events.vbdc_bytes   = amount;
      end
      14: begin
        events.vbdc_dropped = 1'b1;
        events.vbdc_bytes   = amount;
      end
      16: begin
        events.plan_done   = 1'b1;
        events.plan_cycles = amount;
      end
      17: begin
        events.plan_emitted = 1'b1;
        events.plan_records = amount[12:0];
      end
      default:       ;
    endcase
    @(negedge clk);
    events_idle();
  endtask

  task automatic test_counters();
    logic [31:0] counts[NumCounters];
    foreach (counts[i]) counts[i] = 0;
    counts[CntCmdOverflow] = 1;
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < NumCounters; i++) begin
        logic [31:0] amount = (i == 13 || i == 14) ? 32'hFFFF_FFF0 + round : 32'h00FF_F000 + round;
        if (i == CntCmdOverflow) continue;
        pulse_events(i, amount);
        case (i)
          6, 7, 13, 14: counts[i] += (i == 6 || i == 7) ? amount & 32'hFF_FFFF : amount;
          16: begin
            counts[CntLastPlanCycles] = amount;
            counts[CntPlansDone] += 1;
          end
          17: counts[i] = amount & 32'h1FFF;
          default: counts[i] += 1;
        endcase
      end
    end
    repeat (3) @(negedge clk);
    for (int i = 0; i < NumCounters; i++) read_expect(RegCntBase + 12'(4 * i), counts[i]);
    read_expect(RegIrqStatus, 32'h4F);
    write_ok(RegIrqEnable, 32'h7F);
    repeat (2) @(negedge clk);
    expect_eq("irq with causes", irq, 1);
    write_ok(RegIrqStatus, 32'h0F);
    read_expect(RegIrqStatus, 32'h40);
    // A cause that reaches IRQ_STATUS in the cycle of its clear stays set.
    // Events are registered once, so the pulse goes in the cycle before.
    fork
      write_ok(RegIrqStatus, 32'h42);
      begin
        settle();
        while (!((dut.u_regs.u_write.aw_full || (awvalid && awready))
                 && (dut.u_regs.u_write.w_full || (wvalid && wready)) && !dut.u_regs.write_fire)) begin
          @(negedge clk);
          settle();
        end
        events.plan_skipped = 1'b1;
        @(negedge clk);
        events.plan_skipped = 1'b0;
        expect_eq("clear in this cycle", dut.u_regs.write_fire, 1);
        expect_eq("cause in this cycle", dut.u_regs.irq_events[IrqSkipped], 1);
      end
    join
    repeat (3) @(negedge clk);
    read_expect(RegIrqStatus, 32'h02);
    write_ok(RegIrqStatus, 32'h02);
    write_ok(RegIrqEnable, 32'h0);
    repeat (2) @(negedge clk);
    expect_eq("irq cleared", irq, 0);
  endtask

  // Reset while a division and a logon wait, then access at once
  // One message can clip up to 2^25 - 2 bytes. The sum must wrap at 32 bits
  // with no byte lost.
  task automatic test_clipped_bytes();
    logic   [31:0] start;
    logic   [31:0] total;
    longint        bytes;
    read_value(RegCntBase + 12'(4 * CntVbdcClipped), start);
    total = start;
    bytes = start;
    for (int index = 0; index < 160; index++) begin
      logic [31:0] amount = (index % 4 == 3) ? 32'h0100_0000 + index : 32'h01FF_FFFE;
      pulse_events(CntVbdcClipped, amount);
      total += amount;
      bytes += amount;
    end
    pulse_events(CntVbdcClipped, 32'h0000_0001);
    total += 1;
    repeat (3) @(negedge clk);
    read_expect(RegCntBase + 12'(4 * CntVbdcClipped), total);
    expect_eq("clipped bytes passed 2^32", bytes > 64'h1_0000_0000, 1);
  endtask

  // Unplaced events of every category and count, one a cycle with no gap.
  // A category repeats in the next cycle, and the others follow one another.
  task automatic test_unplaced_counts();
    logic [31:0] totals[4];
    int unsigned counts[$];
    int unsigned categories[$];
    for (int category = 0; category < 4; category++) begin
      read_value(RegCntBase + 12'(4 * (CntUnplacedCra + category)), totals[category]);
    end
    for (int category = 0; category < 4; category++) begin
      categories.push_back(category);
      counts.push_back(UnplacedMax);
      categories.push_back(category);
      counts.push_back(UnplacedMax);
      categories.push_back(category);
      counts.push_back(1);
      categories.push_back(category);
      counts.push_back(2);
      categories.push_back(category);
      counts.push_back(UnplacedMax - 1);
      categories.push_back((category + 1) % 4);
      counts.push_back(1 << (BurstCountW - 1));
    end
    for (int index = 0; index < 200; index++) begin
      categories.push_back($urandom_range(0, 3));
      counts.push_back($urandom_range(1, UnplacedMax));
    end
    @(negedge clk);
    foreach (counts[index]) begin
      events.unplaced                    = '0;
      events.unplaced[categories[index]] = 1'b1;
      events.unplaced_bursts             = burst_count_t'(counts[index]);
      totals[categories[index]] += counts[index];
      @(negedge clk);
    end
    events_idle();
    repeat (3) @(negedge clk);
    for (int category = 0; category < 4; category++) begin
      read_expect(RegCntBase + 12'(4 * (CntUnplacedCra + category)), totals[category]);
    end

    // A lone event of the largest count after a gap
    events.unplaced[CatCra] = 1'b1;
    events.unplaced_bursts  = burst_count_t'(UnplacedMax);
    totals[CatCra] += UnplacedMax;
    @(negedge clk);
    events_idle();
    repeat (3) @(negedge clk);
    read_expect(RegCntBase + 12'(4 * CntUnplacedCra), totals[CatCra]);
  endtask

  task automatic test_reset_in_traffic();
    push_ok(OpStageModcod, 130, modcod_arg0(3, 10), 32'd77);
    push_ok(OpLogon, 131, logon_arg0(60, 0, 0), 0);
    push_ok(OpNop, 132, 0, 0);
    @(negedge clk);
    @(negedge clk);
    rst_n   = 1'b0;
    awvalid = 1'b1;
    awaddr  = RegCmdArg0;
    wvalid  = 1'b1;
    wdata   = 32'h5555_AAAA;
    seq_idle();
    events_idle();
    model_reset();
    repeat (4) begin
      @(negedge clk);
      settle();
      expect_eq("AWREADY in reset", awready, 0);
      expect_eq("WREADY in reset", wready, 0);
    end
    @(negedge clk);
    rst_n = 1'b1;
    settle();
    expect_eq("AWREADY after reset", awready, 1);
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b1;
    settle();
    while (!bvalid) begin
      @(negedge clk);
      settle();
    end
    expect_eq("BRESP after reset", bresp, Okay);
    @(negedge clk);
    bready = 1'b0;
    read_expect(RegCmdArg0, 32'h5555_AAAA);
    read_expect(RegCmdFree, 32'd16);
    read_expect(RegResp, 32'h0);
    read_expect(RegEpoch, 32'h0);
    check_active("after reset in traffic");
    repeat (InitCycles) @(negedge clk);
  endtask

  // Commit for superframe 0 before any plan starts
  task automatic test_commit_after_reset();
    apply_reset(3);
    commit.time_valid  = 1'b1;
    commit.next_target = '0;
    command(OpCommit, 150, 32'h0000_0000, 0, RcOk);
    read_expect(RegCommitSf, 32'h8000_0000);
    read_expect(RegEpoch, 32'h0);

    apply_reset(3);
    repeat (InitCycles) @(negedge clk);
  endtask

  // Every payload against a plain division, with random output stalls
  task automatic test_divider_sweep();
    int longest = 0;
    for (int payload = 0; payload < 2 ** PayloadW; payload++) begin
      int cycles = 1;
      @(negedge clk);
      sweep_in_valid = 1'b1;
      sweep_payload  = payload_t'(payload);
      settle();
      while (!sweep_in_ready) begin
        @(negedge clk);
        settle();
      end
      @(negedge clk);
      sweep_in_valid = 1'b0;
      settle();
      while (!sweep_out_valid) begin
        @(negedge clk);
        cycles++;
        settle();
      end
      if (cycles > longest) longest = cycles;
      repeat ($urandom_range(0, 2)) @(negedge clk);
      expect_eq($sformatf("reciprocal of payload %0d", payload), sweep_recip, model_recip(payload));
      sweep_out_ready = 1'b1;
      @(negedge clk);
      sweep_out_ready = 1'b0;
    end
    $display("divider sweep: %0d payloads, result at most %0d cycles after the input",
             2 ** PayloadW, longest);
  endtask

  // ---------------------------------------------------------------------------
  // Random commands against the model
  // ---------------------------------------------------------------------------
  bit plan_running = 1'b0;

  task automatic random_command();
    int opcode;
    int pick = $urandom_range(0, 99);
    logic [31:0] arg0 = $urandom();
    logic [31:0] arg1 = $urandom();
    if (pick < 22) begin
      opcode = OpStageCarrier;
      arg0[10:8] = ($urandom_range(0, 9) == 0) ? 3'($urandom_range(6, 7)) :
          3'($urandom_range(0, 5));
      arg0[5:0] = 6'($urandom_range(0, 15));
    end else if (pick < 34) begin
      opcode = OpStageModcod;
      arg1[11:0] = ($urandom_range(0, 7) == 0) ? 12'd0 : 12'($urandom_range(1, 4095));
    end else if (pick < 44) begin
      opcode = OpStageGroup;
      arg1[12:0] = 13'($urandom_range(0, 4200));
      arg1[28:16] = 13'($urandom_range(0, 4200));
    end else if (pick < 58) begin
      opcode = OpCommit;
      arg0[23:0] = model_next_target + 24'($urandom_range(0, 6)) - 24'd2;
    end else if (pick < 76) begin
      opcode = OpLogon;
      arg0[12:0] =
          13'($urandom_range(0, 20) == 0 ? $urandom_range(Terminals, 8191) : $urandom_range(0, 15));
      arg0[26:24] = 3'($urandom_range(0, 6));
    end else if (pick < 92) begin
      opcode = OpLogoff;
      arg0[12:0] =
          13'($urandom_range(0, 20) == 0 ? $urandom_range(Terminals, 8191) : $urandom_range(0, 15));
    end else if (pick < 97) begin
      opcode = OpNop;
    end else begin
      opcode = $urandom_range(7, 15);
    end
    model_push(opcode, arg0, arg1);
  endtask

  task automatic test_random();
    sf_t target;
    commit.time_valid  = 1'b1;
    commit.next_target = 24'hFFFFF0;
    model_time_valid   = 1'b1;
    model_next_target  = 24'hFFFFF0;
    for (int op = 0; op < RandomOps; op++) begin
      int pick = $urandom_range(0, 99);
      if (pick < 55) begin
        random_command();
      end else if (pick < 90) begin
        model_pop();
      end else if (!plan_running && pick < 97) begin
        target       = model_next_target;
        plan_running = 1'b1;
        start_plan(target);
        model_plan(target);
        fork
          begin
            finish_plan(target, $urandom_range(0, 6), $urandom_range(5, 120));
            check_active("random plan");
            plan_running = 1'b0;
          end
        join_none
      end else begin
        logic [31:0] data;
        read_value(RegCmdFree, data);
        expect_eq("CMD_FREE", data, CmdDepth - model_reserved);
      end
    end
    wait (!plan_running);
    while (model_reserved > 0) begin
      model_pop();
    end
    expect_eq("responses left", expected.size(), 0);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    term_during_hold = 1'b0;
    sweep_in_valid = 1'b0;
    sweep_out_ready = 1'b0;
    sweep_payload = '0;
    seq_idle();
    events_idle();
    model_reset();
    repeat (4) @(negedge clk);

    $display("%t reset_values", $time);
    test_reset_values();
    $display("%t registers", $time);
    test_registers();
    $display("%t basic_commands", $time);
    test_basic_commands();
    $display("%t terminals", $time);
    test_terminals();
    $display("%t reciprocals", $time);
    test_reciprocals();
    $display("%t capacity", $time);
    test_capacity();
    $display("%t commit_and_swap", $time);
    test_commit_and_swap();
    $display("%t drain", $time);
    test_drain();
    $display("%t drain_pop", $time);
    test_drain_pop();
    $display("%t hold", $time);
    test_hold();
    $display("%t overflow", $time);
    test_overflow();
    $display("%t counters", $time);
    test_counters();
    $display("%t clipped_bytes", $time);
    test_clipped_bytes();
    $display("%t unplaced_counts", $time);
    test_unplaced_counts();
    $display("%t reset_in_traffic", $time);
    test_reset_in_traffic();
    $display("%t commit_after_reset", $time);
    test_commit_after_reset();
    $display("%t divider_sweep", $time);
    test_divider_sweep();
    $display("%t random", $time);
    test_random();

    expect_eq("terminal requests during the hold", term_during_hold, 0);
    $display("swaps seen %0d, terminal requests %0d", swap_done_count, term_requests);
    if (errors == 0) begin
      $display("%0d passed, 0 failed", checks);
    end else begin
      $display("%0d passed, %0d failed", checks - errors, errors);
      $fatal(1, "oc_cmd unit test failed");
    end
    $finish;
  end

  // Watchdog
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = WatchdogCycles;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", limit);
  end

endmodule
