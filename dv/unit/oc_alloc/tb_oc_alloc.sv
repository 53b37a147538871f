// =============================================================================
// tb_oc_alloc.sv : demand allocator unit testbench
// =============================================================================

module tb_oc_alloc
  import oc_pkg::*;
  import oc_alloc_pkg::*;
  import oc_alloc_tb_pkg::*;
#(
    parameter int unsigned Terminals = 256
);

  localparam int unsigned AddrW = $clog2(Terminals);
  localparam longint unsigned PlanTimeout = 1600 * Terminals;

  typedef enum int {
    AbortNone,
    AbortCompute,
    AbortScan,
    AbortCra
  } abort_e;

  typedef enum int {
    ResetNone,
    ResetScan,
    ResetCra
  } reset_e;

  typedef struct {
    int unsigned req_ready_percent;
    int unsigned dem_latency_min;
    int unsigned dem_latency_max;
    int unsigned dem_gap_percent;
    int unsigned place_latency_min;
    int unsigned place_latency_max;
    int unsigned place_ready_percent;
    int unsigned miss_percent;
    int unsigned full_percent;
    int unsigned edge_percent;
  } knobs_t;

  localparam knobs_t RandomKnobs = '{
      req_ready_percent: 70,
      dem_latency_min: 1,
      dem_latency_max: 8,
      dem_gap_percent: 20,
      place_latency_min: 1,
      place_latency_max: 6,
      place_ready_percent: 70,
      miss_percent: 15,
      full_percent: 10,
      edge_percent: 25
  };

  // ---------------------------------------------------------------------------
  // Clock, reset and unit under test
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  longint unsigned cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  oc_scan_if scan ();
  oc_burst_if burst ();
  oc_plan_ctrl_if plan ();
  oc_tables_if tables ();
  oc_event_if events ();

  assign tables.carrier_enable  = '0;
  assign tables.carrier_class   = '0;
  assign tables.modcod_esn0_req = '0;
  assign tables.modcod_payload  = '0;
  assign tables.modcod_recip    = '0;
  assign tables.group_guarantee = '0;
  assign tables.group_cap       = '0;
  assign tables.group_weight    = '0;
  assign tables.epoch           = '0;
  assign tables.cfg             = '0;

  oc_alloc #(
      .Terminals(Terminals)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .scan  (scan.alloc),
      .burst (burst.alloc),
      .plan  (plan.alloc),
      .tables(tables.user),
      .events(events.alloc)
  );

  bind oc_alloc oc_alloc_checker #(
      .Terminals(Terminals)
  ) u_checker (
      .clk            (clk),
      .rst_n          (rst_n),
      .compute        (plan.compute),
      .scan_done      (plan.scan_done),
      .cra_done       (plan.cra_done),
      .abort          (plan.abort),
      .done           (plan.done),
      .done_cra_only  (plan.done_cra_only),
      .scan_req_valid (scan.req_valid),
      .scan_req_ready (scan.req_ready),
      .scan_req       (scan.req),
      .dem_valid      (scan.dem_valid),
      .dem_ready      (scan.dem_ready),
      .dem            (scan.dem),
      .burst_req_valid(burst.req_valid),
      .burst_req_ready(burst.req_ready),
      .burst_req      (burst.req),
      .rsp_valid      (burst.rsp_valid),
      .rsp            (burst.rsp),
      .unplaced       (events.unplaced)
  );

  // ---------------------------------------------------------------------------
  // Shared state
  // ---------------------------------------------------------------------------
  demand_table demand;
  cra_model    model;
  knobs_t      knobs;
  int unsigned errors;
  int unsigned plans_passed;
  int unsigned plans_failed;

  function automatic string pad(string text);
    string padded = text;
    while (padded.len() < 40) padded = {padded, " "};
    return padded;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endfunction

  // Per-plan observations
  int unsigned     scan_requests;
  int unsigned     scan_records;
  int unsigned     burst_requests;
  int unsigned     seeded_requests;
  int unsigned     handbacks;
  int unsigned     unplaced_pulses;
  longint unsigned compute_cycle;
  longint unsigned scan_done_cycle;
  longint unsigned cra_done_cycle;
  longint unsigned done_cycle;
  longint unsigned last_record_cycle;
  longint unsigned first_burst_cycle;
  longint unsigned last_burst_cycle;
  longint unsigned rsp_cycle;
  tid_t            rsp_tid;
  int unsigned     same_turnaround_max;
  int unsigned     next_turnaround_sum;
  int unsigned     next_turnaround_count;
  bit              plan_active;
  bit              abort_seen;
  bit              done_seen;
  bit              done_cra_only;

  // ---------------------------------------------------------------------------
  // Terminal store and MODCOD stand-in
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned     tid;
    longint unsigned ready_at;
  } pending_t;

  pending_t dem_queue[$];
  int unsigned expected_req_tid;

  always @(posedge clk) begin
    bit next_valid;
    if (!rst_n) begin
      scan.req_ready <= 1'b0;
      scan.dem_valid <= 1'b0;
      scan.dem       <= '0;
      dem_queue.delete();
    end else begin
      if (scan.req_valid && scan.req_ready) begin
        if ($isunknown(scan.req)) begin
          fail("scan request unknown");
        end else begin
          if (scan.req.tid != tid_t'(expected_req_tid)) begin
            fail($sformatf("scan request tid %0d, expected %0d", scan.req.tid, expected_req_tid));
          end
          // Nothing grants VBDC yet, so every settlement is empty
          if (scan.req.settle_bytes != '0) begin
            fail($sformatf("tid %0d settles %0d bytes", scan.req.tid, scan.req.settle_bytes));
          end
        end
        dem_queue.push_back(
            '{tid: int'(scan.req.tid),
            ready_at: cycle + 64'(pick(knobs.dem_latency_min, knobs.dem_latency_max))});
        expected_req_tid--;
        scan_requests++;
      end
      scan.req_ready <= chance(knobs.req_ready_percent);

      next_valid = scan.dem_valid;
      if (scan.dem_valid && scan.dem_ready) begin
        void'(dem_queue.pop_front());
        scan_records++;
        last_record_cycle = cycle;
        next_valid = 1'b0;
      end
      if (!next_valid && dem_queue.size() != 0 && dem_queue[0].ready_at <= cycle && !chance(
              knobs.dem_gap_percent
          )) begin
        scan.dem <= demand.records[dem_queue[0].tid];
        next_valid = 1'b1;
      end
      scan.dem_valid <= next_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Placement responder
  // ---------------------------------------------------------------------------
  bit          full_class      [Terminals][NumClasses];
  bit          place_busy;
  int unsigned place_countdown;
  burst_rsp_t  place_rsp;
  int unsigned next_row;

  function automatic burst_rsp_t decide(burst_req_t req);
    burst_rsp_t  rsp;
    int unsigned span;
    int unsigned start;
    rsp = burst_rsp_t'({$urandom, $urandom});
    span = 1 << req.burst_class;
    rsp.fit = !full_class[AddrW'(req.tid)][req.burst_class] && !chance(knobs.miss_percent);
    if (rsp.fit) begin
      if (chance(knobs.edge_percent)) begin
        start = NumUnits - span;
      end else begin
        start = ((int'(req.target) + span - 1) / span) * span;
        if (start >= NumUnits) start = 0;
      end
      rsp.start       = unit_t'(start);
      rsp.covers_last = (start + span == NumUnits);
      // A terminal's later bursts get a random row back, which the unit must
      // ignore in favour of the one it holds.
      if (req.row_new) begin
        rsp.row = row_t'(next_row);
        next_row++;
      end
    end
    return rsp;
  endfunction

  function automatic void check_request(burst_req_t req);
    burst_req_t expected;
    burst_req_t seen;
    if (!model.expect_request(expected)) begin
      fail($sformatf("unexpected burst request for tid %0d", req.tid));
      return;
    end
    seen = req;
    // The row is only defined once the terminal has one
    if (expected.row_new) begin
      seen.row     = '0;
      expected.row = '0;
    end
    if (seen != expected) begin
      fail($sformatf(
           {
             "burst request tid %0d row %0d new %0b seed %0b class %0d modcod %0d",
             " target %0d, expected tid %0d row %0d new %0b seed %0b class %0d",
             " modcod %0d target %0d"
           },
           req.tid,
           req.row,
           req.row_new,
           req.seed_unit0,
           req.burst_class,
           req.modcod,
           req.target,
           expected.tid,
           expected.row,
           expected.row_new,
           expected.seed_unit0,
           expected.burst_class,
           expected.modcod,
           expected.target
           ));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      burst.req_ready <= 1'b0;
      burst.rsp_valid <= 1'b0;
      burst.rsp       <= '0;
      place_busy = 1'b0;
    end else begin
      burst.rsp_valid <= 1'b0;
      if (burst.rsp_valid) rsp_cycle = cycle;
      if (burst.req_valid && burst.req_ready) begin
        if (place_busy) fail("burst request taken while the placer is busy");
        check_request(burst.req);
        place_rsp = decide(burst.req);
        model.respond(burst.req.burst_class, place_rsp);
        if (!place_rsp.fit) handbacks++;
        if (burst.req.seed_unit0) seeded_requests++;
        if (burst_requests == 0) begin
          first_burst_cycle = cycle;
        end else if (burst.req.tid == rsp_tid) begin
          if (cycle - rsp_cycle > 64'(same_turnaround_max)) begin
            same_turnaround_max = int'(cycle - rsp_cycle);
          end
        end else begin
          next_turnaround_sum += int'(cycle - rsp_cycle);
          next_turnaround_count++;
        end
        last_burst_cycle = cycle;
        rsp_tid = burst.req.tid;
        burst_requests++;
        place_busy      = 1'b1;
        place_countdown = pick(knobs.place_latency_min, knobs.place_latency_max);
      end
      if (place_busy) begin
        if (place_countdown <= 1) begin
          burst.rsp_valid <= 1'b1;
          burst.rsp       <= place_rsp;
          place_busy = 1'b0;
        end else begin
          place_countdown--;
        end
      end
      burst.req_ready <= !place_busy && chance(knobs.place_ready_percent);
    end
  end

  // ---------------------------------------------------------------------------
  // Plan monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      plan_active = 1'b0;
    end else begin
      if (events.unplaced[CatCra]) unplaced_pulses++;
      if (events.unplaced[3:1] != '0) fail("unplaced burst counted for a pass that does not run");
      if (plan.compute) begin
        plan_active   = 1'b1;
        abort_seen    = plan.abort;
        compute_cycle = cycle;
      end else if (plan_active && plan.abort) begin
        abort_seen = 1'b1;
      end
      if (plan.scan_done) scan_done_cycle = cycle;
      if (plan.cra_done) cra_done_cycle = cycle;
      if (plan.done) begin
        done_seen     = 1'b1;
        done_cra_only = plan.done_cra_only;
        done_cycle    = cycle;
        plan_active   = 1'b0;
      end
    end
  end

  // Nothing is offered or taken while the unit is held in reset
  logic rst_n_past = 1'b1;

  always @(posedge clk) begin
    rst_n_past <= rst_n;
    if (!rst_n && !rst_n_past) begin
      if (scan.req_valid !== 1'b0 || scan.dem_ready !== 1'b0 || burst.req_valid !== 1'b0) begin
        fail("handshake active during reset");
      end
      if (plan.scan_done !== 1'b0 || plan.cra_done !== 1'b0 || plan.done !== 1'b0) begin
        fail("plan pulse during reset");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // List pointers
  // ---------------------------------------------------------------------------
  int next_shadow[NumLists][Terminals];

  always @(posedge clk) begin
    for (int list = 0; list < NumLists; list++) begin
      if (rst_n && u_dut.next_we[list]) begin
        next_shadow[list][u_dut.next_addr[list]] = int'(u_dut.next_wdata[list]);
      end
    end
  end

  function automatic bit is_member(int unsigned tid, int list);
    demand_t record = demand.records[tid];
    if (!record.present) return 0;
    if (list == int'(ListRbdc)) return record.n_rbdc != '0;
    if (list == int'(ListVbdc)) return record.vbdc_bytes != '0;
    return 1;
  endfunction

  function automatic void check_lists();
    for (int group = 0; group < NumGroups; group++) begin
      for (int list = 0; list < NumLists; list++) begin
        int unsigned members[$];
        for (int unsigned tid = 0; tid < Terminals; tid++) begin
          if (demand.records[tid].group == group_t'(group) && is_member(tid, list)) begin
            members.push_back(tid);
          end
        end
        if (u_dut.u_scan.list_used[group][list] != (members.size() != 0)) begin
          fail($sformatf("group %0d list %0d used flag wrong", group, list));
          continue;
        end
        if (members.size() == 0) continue;
        if (int'(u_dut.u_scan.list_head[group][list]) != int'(members[0])) begin
          fail($sformatf(
               "group %0d list %0d head %0d, expected %0d",
               group,
               list,
               u_dut.u_scan.list_head[group][list],
               members[0]
               ));
        end
        foreach (members[position]) begin
          int unsigned successor = members[(position+1)%members.size()];
          if (next_shadow[list][members[position]] != int'(successor)) begin
            fail($sformatf(
                 "group %0d list %0d tid %0d points to %0d, expected %0d",
                 group,
                 list,
                 members[position],
                 next_shadow[list][members[position]],
                 successor
                 ));
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Plan runs
  // ---------------------------------------------------------------------------
  int unsigned seeded_total;
  int unsigned handbacks_total;
  int unsigned unplaced_total;
  int unsigned cra_only_total;

  function automatic void new_plan_tables(load_e load);
    demand.fill(load);
    for (int unsigned tid = 0; tid < Terminals; tid++) begin
      for (int k = 0; k < NumClasses; k++) begin
        full_class[tid][k] = chance(knobs.full_percent);
      end
    end
  endfunction

  task automatic reset_unit(int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    model.reset();
  endtask

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic run_plan(string name, load_e load, sf_t target, abort_e abort_mode = AbortNone,
                          reset_e reset_mode = ResetNone);
    int unsigned     errors_before;
    bit              expect_cra_only;
    longint unsigned start_cycle;

    errors_before = errors;
    new_plan_tables(load);
    model.begin_plan(target);
    for (int list = 0; list < NumLists; list++) begin
      for (int unsigned tid = 0; tid < Terminals; tid++) next_shadow[list][tid] = -1;
    end
    scan_requests         = 0;
    scan_records          = 0;
    burst_requests        = 0;
    seeded_requests       = 0;
    handbacks             = 0;
    unplaced_pulses       = 0;
    same_turnaround_max   = 0;
    next_turnaround_sum   = 0;
    next_turnaround_count = 0;
    expected_req_tid      = Terminals - 1;
    done_seen             = 1'b0;
    next_row              = 0;

    plan.compute <= 1'b1;
    plan.target  <= target;
    plan.abort   <= (abort_mode == AbortCompute);
    @(posedge clk);
    plan.compute <= 1'b0;
    plan.abort   <= 1'b0;
    start_cycle = cycle;

    // Abort or reset in the middle of the plan
    if (abort_mode == AbortScan || reset_mode == ResetScan) begin
      wait_cycles(pick(1, Terminals));
    end
    if (abort_mode == AbortCra || reset_mode == ResetCra) begin
      while (!plan.scan_done && cycle - start_cycle < PlanTimeout) @(posedge clk);
      wait_cycles(pick(1, 40));
    end
    if (abort_mode == AbortScan || abort_mode == AbortCra) begin
      if (plan_active) begin
        plan.abort <= 1'b1;
        @(posedge clk);
        plan.abort <= 1'b0;
      end
    end
    if (reset_mode != ResetNone) begin
      reset_unit(pick(1, 4));
      $display("%s reset at cycle %0d, %0d burst requests before it", pad(name), cycle,
               burst_requests);
      if (errors == errors_before) plans_passed++;
      else plans_failed++;
      return;
    end

    while (!done_seen && cycle - start_cycle < PlanTimeout) @(posedge clk);
    expect_cra_only = abort_seen;

    // Plan checks
    if (!done_seen) fail("plan did not finish");
    if (scan_requests != Terminals || scan_records != Terminals) begin
      fail($sformatf("scan took %0d requests and %0d records", scan_requests, scan_records));
    end
    if (done_cra_only != expect_cra_only) begin
      fail($sformatf("done_cra_only %0b, expected %0b", done_cra_only, expect_cra_only));
    end
    if (!(compute_cycle < scan_done_cycle && scan_done_cycle < cra_done_cycle
          && cra_done_cycle < done_cycle)) begin
      fail("plan pulses out of order");
    end
    if (!model.finished()) fail("CRA pass ended with terminals left to serve");
    if (model.unplaced != unplaced_pulses) begin
      fail($sformatf("%0d unplaced pulses, expected %0d", unplaced_pulses, model.unplaced));
    end
    check_lists();
    model.end_plan(target, done_cra_only);

    seeded_total += seeded_requests;
    handbacks_total += handbacks;
    unplaced_total += unplaced_pulses;
    cra_only_total += done_cra_only;
    $display("%s scan %6d  cra %6d  bursts %5d  seeded %3d  misses %4d  unplaced %5d  %s", pad(name
             ), scan_done_cycle - compute_cycle, cra_done_cycle - scan_done_cycle, burst_requests,
             seeded_requests, handbacks, unplaced_pulses, done_cra_only ? "CRA-only" : "complete");
    if (errors == errors_before) plans_passed++;
    else plans_failed++;
    wait_cycles(pick(0, 3));
  endtask

  // Throughput with a pipeline that never stalls
  task automatic measure(load_e load, sf_t target, int unsigned place_latency);
    real scan_rate;
    real burst_interval;
    knobs = '{
        req_ready_percent: 100,
        dem_latency_min: 3,
        dem_latency_max: 3,
        dem_gap_percent: 0,
        place_latency_min: place_latency,
        place_latency_max: place_latency,
        place_ready_percent: 100,
        miss_percent: 0,
        full_percent: 0,
        edge_percent: 25
    };
    run_plan($sformatf("throughput, placer latency %0d", place_latency), load, target);
    scan_rate      = real'(last_record_cycle - compute_cycle) / Terminals;
    burst_interval = real'(last_burst_cycle - first_burst_cycle) / (burst_requests - 1);
    $display("  scan %0.3f cycles per tid to the last record, %0d cycles to scan_done", scan_rate,
             scan_done_cycle - compute_cycle);
    $display("  CRA pass %0.3f cycles per burst overall, %0.3f between requests",
             real'(cra_done_cycle - scan_done_cycle) / burst_requests, burst_interval);
    $display("  response to request %0d cycle within a terminal, %0.3f to the next terminal",
             same_turnaround_max, real'(next_turnaround_sum) / next_turnaround_count);

    // Budgets: two cycles per tid, and the next request taken in the cycle
    // of the response
    if (scan_rate > 2.05) fail($sformatf("scan takes %0.3f cycles per tid", scan_rate));
    if (same_turnaround_max > 0) begin
      fail($sformatf("next burst taken %0d cycles after the response", same_turnaround_max));
    end
    knobs = RandomKnobs;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned random_plans;
    sf_t         target;

    if (!$value$plusargs("plans=%d", random_plans)) random_plans = 8;
    demand       = new(Terminals);
    model        = new(Terminals, demand);
    knobs        = RandomKnobs;
    rst_n        = 1'b0;
    plan.compute = 1'b0;
    plan.target  = '0;
    plan.abort   = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    @(posedge clk);

    // Directed plans
    run_plan("first plan after reset", LoadMixed, 24'd100);
    run_plan("next target, all-entries edge bits", LoadMixed, 24'd101);
    run_plan("abort in the CRA pass", LoadMixed, 24'd102, AbortCra);
    run_plan("next target, CRA-entries edge bits", LoadMixed, 24'd103);
    run_plan("target gap, no seeding", LoadStarved, 24'd105);
    run_plan("abort in the scan", LoadMixed, 24'd106, AbortScan);
    run_plan("abort with compute", LoadMixed, 24'd107, AbortCompute);
    run_plan("empty table", LoadEmpty, 24'd108);
    knobs.miss_percent = 0;
    knobs.full_percent = 0;
    run_plan("long CRA spacing", LoadLong, 24'd109);
    knobs = RandomKnobs;
    knobs.miss_percent = 60;
    knobs.full_percent = 40;
    run_plan("starved placer", LoadStarved, 24'd110);
    knobs = RandomKnobs;
    run_plan("reset in the CRA pass", LoadMixed, 24'd111, AbortNone, ResetCra);
    run_plan("next target after reset, no seeding", LoadMixed, 24'd112);
    run_plan("reset in the scan", LoadMixed, 24'd113, AbortNone, ResetScan);
    run_plan("target 1 after reset, no seeding", LoadMixed, 24'd1);
    knobs.dem_latency_min   = 20;
    knobs.dem_latency_max   = 60;
    knobs.req_ready_percent = 100;
    run_plan("slow terminal store, window full", LoadMixed, 24'hFFFFFF);
    knobs = RandomKnobs;
    run_plan("target wraps to zero, seeded", LoadMixed, 24'd0);

    // Random plans
    target = 24'd1;
    for (int plan_index = 0; plan_index < int'(random_plans); plan_index++) begin
      load_e  load;
      abort_e abort_mode;
      load       = load_e'(pick(0, 4));
      abort_mode = chance(25) ? abort_e'(pick(1, 3)) : AbortNone;
      target     = target + (chance(80) ? 24'd1 : sf_t'(pick(2, 5)));
      run_plan($sformatf("random plan %0d", plan_index), load, target, abort_mode);
    end

    // Throughput
    measure(LoadMixed, target + 1, 4);
    measure(LoadDense, target + 2, 4);
    measure(LoadDense, target + 3, 1);

    $display("seeded requests %0d, class misses %0d, unplaced %0d, CRA-only plans %0d",
             seeded_total, handbacks_total, unplaced_total, cra_only_total);
    $display("tb_oc_alloc: %0d passed, %0d failed", plans_passed, plans_failed);
    if (plans_failed != 0 || errors != 0) $fatal(1, "tb_oc_alloc failed");
    $finish;
  end

  // Watchdog
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 10_000_000;
    wait (cycle > limit);
    $fatal(1, "watchdog at cycle %0d", cycle);
  end

endmodule
