// =============================================================================
// tb_oc_alloc.sv : demand allocator unit testbench
// =============================================================================

module tb_oc_alloc
  import oc_pkg::*;
  import oc_alloc_pkg::*;
  import oc_alloc_tb_pkg::*;
#(
    parameter int unsigned Terminals    = 256,
    parameter int unsigned PlaceLatency = 5
);

  localparam int unsigned AddrW = $clog2(Terminals);
  localparam longint unsigned PlanTimeout = 3200 * Terminals;

  typedef enum int {
    AbortNone,
    AbortCompute,
    AbortScan,
    AbortCra,
    AbortPass
  } abort_e;

  typedef enum int {
    ResetNone,
    ResetScan,
    ResetCra,
    ResetPasses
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
      place_latency_max: PlaceLatency + 3,
      place_ready_percent: 70,
      miss_percent: 15,
      full_percent: 10,
      edge_percent: 25
  };

  localparam knobs_t SteadyKnobs = '{
      req_ready_percent: 100,
      dem_latency_min: 3,
      dem_latency_max: 3,
      dem_gap_percent: 0,
      place_latency_min: PlaceLatency,
      place_latency_max: PlaceLatency,
      place_ready_percent: 100,
      miss_percent: 0,
      full_percent: 0,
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
      .Terminals(Terminals),
      .Probes   (1'b1)
  ) u_checker (
      .clk            (clk),
      .rst_n          (rst_n),
      .compute        (plan.compute),
      .scan_done      (plan.scan_done),
      .cra_done       (plan.cra_done),
      .abort          (plan.abort),
      .done           (plan.done),
      .done_cra_only  (plan.done_cra_only),
      .decision_parity(plan.decision_parity),
      .decision_emitted(plan.decision_emitted),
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
      .unplaced       (events.unplaced),
      .unplaced_bursts(events.unplaced_bursts),
      .pass           (u_pass.pass),
      .visit          (u_pass.visit),
      .visit_placed   (u_pass.visit_placed),
      .visit_unlinked (u_pass.visit_unlink),
      .full           (full),
      .cra_push       (u_cra.visit_push),
      .cra_push_skipped(u_cra.first_skipped),
      .cra_miss       (u_cra.miss),
      .cra_class      (u_cra.held_req.burst_class),
      .cra_blocked    (u_cra.entry.blocked),
      .cra_blocked_next(u_cra.entry_next.blocked),
      .pass_load_try  (u_pass.load_try),
      .pass_load_idle (u_pass.load_idle),
      .pass_met       (u_pass.ahead_outlook.met),
      .pass_candidates(u_pass.ahead_outlook.candidates),
      .pass_first     (u_pass.ahead_outlook.first)
  );

  // ---------------------------------------------------------------------------
  // Shared state
  // ---------------------------------------------------------------------------
  demand_table demand;
  plan_tables  plan_tabs;
  pass_model   model;
  knobs_t      knobs;
  int unsigned errors;
  int unsigned plans_passed;
  int unsigned plans_failed;
  bit          mismatch;

  function automatic string pad(string text);
    string padded = text;
    while (padded.len() < 44) padded = {padded, " "};
    return padded;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endfunction

  task automatic apply_tables();
    tables.carrier_enable = plan_tabs.enable;
    for (int c = 0; c < NumCarriers; c++) tables.carrier_class[c] = plan_tabs.carrier_class[c];
    for (int m = 0; m < NumModcods; m++) begin
      tables.modcod_esn0_req[m] = '0;
      tables.modcod_payload[m]  = payload_t'(plan_tabs.payload[m]);
      tables.modcod_recip[m]    = '0;
    end
    for (int g = 0; g < NumGroups; g++) begin
      tables.group_weight[g]    = WeightW'(plan_tabs.weight[g]);
      tables.group_guarantee[g] = SlotCountW'(plan_tabs.guarantee[g]);
      tables.group_cap[g]       = SlotCountW'(plan_tabs.cap[g]);
    end
    tables.epoch       = '0;
    tables.cfg         = '0;
    tables.cfg.fca_max = burst_count_t'(plan_tabs.fca_max);
  endtask

  // Per-plan observations
  int unsigned     scan_requests;
  int unsigned     scan_records;
  int unsigned     burst_requests;
  int unsigned     pass_requests;
  int unsigned     seeded_requests;
  int unsigned     handbacks;
  int unsigned     unplaced_seen       [4];
  int unsigned     visits;
  int unsigned     placing_visits;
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
  bit              plan_active;
  bit              abort_seen;
  bit              done_seen;
  bit              done_cra_only;

  // Plan writer stand-in
  typedef enum int {
    DecideRandom,
    DecideEmit,
    DecideDrop
  } decide_e;

  decide_e         decide_mode       = DecideRandom;
  int unsigned     decide_delay_min  = 1;
  int unsigned     decide_delay_max  = 6;
  int unsigned     drop_percent      = 25;
  bit              decision_pending  = 1'b0;
  bit              decision_emit;
  longint unsigned decision_due;
  longint unsigned decision_cycle;
  int unsigned     decisions_late    = 0;
  int unsigned     decisions_dropped = 0;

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
          if (decision_pending) begin
            fail($sformatf("scan request for tid %0d before the previous plan was decided",
                           scan.req.tid));
          end
          if (scan.req.tid != tid_t'(expected_req_tid)) begin
            fail($sformatf("scan request tid %0d, expected %0d", scan.req.tid, expected_req_tid));
          end
          if (int'(scan.req.settle_bytes) != int'(model.settle_bytes(scan.req.tid))) begin
            fail($sformatf(
                 "tid %0d settles %0d bytes, expected %0d",
                 scan.req.tid,
                 scan.req.settle_bytes,
                 model.settle_bytes(
                     scan.req.tid
                 )
                 ));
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
  // Holds the occupancy count of each class, so a full class never fits, and
  // a fixed set of terminal and class pairs whose timeline never fits. It
  // answers a set number of cycles after it takes a request, PlaceLatency in
  // the steady cases as the placer does, and takes the next request in the
  // response cycle.
  bit          timeline_full   [ Terminals] [NumClasses];
  int unsigned class_free      [NumClasses];
  bit          place_busy;
  bit          place_optional;
  class_t      place_rsp_class;
  int unsigned place_countdown;
  burst_rsp_t  place_rsp;

  // Free slots as the placer reports them, from the response on
  int unsigned free_reported   [NumClasses];
  int unsigned skipped_full;
  int unsigned searched_full;
  int unsigned next_row;

  // Requests and placements per terminal and category
  int unsigned tid_requests    [ Terminals] [         4];
  int unsigned tid_placed      [ Terminals] [         4];
  int unsigned tid_bytes       [ Terminals];
  int unsigned class_requests  [NumClasses];
  int unsigned weighted_groups [         $];

  function automatic void clear_counts();
    foreach (tid_requests[tid, category]) begin
      tid_requests[tid][category] = 0;
      tid_placed[tid][category]   = 0;
    end
    foreach (tid_bytes[tid]) tid_bytes[tid] = 0;
    foreach (class_requests[k]) class_requests[k] = 0;
    weighted_groups.delete();
  endfunction

  function automatic burst_rsp_t decide(burst_req_t req);
    burst_rsp_t  rsp;
    int unsigned span;
    int unsigned start;
    rsp = burst_rsp_t'({$urandom, $urandom});
    span = 1 << req.burst_class;
    rsp.fit = class_free[req.burst_class] != 0 && !timeline_full[AddrW'(req.tid)][req.burst_class]
        && !chance(knobs.miss_percent);
    if (rsp.fit) begin
      class_free[req.burst_class]--;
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

  // Returns 1 for a request that the model marked optional, which it does
  // not wait on. An optional request that the unit skipped is dropped.
  function automatic bit check_request(burst_req_t req);
    burst_req_t expected;
    burst_req_t seen;
    bit         optional;
    if (mismatch) return 0;
    forever begin
      if (!model.expected.try_get(expected)) begin
        fail($sformatf("unexpected burst request for tid %0d category %0d", req.tid, req.category));
        mismatch = 1;
        return 0;
      end
      optional = model.optional.pop_front();
      seen = req;
      // The row is only defined once the terminal has one
      if (expected.row_new) begin
        seen.row     = '0;
        expected.row = '0;
      end
      if (seen == expected || !optional) break;
      skipped_full++;
    end
    if (optional) searched_full++;
    if (seen != expected) begin
      fail($sformatf(
           {
             "burst request tid %0d row %0d new %0b seed %0b class %0d modcod %0d",
             " category %0d target %0d bytes %0d, expected tid %0d row %0d new %0b",
             " seed %0b class %0d modcod %0d category %0d target %0d bytes %0d"
           },
           req.tid,
           req.row,
           req.row_new,
           req.seed_unit0,
           req.burst_class,
           req.modcod,
           req.category,
           req.target,
           req.vbdc_bytes,
           expected.tid,
           expected.row,
           expected.row_new,
           expected.seed_unit0,
           expected.burst_class,
           expected.modcod,
           expected.category,
           expected.target,
           expected.vbdc_bytes
           ));
      mismatch = 1;
    end
    return optional;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      burst.req_ready <= 1'b0;
      burst.rsp_valid <= 1'b0;
      burst.rsp       <= '0;
      burst.free      <= '0;
      place_busy = 1'b0;
    end else begin
      burst.rsp_valid <= 1'b0;
      if (burst.rsp_valid) rsp_cycle = cycle;
      if (burst.req_valid && burst.req_ready) begin
        if (place_busy) fail("burst request taken while the placer is busy");
        place_optional = check_request(burst.req);
        place_rsp = decide(burst.req);
        place_rsp_class = burst.req.burst_class;
        if (!place_rsp.fit) handbacks++;
        tid_requests[AddrW'(burst.req.tid)][burst.req.category]++;
        class_requests[burst.req.burst_class]++;
        if (place_rsp.fit) begin
          tid_placed[AddrW'(burst.req.tid)][burst.req.category]++;
          if (burst.req.category == CatVbdc) begin
            tid_bytes[AddrW'(burst.req.tid)] += int'(burst.req.vbdc_bytes);
          end
          if (u_dut.pass == PassRbdcWeighted) begin
            weighted_groups.push_back(int'(demand.records[AddrW'(burst.req.tid)].group));
          end
        end
        if (burst.req.seed_unit0) seeded_requests++;
        if (burst.req.category != CatCra) pass_requests++;
        if (burst_requests == 0) begin
          first_burst_cycle = cycle;
        end else if (burst.req.tid == rsp_tid && burst.req.category == CatCra) begin
          if (cycle - rsp_cycle > 64'(same_turnaround_max)) begin
            same_turnaround_max = int'(cycle - rsp_cycle);
          end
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
          if (place_rsp.fit) free_reported[place_rsp_class]--;
          // The model needs the answer before the next clock edge, where the
          // unit may already present the request that depends on it.
          if (!place_optional) void'(model.responses.try_put(place_rsp));
        end else begin
          place_countdown--;
        end
      end
      burst.req_ready <= !place_busy && chance(knobs.place_ready_percent);
      for (int k = 0; k < NumClasses; k++) burst.free[k] <= (free_reported[k] != 0);
    end
  end

  // A class is skipped only while the unit holds it as full, so at every
  // point where the unit may skip one, a full class has no free slot.
  always @(posedge clk) begin
    if (rst_n && (u_dut.u_cra.visit_push || u_dut.u_cra.miss || u_dut.u_pass.load_try
                  || u_dut.u_pass.load_idle)) begin
      for (int k = 0; k < NumClasses; k++) begin
        if (u_dut.full[k] && free_reported[k] != 0) begin
          fail($sformatf("class %0d held full with %0d free slots", k, free_reported[k]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Plan monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      plan_active = 1'b0;
    end else begin
      for (int category = 0; category < 4; category++) begin
        if (events.unplaced[category]) unplaced_seen[category] += events.unplaced_bursts;
      end
      if (u_dut.u_pass.visit) begin
        visits++;
        if (u_dut.u_pass.visit_placed) placing_visits++;
      end
      if (plan.compute) begin
        plan_active   = 1'b1;
        abort_seen    = plan.abort;
        compute_cycle = cycle;
      end else if (plan_active && plan.abort && !plan.done) begin
        abort_seen = 1'b1;
      end
      if (plan.scan_done) begin
        scan_done_cycle = cycle;
        check_lists();
      end
      if (plan.cra_done) cra_done_cycle = cycle;
      if (plan.done) begin
        done_seen     = 1'b1;
        done_cra_only = plan.done_cra_only;
        done_cycle    = cycle;
        plan_active   = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Plan writer stand-in
  // ---------------------------------------------------------------------------
  // Every finished plan is decided as emitted or dropped after a delay. The
  // kind and delay are taken when the plan finishes, and a decision that
  // comes after the next compute makes that scan wait.
  always @(posedge clk) begin
    if (!rst_n) begin
      plan.decision_parity  <= 1'b0;
      plan.decision_emitted <= 1'b0;
      decision_pending = 1'b0;
    end else if (plan.done) begin
      decision_pending = 1'b1;
      decision_due     = cycle + 64'(pick(decide_delay_min, decide_delay_max));
      case (decide_mode)
        DecideEmit: decision_emit = 1'b1;
        DecideDrop: decision_emit = 1'b0;
        default:    decision_emit = !chance(drop_percent);
      endcase
    end else if (decision_pending && cycle >= decision_due) begin
      plan.decision_parity  <= !plan.decision_parity;
      plan.decision_emitted <= decision_emit;
      model.prev_emitted = decision_emit;
      decision_pending   = 1'b0;
      decision_cycle     = cycle;
      if (plan_active) decisions_late++;
      if (!decision_emit) decisions_dropped++;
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
  // List pointers after the scan
  // ---------------------------------------------------------------------------
  int next_shadow[NumLists][Terminals];

  always @(posedge clk) begin
    for (int list = 0; list < NumLists; list++) begin
      if (rst_n && u_dut.next_en[list] && u_dut.next_we[list]) begin
        next_shadow[list][u_dut.next_addr[list]] = int'(u_dut.next_wdata[list]);
      end
    end
  end

  function automatic void check_lists();
    for (int group = 0; group < NumGroups; group++) begin
      for (int list = 0; list < NumLists; list++) begin
        int unsigned members[$];
        for (int unsigned tid = 0; tid < Terminals; tid++) begin
          if (demand.records[tid].group == group_t'(group) && model.is_member(tid, list)) begin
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

  // Kept round-robin state after a plan
  function automatic void check_kept_state(string name);
    for (int list = 0; list < NumLists; list++) begin
      if (int'(u_dut.u_drr.starts_kept[list]) != int'(model.start_group[list])) begin
        fail($sformatf(
             "%s: list %0d start group %0d, expected %0d",
             name,
             list,
             u_dut.u_drr.starts_kept[list],
             model.start_group[list]
             ));
      end
      for (int group = 0; group < NumGroups; group++) begin
        if (int'(u_dut.u_drr.pointers[list][group]) != int'(model.pointer[list][group])) begin
          fail($sformatf(
               "%s: list %0d group %0d pointer %0d, expected %0d",
               name,
               list,
               group,
               u_dut.u_drr.pointers[list][group],
               model.pointer[list][group]
               ));
        end
        if (int'(u_dut.u_drr.deficits_kept[list][group]) != int'(model.deficit[list][group])) begin
          fail($sformatf(
               "%s: list %0d group %0d deficit %0d, expected %0d",
               name,
               list,
               group,
               u_dut.u_drr.deficits_kept[list][group],
               model.deficit[list][group]
               ));
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Plan runs
  // ---------------------------------------------------------------------------
  int unsigned seeded_total;
  int unsigned handbacks_total;
  int unsigned unplaced_total   [4];
  int unsigned cra_only_total;
  int unsigned pass_requests_total;
  int unsigned granted_total;

  function automatic void new_timelines();
    for (int unsigned tid = 0; tid < Terminals; tid++) begin
      for (int k = 0; k < NumClasses; k++) begin
        timeline_full[tid][k] = chance(knobs.full_percent);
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

  // A cancelled model unwinds at once, and must be gone before the next plan
  task automatic stop_model();
    model.cancel();
    while (model.running) @(posedge clk);
  endtask

  task automatic pulse_abort();
    if (!done_seen) begin
      plan.abort <= 1'b1;
      @(posedge clk);
      plan.abort <= 1'b0;
    end
  endtask

  // Plans run in one process of their own, because Verilator copies a task
  // into every place that calls it.
  typedef struct {
    string  name;
    sf_t    target;
    abort_e abort_mode;
    reset_e reset_mode;
    pass_e  abort_pass;
  } plan_request_t;

  plan_request_t request;
  bit            request_pending = 1'b0;

  task automatic run_plan(string name, sf_t target, abort_e abort_mode = AbortNone,
                          reset_e reset_mode = ResetNone, pass_e abort_pass = PassIdle);
    request         = '{name, target, abort_mode, reset_mode, abort_pass};
    request_pending = 1'b1;
    wait (!request_pending);
  endtask

  initial begin
    forever begin
      wait (request_pending);
      execute_plan(request.name, request.target, request.abort_mode, request.reset_mode,
                   request.abort_pass);
      request_pending = 1'b0;
    end
  end

  // Runs one plan on the demand and tables as they stand
  task automatic execute_plan(string name, sf_t target, abort_e abort_mode, reset_e reset_mode,
                              pass_e abort_pass);
    int unsigned     errors_before;
    bit              expect_cra_only;
    longint unsigned start_cycle;

    errors_before = errors;
    apply_tables();
    model.begin_plan(target);
    for (int k = 0; k < NumClasses; k++) begin
      class_free[k]    = plan_tabs.slots(k);
      free_reported[k] = plan_tabs.slots(k);
    end
    for (int list = 0; list < NumLists; list++) begin
      for (int unsigned tid = 0; tid < Terminals; tid++) next_shadow[list][tid] = -1;
    end
    scan_requests       = 0;
    scan_records        = 0;
    burst_requests      = 0;
    pass_requests       = 0;
    seeded_requests     = 0;
    handbacks           = 0;
    visits              = 0;
    placing_visits      = 0;
    same_turnaround_max = 0;
    foreach (unplaced_seen[category]) unplaced_seen[category] = 0;
    expected_req_tid = Terminals - 1;
    done_seen        = 1'b0;
    next_row         = 0;
    mismatch         = 1'b0;

    fork
      model.run();
    join_none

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
    if (abort_mode == AbortPass || reset_mode == ResetPasses) begin
      while (u_dut.pass != abort_pass && !done_seen && cycle - start_cycle < PlanTimeout) begin
        @(posedge clk);
      end
      for (int delay = pick(0, 30); delay > 0 && u_dut.pass == abort_pass; delay--) begin
        @(posedge clk);
      end
    end
    if (abort_mode inside {AbortScan, AbortCra, AbortPass}) pulse_abort();
    if (reset_mode != ResetNone) begin
      reset_unit(pick(1, 4));
      stop_model();
      $display("%s reset at cycle %0d, %0d burst requests before it", pad(name), cycle,
               burst_requests);
      if (errors == errors_before) plans_passed++;
      else plans_failed++;
      return;
    end

    while (!done_seen && cycle - start_cycle < PlanTimeout) @(posedge clk);
    expect_cra_only = abort_seen;
    @(posedge clk);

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
    if (unplaced_seen[CatCra] != model.unplaced[CatCra]) begin
      fail($sformatf(
           "%0d unplaced CRA bursts, expected %0d", unplaced_seen[CatCra], model.unplaced[CatCra]));
    end
    if (done_cra_only) begin
      stop_model();
    end else if (!mismatch) begin
      if (!model.finished || model.required_left() != 0) begin
        fail("plan finished while the model still expects bursts");
      end
      for (int category = CatRbdc; category <= CatFca; category++) begin
        if (unplaced_seen[category] != model.unplaced[category]) begin
          fail($sformatf(
               "%0d unplaced bursts of category %0d, expected %0d",
               unplaced_seen[category],
               category,
               model.unplaced[category]
               ));
        end
      end
      for (int group = 0; group < NumGroups; group++) begin
        if (int'(u_dut.u_drr.totals[group]) != int'(model.totals[group])) begin
          fail($sformatf(
               "group %0d total %0d, expected %0d",
               group,
               u_dut.u_drr.totals[group],
               model.totals[group]
               ));
        end
      end
    end
    model.end_plan(target, done_cra_only);
    check_kept_state(name);

    seeded_total += seeded_requests;
    handbacks_total += handbacks;
    foreach (unplaced_total[category]) unplaced_total[category] += unplaced_seen[category];
    cra_only_total += done_cra_only;
    pass_requests_total += pass_requests;
    if (!done_cra_only) granted_total += model.granted_bytes;
    $display("%s scan %5d cra %6d passes %6d bursts %5d visits %5d unplaced %4d %4d %4d %4d %s",
             pad(name), scan_done_cycle - compute_cycle, cra_done_cycle - scan_done_cycle,
             done_cycle - cra_done_cycle, burst_requests, visits, unplaced_seen[CatCra],
             unplaced_seen[CatRbdc], unplaced_seen[CatVbdc], unplaced_seen[CatFca],
             done_cra_only ? "CRA-only" : "complete");
    if (errors == errors_before) plans_passed++;
    else plans_failed++;
    wait_cycles(pick(0, 3));
  endtask

  // ---------------------------------------------------------------------------
  // Case helpers
  // ---------------------------------------------------------------------------
  longint unsigned pass_cycles   [NumStages];
  pass_e           pass_at_abort;

  always @(posedge clk) begin
    if (rst_n && u_dut.pass inside {[PassRbdcGuarantee : PassFca]}) begin
      pass_cycles[int'(u_dut.pass)-int'(PassRbdcGuarantee)]++;
    end
    if (plan.abort) pass_at_abort = u_dut.pass;
  end

  function automatic void clear_pass_cycles();
    foreach (pass_cycles[stage]) pass_cycles[stage] = 0;
  endfunction

  function automatic void random_tables(int unsigned capacity);
    plan_tabs.clear();
    plan_tabs.random_carriers(capacity);
    plan_tabs.random_groups(8, 20, 80);
    plan_tabs.random_payloads();
    plan_tabs.fca_max = pick(0, 4);
  endfunction

  // Every carrier of one class, with the given number of slots in total
  function automatic void one_class_tables(int unsigned burst_class, int unsigned capacity);
    plan_tabs.clear();
    for (int c = 0; c < NumCarriers; c++) begin
      plan_tabs.carrier_class[c] = class_t'(burst_class);
      if (plan_tabs.total_slots() + (NumUnits >> burst_class) <= capacity) begin
        plan_tabs.enable[c] = 1'b1;
      end
    end
    plan_tabs.random_payloads();
  endfunction

  function automatic void expect_true(bit condition, string message);
    if (!condition) fail(message);
  endfunction

  task automatic finish_case(string name, int unsigned errors_before);
    if (errors != errors_before) $display("%s FAILED", pad(name));
  endtask

  // ---------------------------------------------------------------------------
  // Group limits
  // ---------------------------------------------------------------------------
  // Group 0 has weight 0, group 1 a cap below its guarantee, group 2 a
  // guarantee its CRA already meets, and group 3 takes the rest.
  task automatic case_group_limits(sf_t target);
    int unsigned errors_before = errors;
    knobs = SteadyKnobs;
    one_class_tables(3, 2000);
    plan_tabs.fca_max      = 2;
    plan_tabs.weight       = '{default: 1};
    plan_tabs.guarantee    = '{default: 0};
    plan_tabs.cap          = '{default: 0};
    plan_tabs.weight[0]    = 0;
    plan_tabs.guarantee[0] = 6;
    plan_tabs.cap[0]       = 200;
    plan_tabs.weight[1]    = 4;
    plan_tabs.guarantee[1] = 30;
    plan_tabs.cap[1]       = 8;
    plan_tabs.weight[2]    = 2;
    plan_tabs.guarantee[2] = 10;
    plan_tabs.cap[2]       = 200;
    plan_tabs.weight[3]    = 3;
    plan_tabs.guarantee[3] = 4;
    plan_tabs.cap[3]       = 200;
    demand.clear();
    for (int unsigned tid = 0; tid < 80; tid++) begin
      int unsigned group = tid % 4;
      demand.set(tid, group, 3, (group == 2) ? 3 : 0, 4, (tid % 8 == 0) ? 2000 : 0);
    end
    new_timelines();
    run_plan("group limits", target);
    expect_true(!done_cra_only, "group limits: plan not complete");
    expect_true(model.totals[0] == 6, $sformatf(
                "weight-0 group total %0d, expected 6", model.totals[0]));
    expect_true(
        model.stage_visits[StageRbdcWeighted][0] == 0
                && model.stage_visits[StageVbdcWeighted][0] == 0
                && model.stage_visits[StageFca][0] == 0,
        "weight-0 group visited");
    expect_true(model.totals[1] == 8, $sformatf(
                "capped group total %0d, expected 8", model.totals[1]));
    expect_true(
        model.stage_visits[StageRbdcGuarantee][2] == 0
                && model.stage_visits[StageVbdcGuarantee][2] == 0,
        "group whose CRA meets its guarantee visited in a guarantee pass");
    expect_true(model.stage_visits[StageRbdcWeighted][2] != 0,
                "group whose CRA meets its guarantee missing from the weighted pass");
    expect_true(model.totals[3] == 20 * 4 + 20 * 2 + 3 * 0, $sformatf(
                "open group total %0d, expected 120", model.totals[3]));
    finish_case("group limits", errors_before);
  endtask

  // ---------------------------------------------------------------------------
  // Every class full
  // ---------------------------------------------------------------------------
  task automatic case_all_full(sf_t target);
    int unsigned errors_before = errors;
    knobs = SteadyKnobs;
    plan_tabs.clear();
    plan_tabs.enable[0]        = 1'b1;
    plan_tabs.carrier_class[0] = 3'd5;
    plan_tabs.enable[1]        = 1'b1;
    plan_tabs.carrier_class[1] = 3'd4;
    plan_tabs.random_payloads();
    plan_tabs.fca_max = 3;
    for (int g = 0; g < NumGroups; g++) begin
      plan_tabs.weight[g]    = 1 + g % 4;
      plan_tabs.guarantee[g] = 12;
      plan_tabs.cap[g]       = 100;
    end
    demand.clear();
    for (int unsigned tid = 0; tid < 120; tid++) begin
      demand.set(tid, tid % 6, 4, 0, 3, 3000);
      demand.records[tid].usable[5] = 1'b1;
    end
    new_timelines();
    run_plan("every class full", target);
    expect_true(!done_cra_only, "every class full: plan not complete");
    expect_true(model.all_full(), "every class full: the model left free slots");
    expect_true(u_dut.full == '1, "every class full: the unit left free slots");
    expect_true(unplaced_seen[CatRbdc] != 0, "every class full: no unplaced RBDC burst");
    expect_true(model.stage_requests[StageFca] == 0, "every class full: FCA requests");
    finish_case("every class full", errors_before);
  endtask

  // ---------------------------------------------------------------------------
  // Persistence
  // ---------------------------------------------------------------------------
  // Fixed demand larger than the caps, so every list is only partly served
  // and its pointer moves on. Groups 0 to 2 have little RBDC demand, which
  // leaves their guarantee to the VBDC pass.
  function automatic void persistence_setup(int unsigned fca_max);
    one_class_tables(2, 3000);
    plan_tabs.fca_max = fca_max;
    for (int g = 0; g < NumGroups; g++) begin
      plan_tabs.weight[g]    = (g < 6) ? 1 + g : 0;
      plan_tabs.guarantee[g] = 8;
      plan_tabs.cap[g]       = 30 + g;
    end
    demand.clear();
    for (int unsigned tid = 0; tid < Terminals; tid += 2) begin
      int unsigned group = (tid / 2) % 6;
      int unsigned rbdc = (group >= 3) ? 1 + tid % 3 : ((tid / 12 < 2) ? 2 : 0);
      demand.set(tid, group, 2, 0, rbdc, (tid % 4 == 0) ? 6000 : 0);
    end
  endfunction

  task automatic case_pointers(sf_t target);
    int unsigned errors_before = errors;
    int unsigned moved = 0;
    knobs = SteadyKnobs;
    persistence_setup(2);
    new_timelines();
    run_plan("pointers, first plan", target);
    foreach (model.pointer[list, group]) if (model.pointer[list][group] != 0) moved++;
    expect_true(moved != 0, "pointers: no pointer moved");
    run_plan("pointers, second plan", target + 1);
    run_plan("pointers, third plan", target + 2);
    finish_case("pointers", errors_before);
  endtask

  task automatic case_abort_in_passes(sf_t target);
    sf_t next = target;
    for (int index = PassRbdcGuarantee; index <= PassFca; index++) begin
      pass_e       pass = pass_e'(index);
      int unsigned errors_before = errors;
      string       name = $sformatf("abort in %s", pass.name());
      knobs = RandomKnobs;
      knobs.miss_percent = 5;
      knobs.full_percent = 5;
      persistence_setup(3);
      new_timelines();
      run_plan({name, ", before"}, next);
      run_plan(name, next + 1, AbortPass, ResetNone, pass);
      expect_true(done_cra_only, {name, ": plan not CRA-only"});
      $display("  abort taken in %s", pass_at_abort.name());
      run_plan({name, ", after"}, next + 2);
      next += 3;
      finish_case(name, errors_before);
    end
  endtask

  // Weights above the caps leave deficits that carry into the next plans
  task automatic case_deficits(sf_t target);
    int unsigned errors_before = errors;
    int unsigned left = 0;
    knobs = SteadyKnobs;
    one_class_tables(1, 3000);
    plan_tabs.fca_max = 4;
    for (int g = 0; g < NumGroups; g++) begin
      plan_tabs.weight[g]    = (g < 8) ? 3 + 7 * g : 0;
      plan_tabs.guarantee[g] = 0;
      plan_tabs.cap[g]       = 2 + g;
    end
    demand.clear();
    for (int unsigned tid = 0; tid < 160; tid++) demand.set(tid, tid % 8, 1, 0, 6, 5000);
    new_timelines();
    for (int index = 0; index < 3; index++) begin
      run_plan($sformatf("deficits, plan %0d", index), target + sf_t'(index));
    end
    foreach (model.deficit[list, group]) left += model.deficit[list][group];
    expect_true(left != 0, "deficits: none kept");
    finish_case("deficits", errors_before);
  endtask

  // A group held at its cap keeps weight minus one unit each plan, so after
  // enough plans its raised deficit stops at the top of the field and the
  // one placement leaves one unit less.
  task automatic case_deficit_limit(sf_t target);
    int unsigned errors_before = errors;
    int unsigned plans;
    knobs = SteadyKnobs;
    one_class_tables(2, 400);
    plan_tabs.fca_max      = 0;
    plan_tabs.weight[0]    = 255;
    plan_tabs.guarantee[0] = 0;
    plan_tabs.cap[0]       = 1;
    demand.clear();
    demand.set(0, 0, 2, 0, 200, 0);
    new_timelines();
    plans = (DeficitMax + 253) / 254 + 1;
    for (int unsigned index = 0; index < plans; index++) begin
      run_plan($sformatf("deficit limit, plan %0d", index), target + sf_t'(index));
    end
    expect_true(model.deficit[ListRbdcIndex][0] == DeficitMax - 1, $sformatf(
                "deficit limit: %0d kept", model.deficit[ListRbdcIndex][0]));
    finish_case("deficit limit", errors_before);
  endtask

  // ---------------------------------------------------------------------------
  // Short lists
  // ---------------------------------------------------------------------------
  // Lists of one and two members, where the member fetched ahead of a visit
  // is the next one round the list. Each terminal must get exactly its
  // demand, which a stale entry fetched before a writeback would exceed.
  task automatic case_short_lists(sf_t target, int unsigned latency);
    int unsigned errors_before = errors;
    string       name = $sformatf("short lists, placer latency %0d", latency);
    knobs = SteadyKnobs;
    knobs.place_latency_min = latency;
    knobs.place_latency_max = latency;
    reset_unit(2);
    one_class_tables(1, 2000);
    plan_tabs.fca_max = 2;
    foreach (plan_tabs.weight[g]) begin
      plan_tabs.weight[g]    = 1;
      plan_tabs.guarantee[g] = 10;
      plan_tabs.cap[g]       = 100;
    end
    plan_tabs.guarantee[7] = 0;
    plan_tabs.weight[9]    = 2;
    plan_tabs.guarantee[9] = 0;
    demand.clear();
    demand.set(205, 3, 1, 0, 2, 0);
    demand.set(40, 4, 1, 0, 2, 0);
    demand.set(90, 4, 1, 0, 3, 0);
    demand.set(150, 7, 1, 0, 3, 0);
    demand.set(60, 8, 1, 0, 0, 2500);
    demand.set(70, 9, 1, 0, 2, 0);
    demand.set(71, 9, 1, 0, 1, 0);
    new_timelines();
    clear_counts();
    run_plan(name, target);
    expect_true(!done_cra_only, {name, ": plan not complete"});
    foreach (demand.records[tid]) begin
      if (!demand.records[tid].present) continue;
      expect_true(tid_placed[tid][CatRbdc] == int'(demand.records[tid].n_rbdc), $sformatf(
                  "%s: tid %0d placed %0d RBDC bursts, expected %0d",
                  name,
                  tid,
                  tid_placed[tid][CatRbdc],
                  demand.records[tid].n_rbdc
                  ));
      expect_true(tid_requests[tid][CatRbdc] == tid_placed[tid][CatRbdc], $sformatf(
                  "%s: tid %0d made %0d RBDC requests", name, tid, tid_requests[tid][CatRbdc]));
      expect_true(
          tid_placed[tid][CatFca] == 2, $sformatf(
          "%s: tid %0d placed %0d FCA bursts, expected 2", name, tid, tid_placed[tid][CatFca]));
    end
    expect_true(tid_bytes[60] == 2500, $sformatf(
                "%s: tid 60 granted %0d VBDC bytes, expected 2500", name, tid_bytes[60]));
    expect_true(
        model.totals[3] == 4 && model.totals[4] == 9 && model.totals[7] == 5
                && model.totals[9] == 7,
        $sformatf(
        "%s: group totals %0d %0d %0d %0d, expected 4 9 5 7",
        name,
        model.totals[3],
        model.totals[4],
        model.totals[7],
        model.totals[9]
        ));
    finish_case(name, errors_before);
  endtask

  // ---------------------------------------------------------------------------
  // Group state after a response
  // ---------------------------------------------------------------------------
  // Each group is one placement short of a limit when its pass begins, so a
  // visit decided from the state before the response would place one more.
  //   group 0  cap 6, guarantee 10, CRA 5
  //   group 1  cap 6, weight 2, CRA 5
  //   group 2  guarantee 3, weight 0, CRA 2
  //   groups 3 and 4  weight 1, so the weighted pass alternates them
  //   group 6  guarantee only, on a class-4 carrier then a class-5 one
  task automatic case_group_state(sf_t target, int unsigned latency);
    int unsigned errors_before = errors;
    string       name = $sformatf("group state, placer latency %0d", latency);
    int unsigned previous;
    int unsigned alternations;
    knobs = SteadyKnobs;
    knobs.place_latency_min = latency;
    knobs.place_latency_max = latency;
    reset_unit(2);
    plan_tabs.clear();
    for (int c = 0; c < 10; c++) begin
      plan_tabs.enable[c]        = 1'b1;
      plan_tabs.carrier_class[c] = 3'd3;
    end
    plan_tabs.enable[10]        = 1'b1;
    plan_tabs.carrier_class[10] = 3'd4;
    plan_tabs.enable[11]        = 1'b1;
    plan_tabs.carrier_class[11] = 3'd5;
    plan_tabs.random_payloads();
    plan_tabs.fca_max      = 1;
    plan_tabs.weight[0]    = 3;
    plan_tabs.guarantee[0] = 10;
    plan_tabs.cap[0]       = 6;
    plan_tabs.weight[1]    = 2;
    plan_tabs.cap[1]       = 6;
    plan_tabs.guarantee[2] = 3;
    plan_tabs.cap[2]       = 100;
    plan_tabs.weight[3]    = 1;
    plan_tabs.cap[3]       = 100;
    plan_tabs.weight[4]    = 1;
    plan_tabs.cap[4]       = 100;
    plan_tabs.guarantee[6] = 100;
    plan_tabs.cap[6]       = 200;
    demand.clear();
    for (int unsigned index = 0; index < 5; index++) begin
      demand.set(index, 0, 3, 1, 4, 0);
      demand.set(10 + index, 1, 3, 1, 4, 0);
    end
    demand.set(20, 2, 3, 1, 4, 0);
    demand.set(21, 2, 3, 1, 4, 0);
    for (int unsigned index = 0; index < 10; index++) begin
      demand.set(30 + index, 3, 3, 0, 10, 0);
      demand.set(50 + index, 4, 3, 0, 10, 0);
    end
    for (int unsigned index = 0; index < 8; index++) begin
      demand.set(70 + index, 6, 4, 0, 5, 0);
      demand.records[70+index].usable[5] = 1'b1;
    end
    new_timelines();
    clear_counts();
    run_plan(name, target);
    expect_true(!done_cra_only, {name, ": plan not complete"});
    expect_true(
        model.totals[0] == 6 && model.totals[1] == 6 && model.totals[2] == 3
                && model.totals[3] == 100 && model.totals[4] == 100 && model.totals[6] == 30,
        $sformatf(
        "%s: group totals %0d %0d %0d %0d %0d %0d, expected 6 6 3 100 100 30",
        name,
        model.totals[0],
        model.totals[1],
        model.totals[2],
        model.totals[3],
        model.totals[4],
        model.totals[6]
        ));
    expect_true(class_requests[4] == 20 && class_requests[5] == 10, $sformatf(
                "%s: %0d class-4 and %0d class-5 searches, expected 20 and 10",
                name,
                class_requests[4],
                class_requests[5]
                ));
    previous     = NumGroups;
    alternations = 0;
    foreach (weighted_groups[index]) begin
      if (!(weighted_groups[index] inside {3, 4})) continue;
      if (weighted_groups[index] == previous) begin
        fail($sformatf("%s: group %0d placed twice in a row in the weighted pass", name, previous));
      end else begin
        alternations++;
      end
      previous = weighted_groups[index];
    end
    expect_true(alternations == 200, $sformatf(
                "%s: %0d alternating weighted placements, expected 200", name, alternations));
    finish_case(name, errors_before);
  endtask

  // ---------------------------------------------------------------------------
  // VBDC grants and settlement
  // ---------------------------------------------------------------------------
  int unsigned     settled_requests;
  longint unsigned first_request_cycle;
  longint unsigned first_request_decision;

  // The decision seen at the first request belongs to the plan before
  always @(posedge clk) begin
    if (scan.req_valid && scan.req_ready && scan.req.settle_bytes != '0) settled_requests++;
    if (scan.req_valid && scan.req_ready && scan.req.tid == tid_t'(Terminals - 1)) begin
      first_request_cycle    = cycle;
      first_request_decision = decision_cycle;
    end
  end

  task automatic case_vbdc(sf_t target);
    int unsigned errors_before = errors;
    knobs = SteadyKnobs;
    one_class_tables(2, 4000);
    plan_tabs.fca_max = 0;
    for (int g = 0; g < NumGroups; g++) begin
      plan_tabs.weight[g]    = 2;
      plan_tabs.guarantee[g] = 4;
      plan_tabs.cap[g]       = 40;
    end
    demand.clear();
    for (int unsigned tid = 0; tid < Terminals; tid += 3) begin
      demand.set(tid, tid % 5, 2, 0, 0, pick(1, 4000));
    end
    new_timelines();
    decide_mode = DecideEmit;
    run_plan("VBDC grants", target);
    expect_true(model.granted_bytes != 0, "VBDC grants: nothing granted");
    settled_requests = 0;
    run_plan("VBDC settled", target + 1, AbortPass, ResetNone, PassVbdcWeighted);
    expect_true(settled_requests != 0, "VBDC settled: no settlement in the scan");
    settled_requests = 0;
    run_plan("VBDC after abort, nothing settled", target + 2);
    expect_true(settled_requests == 0, "VBDC after abort: settlement of an aborted plan");
    settled_requests = 0;
    run_plan("VBDC settled again", target + 3);
    expect_true(settled_requests != 0, "VBDC settled again: no settlement");

    // The next plan is dropped, and its decision comes long after the
    // following compute
    decide_mode      = DecideDrop;
    decide_delay_min = 300;
    decide_delay_max = 400;
    settled_requests = 0;
    run_plan("VBDC dropped later", target + 4);
    expect_true(model.granted_bytes != 0, "VBDC dropped later: nothing granted");
    expect_true(settled_requests != 0, "VBDC dropped later: no settlement");
    decide_mode      = DecideEmit;
    decide_delay_min = 1;
    decide_delay_max = 6;
    settled_requests = 0;
    run_plan("VBDC after a drop, nothing settled", target + 5);
    expect_true(settled_requests == 0, "VBDC after a drop: settlement of a dropped plan");
    expect_true(first_request_decision > compute_cycle
                && first_request_cycle > first_request_decision,
                "VBDC after a drop: the scan did not wait for the late decision");
    settled_requests = 0;
    run_plan("VBDC after an emitted plan, settled", target + 6);
    expect_true(settled_requests != 0, "VBDC after an emitted plan: no settlement");
    decide_mode = DecideRandom;
    finish_case("VBDC", errors_before);
  endtask

  // ---------------------------------------------------------------------------
  // Cycle counts
  // ---------------------------------------------------------------------------
  task automatic measure_scan(sf_t target);
    real scan_rate;
    knobs = SteadyKnobs;
    random_tables(4096);
    demand.fill(ProfileMixed);
    new_timelines();
    run_plan("cycles, scan", target);
    scan_rate = real'(last_record_cycle - compute_cycle) / Terminals;
    $display("  scan %0.3f cycles per tid to the last record, %0d cycles to scan_done", scan_rate,
             scan_done_cycle - compute_cycle);
    if (scan_rate > 2.05) fail($sformatf("scan takes %0.3f cycles per tid", scan_rate));
    if (same_turnaround_max > 0) begin
      fail($sformatf("next CRA burst taken %0d cycles after the response", same_turnaround_max));
    end
  endtask

  // Costs of the cycle budget, with a search of the placer's latency
  localparam int unsigned SearchCycles = PlaceLatency;
  localparam int unsigned UnsearchedVisitCycles = 3;
  localparam int unsigned ServeCycles = 7;
  localparam int unsigned GuaranteeGroupCycles = 4;
  localparam int unsigned PassEdgeCycles = 2;
  localparam int unsigned CraTidCycles = 2;
  localparam int unsigned CraWalkFillCycles = 4;

  function automatic void expect_within(string name, longint unsigned cycles,
                                        longint unsigned bound);
    $display("  %s %0d cycles, bound %0d", name, cycles, bound);
    if (cycles > bound) fail($sformatf("%s takes %0d cycles, over %0d", name, cycles, bound));
  endfunction

  // One group whose guarantee covers all demand, so every visit of the RBDC
  // guarantee pass places. With no FCA allowed, every FCA visit unlinks its
  // member without a search, in one serve of the group.
  task automatic measure_visits(sf_t target);
    int unsigned placing;
    int unsigned unlinking;
    knobs = SteadyKnobs;
    one_class_tables(1, 4096);
    plan_tabs.fca_max      = 0;
    plan_tabs.weight[0]    = 1;
    plan_tabs.guarantee[0] = 4096;
    plan_tabs.cap[0]       = 4096;
    demand.clear();
    for (int unsigned tid = 0; tid < Terminals; tid++) demand.set(tid, 0, 1, 0, 2, 0);
    new_timelines();
    clear_pass_cycles();
    run_plan("cycles, visits", target);
    placing   = model.stage_visits[StageRbdcGuarantee][0];
    unlinking = model.stage_visits[StageFca][0];
    expect_true(placing == 2 * Terminals && model.stage_requests[StageRbdcGuarantee] == placing,
                "cycles, visits: not every guarantee visit placed");
    expect_true(unlinking == Terminals && model.stage_requests[StageFca] == 0,
                "cycles, visits: FCA visits searched");
    $display("  placing visits %0.3f cycles each (%0d visits), unlink-only visits %0.3f (%0d)",
             real'(pass_cycles[StageRbdcGuarantee]) / placing, placing,
             real'(pass_cycles[StageFca]) / unlinking, unlinking);
    // Each placed burst is charged its search and one serve of its group
    expect_within(
        "RBDC guarantee pass", pass_cycles[StageRbdcGuarantee],
        placing * (SearchCycles + ServeCycles) + NumGroups * GuaranteeGroupCycles + PassEdgeCycles);
    expect_within("FCA pass", pass_cycles[StageFca],
                  unlinking * UnsearchedVisitCycles + ServeCycles + PassEdgeCycles);
  endtask

  // Eight groups of weight 1 and no guarantee, so every weighted round
  // serves each group for exactly one burst
  task automatic measure_rounds(sf_t target);
    int unsigned serves;
    knobs = SteadyKnobs;
    one_class_tables(2, 4096);
    plan_tabs.fca_max = 0;
    for (int g = 0; g < NumGroups; g++) begin
      plan_tabs.weight[g]    = (g < 8) ? 1 : 0;
      plan_tabs.guarantee[g] = 0;
      plan_tabs.cap[g]       = 4096;
    end
    demand.clear();
    for (int unsigned tid = 0; tid < Terminals; tid += 4) begin
      demand.set(tid, (tid / 4) % 8, 2, 0, 6, 0);
    end
    new_timelines();
    clear_pass_cycles();
    run_plan("cycles, weighted rounds", target);
    serves = model.stage_requests[StageRbdcWeighted];
    expect_true(serves == 6 * (Terminals / 4), "cycles, weighted rounds: not every burst placed");
    $display("  weighted serves %0.3f cycles each (%0d serves)",
             real'(pass_cycles[StageRbdcWeighted]) / serves, serves);
    expect_within("RBDC guarantee pass, no group served", pass_cycles[StageRbdcGuarantee],
                  NumGroups * GuaranteeGroupCycles + PassEdgeCycles);
    expect_within("RBDC weighted pass", pass_cycles[StageRbdcWeighted],
                  serves * (SearchCycles + ServeCycles) + PassEdgeCycles);
  endtask

  // Every terminal has CRA bursts and no class at or above its preferred one,
  // so the CRA pass walks the table without a search and counts each rest,
  // of up to 255 bursts, in one event
  task automatic measure_cra_walk(sf_t target);
    int unsigned expected_unplaced = 0;
    knobs = SteadyKnobs;
    random_tables(4096);
    demand.clear();
    for (int unsigned tid = 0; tid < Terminals; tid++) begin
      int unsigned bursts = (tid % 2 == 1) ? 1 + tid % 3
          : NumBurstCounts - 1 - (tid / 2) % (NumBurstCounts / 2);
      demand.set(tid, tid % NumGroups, 5, bursts, 0, 0);
      demand.records[tid].usable = class_mask_t'(5'h1f);
      expected_unplaced += bursts;
    end
    new_timelines();
    run_plan("cycles, CRA walk without searches", target);
    expect_true(burst_requests == 0, "cycles, CRA walk: search issued");
    expect_true(
        unplaced_seen[CatCra] == expected_unplaced, $sformatf(
        "cycles, CRA walk: %0d unplaced, expected %0d", unplaced_seen[CatCra], expected_unplaced));
    expect_within("CRA walk without searches", cra_done_cycle - scan_done_cycle,
                  Terminals * CraTidCycles + CraWalkFillCycles + PassEdgeCycles);
  endtask

  // Every terminal present with CRA, RBDC and VBDC demand on 4,096 slots.
  // With open groups every guarantee covers the whole plan, so the guarantee
  // passes go on visiting every member once the classes are full.
  task automatic measure_full_plan(string name, sf_t target, int unsigned miss_percent,
                                   int unsigned cra_percent, bit open_groups);
    profile_t profile;
    knobs = SteadyKnobs;
    knobs.miss_percent = miss_percent;
    knobs.full_percent = miss_percent;
    random_tables(4096);
    plan_tabs.random_groups(16, 100, 400);
    if (open_groups) begin
      plan_tabs.weight    = '{default: 1};
      plan_tabs.guarantee = '{default: NumSlots};
      plan_tabs.cap       = '{default: NumSlots};
    end
    plan_tabs.fca_max = 4;
    profile = ProfileMixed;
    profile.present_percent = 100;
    profile.cra_zero_percent = 100 - cra_percent;
    profile.cra_max = 2;
    profile.rbdc_percent = 60;
    profile.rbdc_max = 8;
    profile.vbdc_percent = 60;
    profile.vbdc_max = 8000;
    demand.fill(profile);
    new_timelines();
    clear_pass_cycles();
    run_plan(name, target);
    $display("  %0d slots, plan %0d cycles: scan %0d, CRA %0d, passes %0d (%0d %0d %0d %0d %0d)",
             plan_tabs.total_slots(), done_cycle - compute_cycle, scan_done_cycle - compute_cycle,
             cra_done_cycle - scan_done_cycle, done_cycle - cra_done_cycle, pass_cycles[0],
             pass_cycles[1], pass_cycles[2], pass_cycles[3], pass_cycles[4]);
    $display("  %0d requests, %0d visits, %0d placing", burst_requests, visits, placing_visits);
    if (done_cycle - compute_cycle > 800_000) fail("full plan over 800,000 cycles");
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned random_plans;
    sf_t         target;

    if (!$value$plusargs("plans=%d", random_plans)) random_plans = 12;
    demand       = new(Terminals);
    plan_tabs    = new();
    model        = new(Terminals, demand, plan_tabs);
    knobs        = RandomKnobs;
    rst_n        = 1'b0;
    plan.compute = 1'b0;
    plan.target  = '0;
    plan.abort   = 1'b0;
    apply_tables();
    wait_cycles(5);
    rst_n <= 1'b1;
    @(posedge clk);

    if ($test$plusargs("full")) begin
      measure_full_plan("full size, no misses", 24'd10, 0, 30, 1'b0);
      measure_full_plan("full size, misses", 24'd11, 10, 30, 1'b0);
      measure_full_plan("full size, open groups and misses", 24'd12, 20, 30, 1'b1);
    end else begin
      // CRA and edge bits, passes on random tables
      random_tables(2000);
      demand.fill(ProfileMixed);
      new_timelines();
      run_plan("first plan after reset", 24'd100);
      demand.fill(ProfileMixed);
      run_plan("next target, all-entries edge bits", 24'd101);
      demand.fill(ProfileMixed);
      run_plan("abort in the CRA pass", 24'd102, AbortCra);
      demand.fill(ProfileMixed);
      run_plan("next target, CRA-entries edge bits", 24'd103);
      demand.fill(ProfilePasses);
      run_plan("target gap, no seeding", 24'd105);
      demand.fill(ProfileMixed);
      run_plan("abort in the scan", 24'd106, AbortScan);
      demand.fill(ProfileMixed);
      run_plan("abort with compute", 24'd107, AbortCompute);
      demand.fill(ProfileEmpty);
      run_plan("empty table", 24'd108);
      knobs.miss_percent = 0;
      knobs.full_percent = 0;
      new_timelines();
      demand.fill(ProfileLong);
      run_plan("long CRA spacing", 24'd109);
      knobs = RandomKnobs;
      knobs.miss_percent = 60;
      knobs.full_percent = 40;
      new_timelines();
      demand.fill(ProfilePasses);
      run_plan("starved placer", 24'd110);
      knobs = RandomKnobs;
      new_timelines();
      demand.fill(ProfileMixed);
      run_plan("reset in the CRA pass", 24'd111, AbortNone, ResetCra);
      demand.fill(ProfilePasses);
      run_plan("next target after reset, no seeding", 24'd112);
      demand.fill(ProfilePasses);
      run_plan("reset in the passes", 24'd113, AbortNone, ResetPasses, PassRbdcWeighted);
      demand.fill(ProfileMixed);
      run_plan("reset in the scan", 24'd114, AbortNone, ResetScan);
      demand.fill(ProfilePasses);
      run_plan("target 1 after reset, no seeding", 24'd1);
      knobs.dem_latency_min   = 20;
      knobs.dem_latency_max   = 60;
      knobs.req_ready_percent = 100;
      demand.fill(ProfilePasses);
      run_plan("slow terminal store, window full", 24'hFFFFFF);
      knobs = RandomKnobs;
      demand.fill(ProfilePasses);
      run_plan("target wraps to zero, seeded", 24'd0);

      // Pass cases
      case_group_limits(24'd200);
      case_all_full(24'd210);
      case_pointers(24'd220);
      case_abort_in_passes(24'd230);
      case_deficits(24'd250);
      case_vbdc(24'd260);
      case_deficit_limit(24'd1000);
      for (int unsigned latency = 1; latency <= 5; latency += 2) begin
        case_short_lists(24'd1100 + sf_t'(latency), latency);
        case_group_state(24'd1200 + sf_t'(latency), latency);
      end

      // Random plans
      target = 24'd300;
      for (int plan_index = 0; plan_index < int'(random_plans); plan_index++) begin
        abort_e abort_mode;
        pass_e  abort_pass;
        knobs = RandomKnobs;
        knobs.miss_percent = pick(0, 30);
        knobs.full_percent = pick(0, 20);
        random_tables(pick(50, 4096));
        demand.fill(chance(50) ? ProfilePasses : ProfileMixed);
        new_timelines();
        decide_delay_max = chance(20) ? 200 : 6;
        abort_mode = chance(30) ? abort_e'(pick(1, 4)) : AbortNone;
        abort_pass = pass_e'(pick(int'(PassRbdcGuarantee), int'(PassFca)));
        target     = target + (chance(80) ? 24'd1 : sf_t'(pick(2, 5)));
        run_plan($sformatf("random plan %0d", plan_index), target, abort_mode, ResetNone,
                 abort_pass);
      end

      decide_delay_max = 6;
      if (decisions_late == 0) fail("no scan waited for the decision on the plan before it");
      if (decisions_dropped == 0) fail("no plan was dropped by the plan writer stand-in");

      // Cycle counts
      measure_scan(target + 1);
      measure_visits(target + 2);
      measure_rounds(target + 3);
      measure_cra_walk(target + 4);
    end

    $display("seeded requests %0d, class misses %0d, pass requests %0d, VBDC bytes %0d",
             seeded_total, handbacks_total, pass_requests_total, granted_total);
    $display("unplaced CRA %0d, RBDC %0d, VBDC %0d, FCA %0d, CRA-only plans %0d",
             unplaced_total[CatCra], unplaced_total[CatRbdc], unplaced_total[CatVbdc],
             unplaced_total[CatFca], cra_only_total);
    $display("full classes in the CRA pass: %0d skipped, %0d searched after a fill",
             skipped_full, searched_full);
    $display("plan writer decisions: %0d after the next compute, %0d dropped", decisions_late,
             decisions_dropped);
    $display("tb_oc_alloc: %0d passed, %0d failed", plans_passed, plans_failed);
    if (plans_failed != 0 || errors != 0) $fatal(1, "tb_oc_alloc failed");
    $finish;
  end

  // Watchdog
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 40_000_000;
    wait (cycle > limit);
    $fatal(1, "watchdog at cycle %0d", cycle);
  end

endmodule
