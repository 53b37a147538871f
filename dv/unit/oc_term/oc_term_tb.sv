// =============================================================================
// oc_term_tb.sv : unit testbench of the terminal store
// =============================================================================

module oc_term_tb
  import oc_pkg::*;
#(
    parameter int unsigned Terminals = 256
);

  localparam int unsigned SfMask = (1 << SfW) - 1;
  localparam int unsigned VbdcMax = (1 << VbdcW) - 1;
  localparam int unsigned WatchdogCycles = 1_000_000;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          present;
    bit          leaving;
    bit          live;
    int unsigned backlog;
    int unsigned rate;
    int unsigned stamp;
    int unsigned group;
    int unsigned class_min;
    int unsigned cra_kbps;
    int unsigned rbdc_max_kbps;
  } terminal_t;

  typedef struct packed {
    logic   logon;
    tid_t   tid;
    group_t group;
    class_t class_min;
    rate_t  cra_kbps;
    rate_t  rbdc_max_kbps;
  } command_req_t;

  typedef struct packed {
    logic   init;
    tid_t   tid;
    class_t report_class;
    esn0_t  value;
  } esn0_item_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic               clk;
  logic               rst_n;
  logic [IngestW-1:0] ingest_tdata;
  logic               ingest_tvalid;
  logic               ingest_tready;

  oc_termcmd_if termcmd ();
  oc_esn0_if esn0 ();
  oc_scan_if scan ();
  oc_plan_ctrl_if plan ();
  oc_tables_if tables ();
  oc_event_if events ();

  oc_term #(
      .Terminals(Terminals)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_ingest_tdata (ingest_tdata),
      .s_ingest_tvalid(ingest_tvalid),
      .s_ingest_tready(ingest_tready),
      .termcmd        (termcmd.term),
      .esn0           (esn0.term),
      .scan           (scan.term),
      .plan           (plan.term),
      .tables         (tables.user),
      .events         (events.term)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  terminal_t           model             [Terminals];
  int unsigned         model_scan_sf;
  result_e             expect_rsp        [        $];
  esn0_item_t          expect_esn0       [        $];
  snapshot_t           expect_snap       [        $];
  snapshot_t           last_snap         [Terminals];

  logic         [63:0] ingest_queue      [        $];
  command_req_t        command_queue     [        $];
  scan_req_t           scan_queue        [        $];
  int unsigned         ingest_idle_pct;
  int unsigned         command_idle_pct;
  int unsigned         scan_idle_pct;
  int unsigned         esn0_ready_pct;
  int unsigned         snap_ready_pct;

  longint              expect_dropped;
  longint              expect_clipped;
  longint              expect_discarded;
  longint              got_dropped;
  longint              got_clipped;
  longint              got_discarded;
  longint              clip_log          [        $];

  int unsigned         checks;
  int unsigned         failures;
  longint              cycle;
  longint              progress_cycle;

  // Coverage of the forwarding cases
  int unsigned         ingest_taken;
  int unsigned         same_tid_pairs;
  int unsigned         same_row_pairs;
  int unsigned         gap2_row_pairs;
  int unsigned         gap3_row_pairs;
  int unsigned         clip_events;
  int unsigned         discard_events;
  int unsigned         expired_snaps;
  int unsigned         live_snaps;
  int unsigned         hold_stall_cycles;
  int unsigned         esn0_stall_cycles;
  int unsigned         scan_taken;
  int unsigned         codes_seen        [        8];
  int                  last_ingest_tid   [        3];
  longint              last_ingest_cycle [        3];

  // Measurements
  longint              init_cycles;
  longint              burst_first;
  longint              burst_last;
  int unsigned         burst_taken;
  int unsigned         burst_measured;
  longint              burst_cycles;
  longint              drain_cycles_max;
  longint              scan_cycles_min;
  longint              scan_first;
  longint              scan_last;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("%0d: %s", cycle, what);
      if (failures >= 20) begin
        $fatal(1, "too many failures");
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  function automatic void model_clear();
    foreach (model[tid]) begin
      model[tid] = '{default: 0};
    end
    expect_rsp.delete();
    expect_esn0.delete();
    expect_snap.delete();
    expect_dropped   = 0;
    expect_clipped   = 0;
    expect_discarded = 0;
    got_dropped      = 0;
    got_clipped      = 0;
    got_discarded    = 0;
  endfunction

  function automatic void model_command(input command_req_t request);
    int unsigned tid = request.tid;
    if (request.logon) begin
      if (tid >= Terminals || request.class_min > 5) begin
        expect_rsp.push_back(RcRange);
      end else if (model[tid].present || model[tid].leaving) begin
        expect_rsp.push_back(RcTidBusy);
      end else begin
        model[tid] = '{default: 0};
        model[tid].present = 1;
        model[tid].group = request.group;
        model[tid].class_min = request.class_min;
        model[tid].cra_kbps = request.cra_kbps;
        model[tid].rbdc_max_kbps = request.rbdc_max_kbps;
        expect_rsp.push_back(RcOk);
        expect_esn0.push_back('{init: 1'b1, tid: tid_t'(tid), report_class: '0, value: '0});
      end
    end else begin
      if (tid >= Terminals) begin
        expect_rsp.push_back(RcRange);
      end else if (!model[tid].present || model[tid].leaving) begin
        expect_rsp.push_back(RcTidAbsent);
      end else begin
        model[tid].leaving = 1;
        expect_rsp.push_back(RcOk);
      end
    end
  endfunction

  function automatic void model_ingest(input logic [63:0] data, input int unsigned current_sf);
    int unsigned kind = data[63:60];
    int unsigned tid = data[44:32];
    int unsigned value = data[31:0];
    int unsigned limit = tables.cfg.vbdc_limit;
    longint sum;

    if (!(kind inside {1, 2, 3}) || tid >= Terminals) begin
      expect_dropped++;
      return;
    end
    if (!model[tid].present || model[tid].leaving) begin
      expect_dropped++;
      return;
    end
    case (kind)
      1: begin
        model[tid].rate  = value & 16'hFFFF;
        model[tid].stamp = current_sf;
        model[tid].live  = 1;
      end
      2: begin
        sum = longint'(model[tid].backlog) + longint'(value & VbdcMax);
        if (sum > limit) begin
          expect_clipped += sum - limit;
          model[tid].backlog = limit;
        end else begin
          model[tid].backlog = int'(sum);
        end
      end
      default: begin
        if (((value >> 16) & 7) > 5) begin
          expect_dropped++;
        end else begin
          expect_esn0.push_back('{init: 1'b0, tid: tid_t'(tid),
                                report_class: class_t'(value >> 16), value: esn0_t'(value)});
        end
      end
    endcase
  endfunction

  function automatic snapshot_t model_scan(input scan_req_t request);
    int unsigned tid = request.tid;
    int unsigned settled;
    int unsigned age;
    snapshot_t   snap;

    snap     = '0;
    snap.tid = request.tid;
    if (tid >= Terminals || !model[tid].present) begin
      return snap;
    end
    settled = (model[tid].backlog > request.settle_bytes) ?
        model[tid].backlog - request.settle_bytes : 0;
    if (model[tid].leaving) begin
      expect_discarded += settled;
      model[tid] = '{default: 0};
      return snap;
    end

    model[tid].backlog = settled;
    age = (model_scan_sf - model[tid].stamp) & SfMask;
    if (model[tid].live && age < tables.cfg.rbdc_timeout) begin
      snap.rbdc_kbps = rate_t'((model[tid].rate < model[tid].rbdc_max_kbps) ?
          model[tid].rate : model[tid].rbdc_max_kbps);
      live_snaps++;
    end else begin
      if (model[tid].live) begin
        expired_snaps++;
      end
      model[tid].live = 0;
    end
    snap.present    = 1'b1;
    snap.group      = group_t'(model[tid].group);
    snap.class_min  = class_t'(model[tid].class_min);
    snap.cra_kbps   = rate_t'(model[tid].cra_kbps);
    snap.vbdc_bytes = vbdc_t'(settled);
    return snap;
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      ingest_tvalid <= 1'b0;
    end else if (!ingest_tvalid || ingest_tready) begin
      if (ingest_queue.size() != 0 && $urandom_range(99) >= ingest_idle_pct) begin
        ingest_tvalid <= 1'b1;
        ingest_tdata  <= ingest_queue.pop_front();
      end else begin
        ingest_tvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    command_req_t request;
    if (!rst_n) begin
      termcmd.req_valid <= 1'b0;
    end else if (!termcmd.req_valid || termcmd.req_ready) begin
      if (command_queue.size() != 0 && $urandom_range(99) >= command_idle_pct) begin
        request = command_queue.pop_front();
        termcmd.req_valid         <= 1'b1;
        termcmd.req_logon         <= request.logon;
        termcmd.req_tid           <= request.tid;
        termcmd.req_group         <= request.group;
        termcmd.req_class_min     <= request.class_min;
        termcmd.req_cra_kbps      <= request.cra_kbps;
        termcmd.req_rbdc_max_kbps <= request.rbdc_max_kbps;
      end else begin
        termcmd.req_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      scan.req_valid <= 1'b0;
    end else if (!scan.req_valid || scan.req_ready) begin
      if (scan_queue.size() != 0 && $urandom_range(99) >= scan_idle_pct) begin
        scan.req_valid <= 1'b1;
        scan.req       <= scan_queue.pop_front();
      end else begin
        scan.req_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    esn0.ready      <= ($urandom_range(99) < esn0_ready_pct);
    scan.snap_ready <= ($urandom_range(99) < snap_ready_pct);
  end

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    command_req_t request;
    esn0_item_t   item;
    snapshot_t    snap;
    int           tid;

    cycle++;
    if (ingest_tvalid && ingest_tready || termcmd.rsp_valid || esn0.valid && esn0.ready ||
        scan.snap_valid && scan.snap_ready || !rst_n || !termcmd.init_done) begin
      progress_cycle = cycle;
    end
    if (cycle - progress_cycle > 2000) begin
      $fatal(1, "%0d: no transfer for 2000 cycles", cycle);
    end
    if (!rst_n) begin
      model_clear();
    end else begin
      if (plan.start) begin
        model_scan_sf = plan.current_sf;
      end

      // Requests in a fixed order, as the design takes one per cycle
      if (termcmd.req_valid && termcmd.req_ready) begin
        request = '{
            logon: termcmd.req_logon,
            tid: termcmd.req_tid,
            group: termcmd.req_group,
            class_min: termcmd.req_class_min,
            cra_kbps: termcmd.req_cra_kbps,
            rbdc_max_kbps: termcmd.req_rbdc_max_kbps
        };
        model_command(request);
      end
      if (scan.req_valid && scan.req_ready) begin
        expect_snap.push_back(model_scan(scan.req));
        if (scan_first < 0) begin
          scan_first = cycle;
        end
        scan_taken++;
      end
      if (ingest_tvalid && ingest_tready) begin
        check(!(termcmd.req_valid && termcmd.req_ready), "ingest and command in one cycle");
        model_ingest(ingest_tdata, plan.current_sf);
        tid = int'(ingest_tdata[44:32]);
        if (tid == last_ingest_tid[0] && last_ingest_cycle[0] == cycle - 1) begin
          same_tid_pairs++;
        end else if ((tid >> 1) == (last_ingest_tid[0] >> 1) &&
                     last_ingest_cycle[0] == cycle - 1) begin
          same_row_pairs++;
        end
        if ((tid >> 1) == (last_ingest_tid[1] >> 1) && last_ingest_cycle[1] == cycle - 2) begin
          gap2_row_pairs++;
        end
        if ((tid >> 1) == (last_ingest_tid[2] >> 1) && last_ingest_cycle[2] == cycle - 3) begin
          gap3_row_pairs++;
        end
        last_ingest_tid   = '{tid, last_ingest_tid[0], last_ingest_tid[1]};
        last_ingest_cycle = '{cycle, last_ingest_cycle[0], last_ingest_cycle[1]};
        ingest_taken++;
        if (burst_first < 0) begin
          burst_first = cycle;
        end
        burst_last = cycle;
        burst_taken++;
      end
      if (ingest_tvalid && !ingest_tready && plan.hold) begin
        hold_stall_cycles++;
      end
      if (ingest_tvalid && !ingest_tready && !plan.hold && !esn0.ready) begin
        esn0_stall_cycles++;
      end

      // Results
      if (termcmd.rsp_valid) begin
        check(expect_rsp.size() != 0, "response without a request");
        if (expect_rsp.size() != 0) begin
          check(termcmd.rsp_code == expect_rsp[0], $sformatf(
                "response code %0d, expected %0d", termcmd.rsp_code, expect_rsp[0]));
          void'(expect_rsp.pop_front());
        end
        codes_seen[termcmd.rsp_code]++;
      end
      if (esn0.valid && esn0.ready) begin
        item = '{
            init: esn0.init,
            tid: esn0.tid,
            report_class: esn0.report_class,
            value: esn0.value
        };
        check(expect_esn0.size() != 0, "Es/N0 report not expected");
        if (expect_esn0.size() != 0) begin
          check(item == expect_esn0[0], $sformatf("Es/N0 %h, expected %h", item, expect_esn0[0]));
          void'(expect_esn0.pop_front());
        end
      end
      if (scan.snap_valid && scan.snap_ready) begin
        snap = scan.snap;
        check(expect_snap.size() != 0, "snapshot not expected");
        if (expect_snap.size() != 0) begin
          check(snap == expect_snap[0], $sformatf("snapshot %p, expected %p", snap, expect_snap[0]
                ));
          void'(expect_snap.pop_front());
        end
        if (32'(snap.tid) < Terminals) begin
          last_snap[snap.tid] = snap;
        end
        scan_last = cycle;
      end

      // Events
      if (events.ingest_dropped) begin
        got_dropped++;
      end
      if (events.vbdc_clipped) begin
        got_clipped += events.vbdc_clipped_bytes;
        clip_log.push_back(events.vbdc_clipped_bytes);
        clip_events++;
      end
      if (events.vbdc_discarded) begin
        got_discarded += events.vbdc_discarded_bytes;
        discard_events++;
      end

      // Nothing may be left of the drained operations
      if (plan.term_drained) begin
        check(
            expect_rsp.size() == 0 && expect_esn0.size() == 0 &&
              got_dropped == expect_dropped && got_clipped == expect_clipped,
            "drained with results outstanding");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] rbdc_message(input int unsigned tid, input int unsigned rate);
    return {4'h1, 15'($urandom), tid_t'(tid), 16'($urandom), rate_t'(rate)};
  endfunction

  function automatic logic [63:0] vbdc_message(input int unsigned tid, input int unsigned bytes);
    return {4'h2, 15'($urandom), tid_t'(tid), 8'($urandom), vbdc_t'(bytes)};
  endfunction

  function automatic logic [63:0] esn0_message(
      input int unsigned tid, input int unsigned report_class, input int unsigned value);
    return {
      4'h3, 15'($urandom), tid_t'(tid), 13'($urandom), 3'(report_class), 4'($urandom), 12'(value)
    };
  endfunction

  function automatic void push_command(input bit logon, input int unsigned tid,
                                       input int unsigned class_min = 0);
    command_req_t request;
    request.logon         = logon;
    request.tid           = tid_t'(tid);
    request.group         = group_t'($urandom);
    request.class_min     = class_t'(class_min);
    request.cra_kbps      = rate_t'($urandom_range(4096));
    request.rbdc_max_kbps = rate_t'($urandom_range(8192));
    command_queue.push_back(request);
  endfunction

  function automatic void push_random_command();
    int unsigned tid = $urandom_range(Terminals - 1);
    int unsigned pick = $urandom_range(99);
    if (pick < 5) begin
      push_command(pick < 3, outside_tid(), 0);
    end else if (pick < 8) begin
      push_command(1, tid, 6 + $urandom_range(1));
    end else begin
      push_command(pick < 60, tid, $urandom_range(5));
    end
  endfunction

  // Out of range where the id space allows it
  function automatic int unsigned outside_tid();
    if (Terminals >= (1 << TidW)) begin
      return $urandom_range(Terminals - 1);
    end
    return Terminals + $urandom_range((1 << TidW) - 1 - Terminals);
  endfunction

  function automatic bit active_tid(input int unsigned tid);
    return tid < Terminals && model[tid].present && !model[tid].leaving;
  endfunction

  // Terminal ids favour the last one and its row partner to load the forwarding
  int unsigned previous_tid;

  function automatic int unsigned next_tid();
    int unsigned pick = $urandom_range(99);
    int unsigned tid;
    if (pick < 25) begin
      tid = previous_tid;
    end else if (pick < 45) begin
      tid = previous_tid ^ 1;
    end else if (pick < 55) begin
      tid = (previous_tid + 2 * $urandom_range(2)) % Terminals;
    end else if (pick < 58) begin
      return outside_tid();
    end else begin
      tid = $urandom_range(Terminals - 1);
    end
    previous_tid = tid;
    return tid;
  endfunction

  function automatic void push_random_ingest(input int unsigned count,
                                             input int unsigned max_bytes);
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned tid = next_tid();
      int unsigned pick = $urandom_range(99);
      if (pick < 28) begin
        ingest_queue.push_back(rbdc_message(tid, $urandom_range(65535)));
      end else if (pick < 58) begin
        ingest_queue.push_back(vbdc_message(tid, $urandom_range(max_bytes)));
      end else if (pick < 82) begin
        ingest_queue.push_back(esn0_message(tid, $urandom_range(5), $urandom));
      end else if (pick < 86) begin
        ingest_queue.push_back(esn0_message(tid, 6 + $urandom_range(1), $urandom));
      end else if (pick < 91) begin
        ingest_queue.push_back({
                               4'($urandom_range(1) ? 0 : 4 + $urandom_range(11)),
                               15'($urandom),
                               tid_t'(tid),
                               32'($urandom)
                               });
      end else begin
        ingest_queue.push_back(vbdc_message(tid, $urandom_range(4 * max_bytes)));
      end
    end
  endfunction

  int pinned_tid = -1;

  function automatic int unsigned settle_for(input int unsigned tid);
    int unsigned pick = $urandom_range(99);
    int unsigned backlog = model[tid].backlog;
    if (tid == pinned_tid) begin
      return 100;
    end else if (pick < 30) begin
      return 0;
    end else if (pick < 60) begin
      return $urandom_range(backlog);
    end else if (pick < 75) begin
      return backlog;
    end else begin
      return backlog + $urandom_range(VbdcMax - backlog);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_idle();
    do begin
      @(negedge clk);
    end while (ingest_queue.size() != 0 || command_queue.size() != 0 || scan_queue.size() != 0 ||
               ingest_tvalid || termcmd.req_valid || scan.req_valid || expect_rsp.size() != 0 ||
               expect_esn0.size() != 0 || expect_snap.size() != 0);
    wait_cycles(8);
    check(got_dropped == expect_dropped, $sformatf(
          "dropped %0d, expected %0d", got_dropped, expect_dropped));
    check(got_clipped == expect_clipped, $sformatf(
          "clipped %0d, expected %0d", got_clipped, expect_clipped));
    check(got_discarded == expect_discarded, $sformatf(
          "discarded %0d, expected %0d", got_discarded, expect_discarded));
  endtask

  task automatic apply_reset(input int unsigned length);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(length);
    rst_n = 1'b1;
  endtask

  // Sweep, allowed twice its nominal Terminals / 2 cycles
  task automatic wait_init();
    longint start = cycle;
    while (!termcmd.init_done && (cycle - start <= Terminals)) begin
      @(negedge clk);
    end
    init_cycles = cycle - start;
    if (!termcmd.init_done) begin
      $fatal(1, "%0d: sweep not finished after %0d cycles", cycle, init_cycles);
    end
  endtask

  // Plays oc_seq and oc_alloc for one plan: start, drain, scan, release
  task automatic run_plan(input int unsigned snap_ready, input bit busy_drain);
    longint start_cycle;
    longint drain_cycles;
    longint turn_cycle;

    if (busy_drain) begin
      push_random_ingest(40, 30000);
      repeat ($urandom_range(3, 6)) push_random_command();
      wait_cycles($urandom_range(2, 12));
    end

    // Start
    @(negedge clk);
    plan.start = 1'b1;
    plan.hold  = 1'b1;
    @(negedge clk);
    plan.start  = 1'b0;
    start_cycle = cycle;
    if (busy_drain) begin
      push_random_ingest(20, 30000);
    end

    // Drain
    while (!(plan.term_drained && command_queue.size() == 0 && !termcmd.req_valid &&
             expect_rsp.size() == 0)) begin
      @(negedge clk);
    end
    drain_cycles = cycle - start_cycle;
    if (drain_cycles > drain_cycles_max) begin
      drain_cycles_max = drain_cycles;
    end
    check(expect_esn0.size() == 0, "drained with Es/N0 reports outstanding");
    wait_cycles(8);
    check(got_dropped == expect_dropped, "drained with drops outstanding");
    check(got_clipped == expect_clipped, "drained with clips outstanding");

    // The superframe may turn during the hold, which must not move T
    if ($urandom_range(2) == 0) begin
      plan.current_sf = plan.current_sf + 1;
    end

    // Scan
    snap_ready_pct = snap_ready;
    scan_first     = -1;
    scan_taken     = 0;
    for (int tid = Terminals - 1; tid >= 0; tid--) begin
      scan_queue.push_back('{tid: tid_t'(tid), settle_bytes: vbdc_t'(settle_for(tid))});
    end
    if ($urandom_range(3) == 0) begin
      scan_queue.push_back('{tid: tid_t'(outside_tid()), settle_bytes: '1});
    end
    turn_cycle = cycle + $urandom_range(Terminals);
    while (scan_queue.size() != 0 || scan.req_valid || expect_snap.size() != 0) begin
      @(negedge clk);
      if (cycle == turn_cycle && $urandom_range(1) == 0) begin
        plan.current_sf = plan.current_sf + 1;
      end
    end
    if (snap_ready == 100 && scan_idle_pct == 0) begin
      check(scan_last - scan_first + 1 <= longint'(scan_taken) + 8, $sformatf(
            "scan of %0d requests took %0d cycles", scan_taken, scan_last - scan_first + 1));
      if (scan_last - scan_first + 1 < scan_cycles_min || scan_cycles_min < 0) begin
        scan_cycles_min = scan_last - scan_first + 1;
      end
    end
    wait_cycles($urandom_range(1, 4));
    plan.hold = 1'b0;
    check(got_discarded == expect_discarded, $sformatf(
          "discarded %0d, expected %0d", got_discarded, expect_discarded));
  endtask

  task automatic measure_burst(input int unsigned count);
    ingest_idle_pct = 0;
    esn0_ready_pct  = 100;
    burst_first     = -1;
    burst_taken     = 0;
    push_random_ingest(count, 20000);
    wait_idle();
    burst_measured = burst_taken;
    burst_cycles   = burst_last - burst_first + 1;
    check(burst_cycles == longint'(burst_measured), $sformatf(
          "burst of %0d took %0d cycles", burst_measured, burst_cycles));
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned tid_a;
    int unsigned tid_b;
    int unsigned tid_c;
    int unsigned tid_d;
    int unsigned iterations;
    longint      expected_clips[$];

    rst_n                   = 1'b0;
    cycle                   = 0;
    plan.start              = 1'b0;
    plan.hold               = 1'b0;
    plan.current_sf         = 24'd100;
    tables.cfg              = '0;
    tables.cfg.vbdc_limit   = 24'h0FFFFF;
    tables.cfg.rbdc_timeout = 8'd8;
    ingest_idle_pct         = 0;
    command_idle_pct        = 0;
    scan_idle_pct           = 0;
    esn0_ready_pct          = 100;
    snap_ready_pct          = 100;
    previous_tid            = 0;
    scan_cycles_min         = -1;
    drain_cycles_max        = 0;
    last_ingest_tid         = '{-1, -1, -1};
    last_ingest_cycle       = '{-10, -10, -10};
    if (!$value$plusargs("iterations=%d", iterations)) begin
      iterations = 40;
    end

    // Traffic waits at the ports from the first cycle after reset
    wait_cycles(4);
    push_command(1, 5, 2);
    push_command(0, 5);
    push_random_ingest(30, 1000);
    rst_n = 1'b1;
    wait_init();
    check(init_cycles >= Terminals / 2 && init_cycles <= Terminals / 2 + 2, $sformatf(
          "sweep took %0d cycles", init_cycles));
    wait_idle();

    // Population with refused commands mixed in
    for (int tid = 0; tid < Terminals; tid++) begin
      if ($urandom_range(99) < 65) begin
        push_command(1, tid, $urandom_range(5));
      end
    end
    push_command(1, 3, 6);
    push_command(1, outside_tid(), 0);
    push_command(0, outside_tid());
    repeat (20) push_random_command();
    wait_idle();

    // Full rate with same-terminal and same-row neighbours
    tables.cfg.vbdc_limit = 24'd60000;
    measure_burst(3000);

    // First plan with a full-rate scan
    run_plan(100, 1'b0);
    wait_idle();

    // Backpressure and commands mixed with ingest
    ingest_idle_pct  = 20;
    command_idle_pct = 50;
    esn0_ready_pct   = 40;
    push_random_ingest(2000, 20000);
    repeat (40) push_random_command();
    wait_idle();

    // Es/N0 queue full stalls the port
    esn0_ready_pct  = 0;
    ingest_idle_pct = 0;
    for (int index = 0; index < 60; index++) begin
      ingest_queue.push_back(esn0_message(index % 8, index % 6, index));
    end
    wait_cycles(100);
    check(esn0_stall_cycles > 50, "port did not stall on a full Es/N0 queue");
    esn0_ready_pct = 100;
    wait_idle();

    // Logoff, leaving and removal
    command_idle_pct = 0;
    ingest_idle_pct = 0;
    tid_a = 40;
    tid_b = 41;
    push_command(0, tid_a);
    push_command(0, tid_b);
    wait_idle();
    run_plan(100, 1'b0);
    push_command(1, tid_a, 0);
    push_command(1, tid_b, 0);
    ingest_queue.push_back(vbdc_message(tid_a, 500));
    ingest_queue.push_back(vbdc_message(tid_b, 700));
    wait_idle();
    push_command(0, tid_b);
    push_command(1, tid_b, 0);
    push_command(0, tid_b);
    push_command(1, tid_a, 0);
    wait_idle();
    ingest_queue.push_back(vbdc_message(tid_b, 500));
    ingest_queue.push_back(rbdc_message(tid_b, 500));
    ingest_queue.push_back(esn0_message(tid_b, 1, 20));
    wait_idle();
    check(model[tid_b].leaving && model[tid_b].backlog == 700, "leaving terminal changed");
    pinned_tid = tid_b;
    run_plan(70, 1'b1);
    pinned_tid = -1;
    check(!last_snap[tid_b].present && !model[tid_b].present, "leaving terminal not removed");
    check(discard_events != 0, "remaining backlog not discarded");
    push_command(1, tid_b, 1);
    wait_idle();
    check(model[tid_b].present, "logon after removal refused");

    // RBDC timeout, with renewals in the superframe of expiry
    tables.cfg.rbdc_timeout = 8'd3;
    tid_a = 10;
    tid_b = 12;
    tid_c = 13;
    tid_d = 14;
    for (int tid = 10; tid < 16; tid++) begin
      push_command(0, tid);
    end
    wait_idle();
    run_plan(100, 1'b0);
    for (int tid = 10; tid < 16; tid++) begin
      push_command(1, tid, 0);
    end
    wait_idle();
    plan.current_sf = 24'd200;
    ingest_queue.push_back(rbdc_message(tid_a, 300));
    ingest_queue.push_back(rbdc_message(tid_b, 400));
    ingest_queue.push_back(rbdc_message(tid_c, 60000));
    ingest_queue.push_back(rbdc_message(tid_d, 500));
    wait_idle();
    plan.current_sf = 24'd202;
    run_plan(100, 1'b0);
    check(
        last_snap[tid_a].rbdc_kbps == rate_t'(300 < model[tid_a].rbdc_max_kbps ? 300 :
          model[tid_a].rbdc_max_kbps),
        "live request in plan two superframes on");
    plan.current_sf = 24'd203;
    ingest_queue.push_back(rbdc_message(tid_b, 450));
    wait_idle();
    run_plan(100, 1'b0);
    check(last_snap[tid_a].rbdc_kbps == 0, "request not expired at the timeout");
    check(last_snap[tid_b].rbdc_kbps != 0 || model[tid_b].rbdc_max_kbps == 0,
          "renewal before the start not taken");
    plan.current_sf = 24'd203;
    ingest_queue.push_back(rbdc_message(tid_c, 70));
    wait_idle();
    plan.current_sf = 24'd204;
    run_plan(100, 1'b0);
    check(last_snap[tid_a].rbdc_kbps == 0, "expired request came back");
    check(last_snap[tid_c].rbdc_kbps != 0 || model[tid_c].rbdc_max_kbps == 0,
          "renewal after an expiring scan not taken");
    check(last_snap[tid_d].rbdc_kbps == 0, "request left for three superframes still live");
    tables.cfg.rbdc_timeout = 8'd100;
    plan.current_sf = 24'd205;
    run_plan(100, 1'b0);
    check(last_snap[tid_a].rbdc_kbps == 0 && last_snap[tid_d].rbdc_kbps == 0,
          "expired request live again under a longer timeout");
    check(last_snap[tid_b].rbdc_kbps != 0 || model[tid_b].rbdc_max_kbps == 0,
          "live request lost under a longer timeout");
    tables.cfg.rbdc_timeout = 8'd3;
    plan.current_sf = 24'hFFFFFF;
    ingest_queue.push_back(rbdc_message(tid_a, 10));
    wait_idle();
    plan.current_sf = 24'd1;
    run_plan(100, 1'b0);
    check(last_snap[tid_a].rbdc_kbps != 0 || model[tid_a].rbdc_max_kbps == 0,
          "request across the superframe wrap");

    // Clipping at a zero limit
    tables.cfg.vbdc_limit = 24'hFFFFFF;
    ingest_queue.push_back(vbdc_message(tid_b, 24'hFFFFFF));
    ingest_queue.push_back(vbdc_message(tid_b, 24'hFFFFFF));
    ingest_queue.push_back(vbdc_message(tid_c, 5000));
    wait_idle();
    tables.cfg.vbdc_limit = 24'd0;
    ingest_queue.push_back(vbdc_message(tid_b, 24'hFFFFFF));
    ingest_queue.push_back(vbdc_message(tid_c, 7));
    ingest_queue.push_back(vbdc_message(tid_c, 0));
    wait_idle();

    // Limit lowered from its maximum under full backlogs, each clip checked
    // to the byte, back to back on one terminal and on one row
    tid_a = Terminals;
    for (int tid = Terminals - 2; tid >= 0; tid -= 2) begin
      if (active_tid(tid) && active_tid(tid + 1)) begin
        tid_a = tid;
      end
    end
    tid_b = tid_a + 1;
    tid_c = Terminals;
    for (int tid = Terminals - 1; tid > tid_b; tid--) begin
      if (active_tid(tid)) begin
        tid_c = tid;
      end
    end
    if (tid_c >= Terminals) begin
      $fatal(1, "no active row and terminal for the clipping case");
    end
    tables.cfg.vbdc_limit = 24'hFFFFFF;
    repeat (2) begin
      ingest_queue.push_back(vbdc_message(tid_a, VbdcMax));
      ingest_queue.push_back(vbdc_message(tid_b, VbdcMax));
      ingest_queue.push_back(vbdc_message(tid_c, VbdcMax));
    end
    wait_idle();
    check(model[tid_a].backlog + model[tid_b].backlog + model[tid_c].backlog == 3 * VbdcMax,
          "backlogs not full");
    clip_log.delete();
    tables.cfg.vbdc_limit = 24'd1000;
    ingest_queue.push_back(vbdc_message(tid_a, VbdcMax));
    ingest_queue.push_back(vbdc_message(tid_a, 400));
    ingest_queue.push_back(vbdc_message(tid_b, 0));
    ingest_queue.push_back(vbdc_message(tid_a, 0));
    ingest_queue.push_back(vbdc_message(tid_b, VbdcMax));
    ingest_queue.push_back(vbdc_message(tid_c, VbdcMax));
    wait_idle();
    tables.cfg.vbdc_limit = 24'd0;
    ingest_queue.push_back(vbdc_message(tid_c, VbdcMax));
    ingest_queue.push_back(vbdc_message(tid_c, 1));
    wait_idle();
    expected_clips = '{
        2 * longint'(VbdcMax) - 1000,
        400,
        VbdcMax - 1000,
        VbdcMax,
        2 * longint'(VbdcMax) - 1000,
        longint'(VbdcMax) + 1000,
        1
    };
    check(clip_log == expected_clips, $sformatf("clipped amounts %p", clip_log));

    // Settlement past the clipped backlog stops at zero and clips nothing
    scan_queue.push_back('{tid: tid_t'(tid_a), settle_bytes: vbdc_t'(VbdcMax)});
    scan_queue.push_back('{tid: tid_t'(tid_b), settle_bytes: vbdc_t'(VbdcMax)});
    wait_idle();
    check(clip_log.size() == 7, "settlement reported clipped bytes");
    check(last_snap[tid_a].present && last_snap[tid_a].vbdc_bytes == '0,
          "settlement did not stop at zero");
    check(last_snap[tid_b].present && last_snap[tid_b].vbdc_bytes == '0,
          "settlement of the row partner did not stop at zero");
    tables.cfg.vbdc_limit = 24'd60000;

    // Scan requests among ingest and commands
    ingest_idle_pct = 10;
    command_idle_pct = 60;
    esn0_ready_pct = 70;
    push_random_ingest(600, 30000);
    repeat (30) push_random_command();
    wait_cycles(20);
    for (int tid = Terminals - 1; tid >= 0; tid--) begin
      scan_queue.push_back('{tid: tid_t'(tid), settle_bytes: vbdc_t'(settle_for(tid))});
    end
    snap_ready_pct = 60;
    wait_idle();

    // Random plans
    for (int unsigned round = 0; round < iterations; round++) begin
      ingest_idle_pct  = $urandom_range(30);
      command_idle_pct = $urandom_range(80);
      esn0_ready_pct   = 30 + $urandom_range(70);
      scan_idle_pct    = ($urandom_range(3) == 0) ? $urandom_range(30) : 0;
      if ($urandom_range(3) == 0) begin
        tables.cfg.rbdc_timeout = 8'($urandom_range(6));
      end
      if ($urandom_range(3) == 0) begin
        tables.cfg.vbdc_limit = 24'($urandom_range(200000));
      end
      push_random_ingest(500 + $urandom_range(1500), 30000);
      repeat ($urandom_range(30)) push_random_command();
      push_command(0, previous_tid);
      push_command(0, previous_tid ^ 1);
      wait_idle();
      run_plan(($urandom_range(1) == 0) ? 100 : 20 + $urandom_range(80), 1'b1);
      plan.current_sf = plan.current_sf + 24'($urandom_range(3));
      if (round == iterations / 2) begin
        // Reset in the middle of traffic
        push_random_ingest(400, 30000);
        repeat (10) push_random_command();
        wait_cycles($urandom_range(20, 200));
        apply_reset(3);
        for (int tid = 0; tid < Terminals; tid++) begin
          if ($urandom_range(99) < 70) begin
            push_command(1, tid, $urandom_range(5));
          end
        end
        ingest_queue.delete();
        wait_init();
      end
      wait_idle();
    end
    scan_idle_pct = 0;
    run_plan(100, 1'b0);
    wait_idle();

    // Summary
    check(scan_cycles_min >= 0, "no scan at full rate");
    check(
        codes_seen[RcOk] > 0 && codes_seen[RcRange] > 0 && codes_seen[RcTidBusy] > 0 &&
          codes_seen[RcTidAbsent] > 0,
        "a result code was never seen");
    check(same_tid_pairs > 100 && same_row_pairs > 100, "too few back-to-back pairs");
    check(clip_events > 10, "too few clip events");
    check(expired_snaps > 3 && live_snaps > 3, "too few RBDC timeouts");
    $display("sweep %0d cycles, full-rate burst %0d messages in %0d cycles", init_cycles,
             burst_measured, burst_cycles);
    $display("scan of %0d terminals %0d cycles from first request to last snapshot", Terminals,
             scan_cycles_min);
    $display("longest drain %0d cycles, responses OK %0d RANGE %0d BUSY %0d ABSENT %0d",
             drain_cycles_max, codes_seen[RcOk], codes_seen[RcRange], codes_seen[RcTidBusy],
             codes_seen[RcTidAbsent]);
    $display("ingest %0d, same tid %0d, same row %0d, row 2 apart %0d, row 3 apart %0d",
             ingest_taken, same_tid_pairs, same_row_pairs, gap2_row_pairs, gap3_row_pairs);
    $display("clips %0d, discards %0d, live %0d, expired %0d, hold stalls %0d, Es/N0 stalls %0d",
             clip_events, discard_events, live_snaps, expired_snaps, hold_stall_cycles,
             esn0_stall_cycles);
    $display("oc_term_tb: %0d passed, %0d failed", checks - failures, failures);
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
