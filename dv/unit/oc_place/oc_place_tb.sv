// =============================================================================
// oc_place_tb.sv : burst placer unit testbench
// =============================================================================

module oc_place_tb;
  import oc_pkg::*;
  import oc_place_tb_pkg::*;

  parameter int unsigned Carriers = NumCarriers;
  parameter int unsigned Units = NumUnits;
  parameter int unsigned Rows = NumSlots;
  parameter int unsigned Classes = NumClasses;
  parameter int unsigned RandomPlans = 16;

  localparam int unsigned Watchdog = 20000;

  // ModeSameCycle presents the next request in the cycle of the previous
  // response, as an allocator with a combinational response path would.
  typedef enum int {
    ModeStream,
    ModeDependent,
    ModeGaps,
    ModeSameCycle
  } issue_mode_e;

  typedef struct {
    slot_t  slot;
    entry_t entry;
  } plan_write_t;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  oc_burst_if burst ();
  oc_planwr_if planwr ();
  oc_plan_ctrl_if plan ();
  oc_tables_if tables ();

  oc_place #(
      .Carriers(Carriers),
      .Units   (Units),
      .Rows    (Rows),
      .Classes (Classes)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .burst (burst.place),
      .planwr(planwr.place),
      .plan  (plan.place),
      .tables(tables.user)
  );

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  place_model  model;
  placement_t  expected_rsp     [  $];
  burst_req_t  inflight         [  $];
  longint      accept_cycle     [  $];
  plan_write_t expected_write   [  $];

  longint      cycle;
  int          accepted;
  int          responses;
  longint      last_progress;
  int          passed;
  int          failed;

  // Terminal state within the current plan
  bit          has_row          [int];
  int          row_of           [int];
  int          pending_new      [int];
  bit          seed_of          [int];

  // Expected plan metadata
  bit          plan_enable      [ ];
  int          plan_class       [ ];
  sf_t         plan_sf;
  logic        plan_bank;
  epoch_t      plan_epoch;

  // Cycle figures
  issue_mode_e mode;
  longint      previous_accept;
  bit          previous_fit;
  bit          previous_valid;
  longint      interval_sum     [  4] [2];
  longint      interval_count   [  4] [2];
  longint      interval_min     [  4] [2];
  longint      interval_max     [  4] [2];
  longint      latency_min;
  longint      latency_max;
  int          placed_total;
  int          failed_total;

  // Scenario counts
  int          previous_row;
  bit          previous_row_new;
  int          new_row_at_4;
  burst_rsp_t  last_rsp;
  int          same_row_at      [4:5];
  int          seeded_placed;
  int          last_unit_placed;
  int          wrapped_placed;

  // Free slots of each class, counted from the responses
  int          slots_left       [NumClasses];
  int          free_checks;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    failed++;
    $error("%s", message);
  endtask

  // ---------------------------------------------------------------------------
  // Response and entry checks
  // ---------------------------------------------------------------------------
  initial
    forever begin
      @(posedge clk);
      if (rst_n && burst.rsp_valid) begin
        placement_t expected;
        burst_req_t request;
        longint     latency;

        last_progress = cycle;
        if (expected_rsp.size() == 0) begin
          fail("response without a request");
        end else begin
          expected = expected_rsp.pop_front();
          request  = inflight.pop_front();
          latency  = cycle - accept_cycle.pop_front();
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;

          if (burst.rsp.fit !== expected.fit
            || (expected.fit && (int'(burst.rsp.carrier) != expected.carrier
                                 || int'(burst.rsp.start) != expected.start
                                 || int'(burst.rsp.row) != expected.row
                                 || burst.rsp.covers_last !== expected.covers_last))) begin
            fail($sformatf(
                 "tid %0d class %0d target %0d: got fit %0d carrier %0d start %0d row %0d last %0d, expected fit %0d carrier %0d start %0d row %0d last %0d",
                 request.tid,
                 request.burst_class,
                 request.target,
                 burst.rsp.fit,
                 burst.rsp.carrier,
                 burst.rsp.start,
                 burst.rsp.row,
                 burst.rsp.covers_last,
                 expected.fit,
                 expected.carrier,
                 expected.start,
                 expected.row,
                 expected.covers_last
                 ));
          end else begin
            passed++;
          end

          if (request.row_new) begin
            pending_new[int'(request.tid)]--;
            if (burst.rsp.fit) begin
              has_row[int'(request.tid)] = 1;
              row_of[int'(request.tid)]  = int'(burst.rsp.row);
            end
          end
          last_rsp = burst.rsp;
          responses++;

          // The class flags already count this response's placement
          if (burst.rsp.fit) slots_left[request.burst_class]--;
          for (int k = 0; k < NumClasses; k++) begin
            if (burst.free[k] !== (slots_left[k] != 0)) begin
              fail($sformatf("class %0d free flag %b with %0d free slots", k, burst.free[k],
                             slots_left[k]));
            end
          end
          free_checks++;
        end
      end

      if (rst_n && planwr.wr_valid) begin
        plan_write_t expected;

        if (expected_write.size() == 0) begin
          fail("plan entry write without a placed burst");
        end else begin
          expected = expected_write.pop_front();
          if (planwr.wr_slot !== expected.slot || planwr.wr_entry !== expected.entry) begin
            fail($sformatf(
                 "entry write slot %0d %p, expected slot %0d %p",
                 planwr.wr_slot,
                 planwr.wr_entry,
                 expected.slot,
                 expected.entry
                 ));
          end else begin
            passed++;
          end
        end
      end

      if (rst_n && planwr.begin_plan) begin
        bit match;

        match = (planwr.bank === plan_bank) && (planwr.sf === plan_sf)
          && (planwr.epoch === plan_epoch);
        for (int c = 0; c < NumCarriers; c++) begin
          if (c < Carriers) begin
            match &= (planwr.carrier_enable[c] === plan_enable[c]);
            if (plan_enable[c]) match &= (int'(planwr.carrier_class[c]) == plan_class[c]);
          end else begin
            match &= (planwr.carrier_enable[c] === 1'b0);
          end
        end
        if (!match) fail("plan metadata does not match the plan start");
        else passed++;
      end
    end

  // Watchdog
  initial
    forever begin
      @(posedge clk);
      if (cycle - last_progress > longint'(Watchdog)) begin
        $fatal(1, "no progress for %0d cycles", Watchdog);
      end
    end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Plan start
  // ---------------------------------------------------------------------------
  task automatic drive_tables(bit enable[], int carrier_class[]);
    for (int c = 0; c < NumCarriers; c++) begin
      tables.carrier_enable[c] <= (c < Carriers) ? enable[c] : 1'b0;
      tables.carrier_class[c]  <= (c < Carriers) ? class_t'(carrier_class[c]) : class_t'(0);
    end
  endtask

  task automatic pulse_compute();
    plan_sf    = sf_t'($urandom);
    plan_bank  = 1'($urandom);
    plan_epoch = epoch_t'($urandom);
    drive_tables(plan_enable, plan_class);
    @(posedge clk);
    plan.compute <= 1'b1;
    plan.target  <= plan_sf;
    plan.bank    <= plan_bank;
    tables.epoch <= plan_epoch;
    @(posedge clk);
    plan.compute <= 1'b0;
    model.begin_plan(plan_enable, plan_class);
    foreach (slots_left[k]) slots_left[k] = 0;
    for (int c = 0; c < Carriers; c++) begin
      if (plan_enable[c]) slots_left[plan_class[c]] += Units >> plan_class[c];
    end
    has_row.delete();
    row_of.delete();
    pending_new.delete();
    seed_of.delete();
    previous_valid = 0;
    last_progress  = cycle;
  endtask

  task automatic start_plan();
    pulse_compute();
    do @(posedge clk); while (!burst.req_ready);
  endtask

  function automatic void random_carriers();
    int order [];
    int used;
    int style;

    plan_enable = new[Carriers];
    plan_class  = new[Carriers];
    style       = $urandom_range(0, 4);
    for (int c = 0; c < Carriers; c++) begin
      case (style)
        0: plan_class[c] = $urandom_range(0, 5);
        1: plan_class[c] = $urandom_range(0, 1);
        2: plan_class[c] = $urandom_range(3, 5);
        3: plan_class[c] = $urandom_range(0, 5);
        default: plan_class[c] = ($urandom_range(0, 3) == 0) ? 0 : 5;
      endcase
      plan_class[c]  = plan_class[c] % Classes;
      plan_enable[c] = (style == 3) ? ($urandom_range(0, 7) == 0) : ($urandom_range(0, 3) != 0);
    end

    // Keep the plan within the slot budget, dropping carriers in random order
    order = new[Carriers];
    foreach (order[i]) order[i] = i;
    order.shuffle();
    used = 0;
    foreach (order[i]) begin
      int c = order[i];
      if (plan_enable[c]) begin
        if (used + (Units >> plan_class[c]) > NumSlots) plan_enable[c] = 0;
        else used += Units >> plan_class[c];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  function automatic burst_req_t make_request(int tid, int burst_class, int target);
    burst_req_t request;

    if (!seed_of.exists(tid)) seed_of[tid] = ($urandom_range(0, 4) == 0);
    request             = '0;
    request.tid         = tid_t'(tid);
    request.row_new     = !has_row.exists(tid);
    request.row         = request.row_new ? row_t'($urandom) : row_t'(row_of[tid]);
    request.seed_unit0  = seed_of[tid];
    request.burst_class = class_t'(burst_class);
    request.modcod      = modcod_t'($urandom);
    request.category    = category_e'($urandom_range(0, 3));
    request.target      = unit_t'(target);
    request.vbdc_bytes  = payload_t'($urandom);
    return request;
  endfunction

  // A terminal whose first burst is still in flight has no row yet, so it is
  // left out until its response returns.
  function automatic bit can_send(int tid);
    return has_row.exists(tid) || !pending_new.exists(tid) || pending_new[tid] == 0;
  endfunction

  function automatic int pick_terminal(int pool, int last_tid);
    int tid;
    if (last_tid >= 0 && $urandom_range(0, 2) == 0 && can_send(last_tid)) begin
      return last_tid;
    end
    for (int tries = 0; tries < 64; tries++) begin
      tid = $urandom_range(0, pool - 1);
      if (can_send(tid)) return tid;
    end
    return -1;
  endfunction

  function automatic int random_class();
    if ($urandom_range(0, 9) != 0) begin
      for (int tries = 0; tries < 16; tries++) begin
        int c = $urandom_range(0, Carriers - 1);
        if (plan_enable[c]) return plan_class[c];
      end
    end
    return $urandom_range(0, 5);
  endfunction

  // Targets past the last unit can occur in small builds and search from 0
  function automatic int random_target();
    int choice;
    choice = $urandom_range(0, 9);
    case (choice)
      0: return 0;
      1: return Units - 1;
      2: return Units - 1 - $urandom_range(0, 32);
      default: return $urandom_range(0, Units - 1);
    endcase
  endfunction

  function automatic void note_accept(burst_req_t request);
    placement_t  expected;
    plan_write_t write;
    int          outcome;

    expected = model.place(request);
    accepted++;
    expected_rsp.push_back(expected);
    inflight.push_back(request);
    accept_cycle.push_back(cycle);
    if (request.row_new) begin
      if (!pending_new.exists(int'(request.tid))) pending_new[int'(request.tid)] = 0;
      pending_new[int'(request.tid)]++;
    end
    if (expected.fit) begin
      write.slot              = slot_t'(expected.slot);
      write.entry.tid         = request.tid;
      write.entry.carrier     = carrier_t'(expected.carrier);
      write.entry.start       = unit_t'(expected.start);
      write.entry.burst_class = request.burst_class;
      write.entry.modcod      = request.modcod;
      write.entry.category    = request.category;
      write.entry.vbdc_bytes  = request.vbdc_bytes;
      expected_write.push_back(write);
      placed_total++;
    end else begin
      failed_total++;
    end

    if (expected.fit) begin
      seeded_placed += (request.row_new && request.seed_unit0);
      last_unit_placed += expected.covers_last;
      wrapped_placed += (expected.start < int'(request.target));
    end

    // Accept-to-accept interval, split by the outcome of the earlier request
    if (previous_valid && mode != ModeGaps) begin
      longint interval = cycle - previous_accept;
      if (previous_fit && !request.row_new && int'(request.row) == previous_row
          && interval >= 4 && interval <= 5) begin
        same_row_at[int'(interval)]++;
        if (interval == 4 && previous_row_new) new_row_at_4++;
      end
      outcome = previous_fit ? 1 : 0;
      interval_sum[mode][outcome] += interval;
      interval_count[mode][outcome]++;
      if (interval < interval_min[mode][outcome]) interval_min[mode][outcome] = interval;
      if (interval > interval_max[mode][outcome]) interval_max[mode][outcome] = interval;
    end
    previous_valid  = 1;
    previous_accept = cycle;
    previous_fit    = expected.fit;
    previous_row    = expected.row;
    previous_row_new = request.row_new;
  endfunction

  task automatic send(burst_req_t request);
    burst.req_valid <= 1'b1;
    burst.req       <= request;
    do @(posedge clk); while (!burst.req_ready);
    note_accept(request);
  endtask

  // Called only where time passes before the next send. In Verilator 5.052
  // a nonblocking write from one task call was seen to override a later one
  // to the same signal in the same time step.
  task automatic idle();
    burst.req_valid <= 1'b0;
    burst.req       <= burst_req_t'($urandom);
  endtask

  task automatic after_send();
    case (mode)
      ModeDependent: begin
        idle();
        wait (responses == accepted);
      end
      ModeGaps: begin
        int gap = $urandom_range(0, 3);
        if (gap != 0) begin
          idle();
          repeat (gap) @(posedge clk);
        end
      end
      default: ;
    endcase
  endtask

  task automatic drain();
    idle();
    while (expected_rsp.size() != 0 || expected_write.size() != 0) @(posedge clk);
    @(posedge clk);
  endtask

  // Requests are driven at the falling edge. The row of a first burst is
  // taken from the response while it is still on the port.
  task automatic same_cycle_traffic(int count, int pool);
    int last_tid;
    last_tid = -1;
    @(negedge clk);
    for (int n = 0; n < count; n++) begin
      burst_req_t request;
      int tid;
      tid = pick_terminal(pool, last_tid);
      while (tid < 0) begin
        @(negedge clk);
        tid = pick_terminal(pool, last_tid);
      end
      request         = make_request(tid, random_class(), random_target());
      burst.req_valid = 1'b1;
      burst.req       = request;
      do @(posedge clk); while (!burst.req_ready);
      note_accept(request);
      @(negedge clk);
      burst.req_valid = 1'b0;
      while (!burst.rsp_valid) @(negedge clk);
      if (inflight[0].row_new && burst.rsp.fit) begin
        has_row[int'(inflight[0].tid)] = 1;
        row_of[int'(inflight[0].tid)]  = int'(burst.rsp.row);
      end
      last_tid = tid;
    end
    drain();
  endtask

  task automatic random_traffic(int count, int pool);
    int last_tid;
    if (mode == ModeSameCycle) begin
      same_cycle_traffic(count, pool);
      return;
    end

    last_tid = -1;
    for (int n = 0; n < count; n++) begin
      burst_req_t request;
      int tid;
      tid = pick_terminal(pool, last_tid);
      while (tid < 0) begin
        idle();
        @(posedge clk);
        tid = pick_terminal(pool, last_tid);
      end
      request = make_request(tid, random_class(), random_target());
      send(request);
      last_tid = tid;
      after_send();
    end
    drain();
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================
  function automatic void single_carrier(int burst_class);
    plan_enable = new[Carriers];
    plan_class  = new[Carriers];
    foreach (plan_class[c]) plan_class[c] = burst_class;
    plan_enable[Carriers/2] = 1;
  endfunction

  // Bursts at the last unit, then the seeded row of the next plan
  task automatic expect_start(int start, bit covers_last);
    if (!last_rsp.fit || int'(last_rsp.start) != start || last_rsp.covers_last != covers_last) begin
      fail($sformatf(
           "expected a burst at unit %0d (covers_last %0d), got fit %0d unit %0d",
           start,
           covers_last,
           last_rsp.fit,
           last_rsp.start
           ));
    end
  endtask

  task automatic case_last_unit();
    random_carriers();
    for (int c = 0; c < Carriers; c++) plan_enable[c] = (c < 2);
    plan_class[0] = 0;
    plan_class[1] = 1;
    start_plan();
    mode = ModeDependent;
    for (int tid = 1; tid < 4; tid++) seed_of[tid] = 0;
    send(make_request(1, 0, Units - 1));
    after_send();
    expect_start(Units - 1, 1);
    send(make_request(2, 1, Units - 1));
    after_send();
    expect_start(0, 0);
    send(make_request(3, 1, Units - 2));
    after_send();
    expect_start(Units - 2, 1);
    drain();

    // Unit 0 is marked in every seeded row, so the seeded terminals line up
    // behind it on the one class-0 carrier.
    start_plan();
    for (int tid = 0; tid < 4; tid++) begin
      seed_of[tid] = 1;
      send(make_request(tid, 0, 0));
      after_send();
      expect_start(tid + 1, 0);
    end
    seed_of[4] = 0;
    send(make_request(4, 0, 0));
    after_send();
    expect_start(0, 0);
    drain();
  endtask

  // A class filled to its last slot, then one request more
  task automatic case_full_class();
    burst_req_t request;
    int         top;
    int         slots;
    int         placed_before;

    top         = Classes - 1;
    plan_enable = new[Carriers];
    plan_class  = new[Carriers];
    foreach (plan_class[c]) plan_class[c] = top;
    plan_enable[0] = 1;
    plan_enable[Carriers-1] = 1;
    plan_class[1] = top - 1;
    plan_enable[1] = 1;
    start_plan();
    slots         = 2 * (Units >> top);
    placed_before = placed_total;
    mode          = ModeStream;
    for (int n = 0; n < slots + 3; n++) begin
      seed_of[n] = 0;
      request    = make_request(n, top, $urandom_range(0, Units - 1));
      send(request);
    end
    drain();
    if (placed_total - placed_before != slots) begin
      fail($sformatf(
           "full-class case placed %0d bursts in %0d slots", placed_total - placed_before, slots));
    end
    if (model.total_slots() != slots + (Units >> (top - 1))) begin
      fail("full-class plan has the wrong slot count");
    end
  endtask

  // One terminal on one carrier: at most every other slot
  task automatic case_guard(int burst_class);
    burst_req_t request;
    int         placed_before;

    single_carrier(burst_class);
    start_plan();
    seed_of[7]    = 0;
    placed_before = placed_total;
    mode          = ModeDependent;
    for (int n = 0; n < (Units >> burst_class) + 4; n++) begin
      request = make_request(7, burst_class, 0);
      send(request);
      after_send();
    end
    drain();
    if (placed_total - placed_before != ((Units >> burst_class) + 1) / 2) begin
      fail($sformatf(
           "guard case class %0d placed %0d bursts, expected %0d",
           burst_class,
           placed_total - placed_before,
           ((Units >> burst_class) + 1) / 2
           ));
    end
  endtask

  // Earliest fit inside a search group
  // One class-0 carrier is filled by other terminals except at the given
  // units, then a new terminal asks for unit 10 of the first group.
  task automatic case_target_in_group(int open_units[$], int expected);
    int probe;

    single_carrier(0);
    start_plan();
    mode = ModeStream;
    for (int unit = 0; unit < Units; unit++) begin
      if (unit inside {open_units}) continue;
      seed_of[1000+unit] = 0;
      send(make_request(1000 + unit, 0, unit));
    end
    drain();
    probe = 999;
    seed_of[probe] = 0;
    mode = ModeDependent;
    send(make_request(probe, 0, 10));
    after_send();
    expect_start(expected, expected == Units - 1);
    drain();
  endtask

  // Reset with requests in flight and a request waiting as reset ends
  task automatic case_reset();
    burst_req_t request;

    random_carriers();
    start_plan();
    mode = ModeStream;
    fork
      random_traffic(400, 50);
      begin
        repeat ($urandom_range(50, 600)) @(posedge clk);
      end
    join_any
    disable fork;

    rst_n           <= 1'b0;
    burst.req_valid <= 1'b0;
    repeat (3) @(posedge clk);
    expected_rsp.delete();
    expected_write.delete();
    inflight.delete();
    accept_cycle.delete();
    responses = accepted;
    has_row.delete();
    pending_new.delete();
    previous_valid = 0;

    // The unit takes no request until a plan has been set up
    request = make_request(5, random_class(), random_target());
    rst_n           <= 1'b1;
    burst.req_valid <= 1'b1;
    burst.req       <= request;
    repeat (8) begin
      @(posedge clk);
      if (burst.req_ready !== 1'b0 || burst.rsp_valid !== 1'b0 || planwr.wr_valid !== 1'b0) begin
        fail("placer active after reset before a plan start");
      end
    end
    pulse_compute();
    do @(posedge clk); while (!burst.req_ready);
    note_accept(request);
    burst.req_valid <= 1'b0;
    drain();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);

    model = new(Carriers, Units, Classes);
    foreach (interval_min[m, o]) begin
      interval_min[m][o] = 1 << 30;
      interval_max[m][o] = 0;
    end
    latency_min           = 1 << 30;
    latency_max           = 0;
    cycle                 = 0;
    last_progress         = 0;

    rst_n                 = 1'b0;
    burst.req_valid       = 1'b0;
    burst.req             = '0;
    plan.compute          = 1'b0;
    plan.target           = '0;
    plan.bank             = 1'b0;
    plan.abort            = 1'b0;
    tables.epoch          = '0;
    tables.carrier_enable = '0;
    tables.carrier_class  = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Directed
    case_last_unit();
    case_full_class();
    for (int k = 0; k < Classes; k++) case_guard(k);
    case_target_in_group('{4}, 4);
    case_target_in_group('{4, 20}, 20);
    case_target_in_group('{4, 40}, 40);
    case_target_in_group('{4, 10}, 10);

    // Random plans
    for (int p = 0; p < RandomPlans; p++) begin
      int pool;
      int count;
      random_carriers();
      start_plan();
      mode  = issue_mode_e'($urandom_range(0, 3));
      pool  = (p % 4 == 0) ? $urandom_range(2, 12) : $urandom_range(20, 1500);
      count = (model.total_slots() * $urandom_range(60, 160)) / 100 + $urandom_range(1, 50);
      random_traffic(count, pool);
    end

    case_reset();
    for (int p = 0; p < 2; p++) begin
      random_carriers();
      start_plan();
      mode = ModeStream;
      random_traffic(1000, 400);
    end

    // Summary
    $display("oc_place_tb: %0d bursts placed, %0d searches failed", placed_total, failed_total);
    $display("oc_place_tb: %0d placed with a seeded row, %0d at the last unit, %0d after wrapping",
             seeded_placed, last_unit_placed, wrapped_placed);
    $display(
        "oc_place_tb: %0d requests for the row placed 4 cycles before, %0d for 5 cycles before",
        same_row_at[4], same_row_at[5]);
    $display("oc_place_tb: %0d requests for a row handed out in the same cycle", new_row_at_4);
    $display("oc_place_tb: response latency %0d to %0d cycles", latency_min, latency_max);
    foreach (interval_count[m, o]) begin
      string issue;
      string outcome;
      case (m)
        ModeStream:    issue = "back-to-back";
        ModeDependent: issue = "after the response";
        default:       issue = "in the response cycle";
      endcase
      outcome = (o != 0) ? "placed" : "failed";
      if (interval_count[m][o] != 0) begin
        $display(
            "oc_place_tb: %s, %s search: %0.2f cycles per request (min %0d, max %0d, %0d samples)",
            issue, outcome, real'(interval_sum[m][o]) / real'(interval_count[m][o]),
            interval_min[m][o], interval_max[m][o], interval_count[m][o]);
      end
    end
    $display("oc_place_tb: class free flags checked at %0d responses", free_checks);
    $display("oc_place_tb: %0d checks passed", passed);
    if (failed == 0) begin
      $display("oc_place_tb: PASS");
    end else begin
      $display("oc_place_tb: FAIL, %0d errors", failed);
      $fatal(1);
    end
    $finish;
  end

endmodule
