// =============================================================================
// oc_seq_tb.sv : superframe sequencer unit testbench
// =============================================================================

`timescale 1ns / 1ps

module oc_seq_tb;
  import oc_pkg::*;

  localparam int unsigned TickCycles = 4;
  localparam int unsigned SfCycles = TickCycles * NumUnits;
  localparam int unsigned Slack = 4;
  localparam int unsigned Watchdog = 3_000_000;

  typedef enum int {
    AllocIdle,
    AllocScan,
    AllocPasses
  } alloc_state_e;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================
  logic           clk;
  logic           rst_n;
  logic           hub_tick;
  logic           hub_sf_sync;
  logic [SfW-1:0] hub_sf_number;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  oc_plan_ctrl_if plan ();
  oc_commit_if commit ();
  oc_tables_if tables ();
  oc_event_if events ();

  oc_seq dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .hub_tick     (hub_tick),
      .hub_sf_sync  (hub_sf_sync),
      .hub_sf_number(hub_sf_number),
      .plan         (plan.seq),
      .commit       (commit.seq),
      .tables       (tables.user),
      .events       (events.seq)
  );

  // ===========================================================================
  // Configuration
  // ===========================================================================
  logic        [    LeadW-1:0] cfg_lead;
  logic        [    LeadW-1:0] cfg_min_lead;
  logic        [DeadlineW-1:0] cfg_deadline;
  int unsigned                 cfg_age;

  always_comb begin
    tables.cfg          = '0;
    tables.cfg.lead     = cfg_lead;
    tables.cfg.min_lead = cfg_min_lead;
    tables.cfg.deadline = cfg_deadline;
  end

  assign tables.carrier_enable  = '0;
  assign tables.carrier_class   = '0;
  assign tables.modcod_esn0_req = '0;
  assign tables.modcod_payload  = '0;
  assign tables.modcod_recip    = '0;
  assign tables.group_guarantee = '0;
  assign tables.group_cap       = '0;
  assign tables.group_weight    = '0;
  assign tables.epoch           = '0;

  function automatic int unsigned late_lead();
    return (cfg_min_lead < cfg_lead) ? cfg_min_lead : cfg_lead;
  endfunction

  // Serial compare: a is at or after b
  function automatic bit at_or_after(sf_t a, sf_t b);
    sf_t diff;
    diff = a - b;
    return !diff[SfW-1];
  endfunction

  // ===========================================================================
  // Hub time source
  // ===========================================================================
  logic        hub_running;
  int unsigned hub_divider;
  sf_t         true_sf;
  int unsigned true_unit;
  int          jump_pending;
  int          bad_number_pending;
  bit          stray_sync_pending;

  always @(posedge clk) begin
    hub_tick    <= 1'b0;
    hub_sf_sync <= 1'b0;
    if (hub_running) begin
      if (hub_divider == TickCycles - 1) begin
        hub_divider <= 0;
        hub_tick    <= 1'b1;
        if (true_unit == NumUnits - 1) begin
          true_unit = 0;
          true_sf = true_sf + 1 + jump_pending;
          jump_pending = 0;
          hub_sf_sync   <= 1'b1;
          hub_sf_number <= true_sf + bad_number_pending;
          bad_number_pending = 0;
        end else begin
          true_unit = true_unit + 1;
          if (stray_sync_pending && (true_unit == 100)) begin
            hub_sf_sync   <= 1'b1;
            hub_sf_number <= true_sf;
            stray_sync_pending = 0;
          end
        end
      end else begin
        hub_divider <= hub_divider + 1;
      end
    end
  end

  // ===========================================================================
  // Reference time count
  // ===========================================================================
  // The reference takes the hub inputs one cycle late, as the unit registers
  // them, so both counts move on the same edge. It is stepped at the end of
  // the scoreboard block below, after the checks of that edge.
  logic        tick_d;
  logic        sync_d;
  sf_t         number_d;
  bit          ref_valid;
  sf_t         ref_sf;
  int unsigned ref_unit;
  bit          cand_armed;
  sf_t         cand_sf;
  int unsigned cand_unit;
  int unsigned ref_faults;
  int unsigned ref_realigns;
  int unsigned drain_realigns;
  int unsigned sf_age;
  sf_t         expected_next;
  bit          retarget_pending;
  bit          retarget_first;
  bit          planned          [sf_t];
  bit          active;
  bit          computed;

  task automatic step_reference();
    bit wrap;
    bit agrees;
    sf_age++;

    // next_target follows a new count one edge later
    if (retarget_pending) begin
      sf_t ahead;
      ahead = expected_next - ref_sf;
      if (retarget_first || (ahead == 0) || (ahead > 2 * cfg_lead)) begin
        expected_next = ref_sf + cfg_lead;
        planned.delete();
      end
      retarget_pending = 1'b0;
    end

    if (tick_d || sync_d) begin
      wrap   = tick_d && (ref_unit == NumUnits - 1);
      agrees = sync_d && wrap && (number_d == ref_sf + 1);
      if (!ref_valid) begin
        if (sync_d) begin
          ref_valid = 1'b1;
          ref_sf = number_d;
          ref_unit = 0;
          sf_age = 0;
          retarget_pending = 1'b1;
          retarget_first = 1'b1;
        end
      end else begin
        if (tick_d) begin
          ref_unit = wrap ? 0 : ref_unit + 1;
          if (wrap) begin
            ref_sf = ref_sf + 1;
            sf_age = 0;
          end
        end
        if (sync_d && !agrees) begin
          ref_faults++;
          if (cand_armed && tick_d && (cand_unit == NumUnits - 1) &&
              (number_d == cand_sf + 1)) begin
            ref_sf = number_d;
            ref_unit = 0;
            sf_age = 0;
            cand_armed = 1'b0;
            ref_realigns++;
            if (active && !computed) begin
              drain_realigns++;
            end
            retarget_pending = 1'b1;
            retarget_first   = 1'b0;
          end else begin
            cand_armed = 1'b1;
            cand_sf = number_d;
            cand_unit = 0;
          end
        end else if (sync_d) begin
          cand_armed = 1'b0;
        end else if (cand_armed && tick_d) begin
          if (cand_unit == NumUnits - 1) begin
            cand_armed = 1'b0;
          end else begin
            cand_unit++;
          end
        end
      end
    end
    tick_d   = hub_tick;
    sync_d   = hub_sf_sync;
    number_d = hub_sf_number;
  endtask

  // ===========================================================================
  // Environment: command queue, terminal store, allocator, plan writer
  // ===========================================================================
  int unsigned  swap_delay_max;
  int unsigned  drain_delay_min;
  int unsigned  drain_delay_max;
  int unsigned  scan_cycles_max;
  int unsigned  pass_cycles_min;
  int unsigned  pass_cycles_max;
  int unsigned  emit_cycles_max;
  bit           alloc_stall;
  bit           out_stall;

  int           swap_left;
  int           drain_left;
  alloc_state_e alloc_state;
  int           alloc_left;
  bit           alloc_aborted;
  int           emit_left       [NumBanks];

  always @(posedge clk) begin
    if (!rst_n) begin
      commit.swap_done   <= 1'b0;
      plan.term_drained  <= 1'b0;
      plan.scan_done     <= 1'b0;
      plan.cra_done      <= 1'b0;
      plan.done          <= 1'b0;
      plan.done_cra_only <= 1'b0;
      plan.bank_free     <= '1;
      swap_left   = -1;
      drain_left  = -1;
      alloc_state = AllocIdle;
      emit_left   = '{-1, -1};
    end else begin
      commit.swap_done <= 1'b0;
      plan.scan_done   <= 1'b0;
      plan.cra_done    <= 1'b0;
      plan.done        <= 1'b0;

      // Command queue drain and bank swap
      if (commit.swap_req) begin
        swap_left = $urandom_range(swap_delay_max, 0);
      end else if (swap_left == 0) begin
        commit.swap_done <= 1'b1;
        swap_left = -1;
      end else if (swap_left > 0) begin
        swap_left--;
      end

      // Ingest drain
      if (plan.start) begin
        drain_left = $urandom_range(drain_delay_max, drain_delay_min);
      end else if (!plan.hold) begin
        plan.term_drained <= 1'b0;
        drain_left = -1;
      end else if (drain_left == 0) begin
        plan.term_drained <= 1'b1;
      end else if (drain_left > 0) begin
        drain_left--;
      end

      // Allocator
      if (plan.abort) begin
        alloc_aborted = 1'b1;
        if ((alloc_state == AllocPasses) && (alloc_left > 2)) begin
          alloc_left = 2;
        end
      end
      case (alloc_state)
        AllocIdle: begin
          if (plan.compute) begin
            alloc_state = AllocScan;
            alloc_left = $urandom_range(scan_cycles_max, 1);
            alloc_aborted = 1'b0;
          end
        end
        AllocScan: begin
          if (alloc_left == 0) begin
            plan.scan_done <= 1'b1;
            alloc_state = AllocPasses;
            if (alloc_aborted) begin
              alloc_left = 2;
            end else if (alloc_stall) begin
              alloc_left = 32'h7fff_ffff;
            end else begin
              alloc_left = $urandom_range(pass_cycles_max, pass_cycles_min);
            end
          end else begin
            alloc_left--;
          end
        end
        AllocPasses: begin
          if (alloc_left == 0) begin
            plan.done          <= 1'b1;
            plan.done_cra_only <= alloc_aborted;
            alloc_state = AllocIdle;
          end else begin
            alloc_left--;
          end
        end
        default: alloc_state = AllocIdle;
      endcase

      // Plan writer banks
      if (plan.start) begin
        plan.bank_free[plan.bank] <= 1'b0;
      end
      if (plan.ready) begin
        emit_left[plan.ready_bank] = $urandom_range(emit_cycles_max, 1);
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (emit_left[bank] == 0) begin
          if (!out_stall) begin
            plan.bank_free[bank] <= 1'b1;
            emit_left[bank] = -1;
          end
        end else if (emit_left[bank] > 0) begin
          emit_left[bank]--;
        end
      end
    end
  end

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  int unsigned cycle;
  int unsigned errors;
  int unsigned plans_started;
  int unsigned plans_done;
  int unsigned plans_skipped;
  int unsigned plans_aborted;
  int unsigned faults_seen;
  int unsigned idle_ready_cycles;

  bit          aborted;
  bit          cra_only;
  bit          started_since_reset;
  sf_t         plan_target;
  logic        plan_bank;
  int unsigned start_cycle;
  int unsigned compute_cycle;
  int unsigned plan_deadline;
  int          late_cycle;
  sf_t         sf_prev;

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      active = 1'b0;
      started_since_reset = 1'b0;
      idle_ready_cycles = 0;
      tick_d = 1'b0;
      sync_d = 1'b0;
      ref_valid = 1'b0;
      ref_sf = '0;
      ref_unit = 0;
      cand_armed = 1'b0;
      retarget_pending = 1'b0;
      sf_age = 0;
    end else begin
      int unsigned lead_now;
      int unsigned late_now;
      lead_now = cfg_lead;
      late_now = late_lead();
      cfg_age++;

      // Time count
      if (commit.time_valid !== ref_valid) begin
        fail($sformatf("time_valid %0b, expected %0b", commit.time_valid, ref_valid));
      end
      if (ref_valid && (plan.current_sf !== ref_sf)) begin
        fail($sformatf("current_sf %0h, expected %0h", plan.current_sf, ref_sf));
      end
      if (events.time_fault) begin
        faults_seen++;
      end

      // No event before the first plan
      if (!started_since_reset && (events.plan_done || events.plan_cra_only ||
                                   events.plan_skipped || events.time_fault)) begin
        fail("event pulse after reset before any plan started");
      end

      // Start
      if (plan.start) begin
        plans_started++;
        started_since_reset = 1'b1;
        if (active) begin
          fail("start while a plan is active");
        end
        if (plan.target !== expected_next) begin
          fail($sformatf("start of %0h, expected target %0h", plan.target, expected_next));
        end
        if (planned.exists(plan.target)) begin
          fail($sformatf("target %0h planned twice", plan.target));
        end
        if (cfg_age > Slack) begin
          if (!at_or_after(sf_prev + lead_now, plan.target)) begin
            fail($sformatf("target %0h started beyond the lead of %0h", plan.target, sf_prev));
          end
          if (!at_or_after(plan.target, sf_prev + late_now)) begin
            fail($sformatf("late target %0h started at %0h", plan.target, sf_prev));
          end
        end
        planned[plan.target] = 1'b1;
        active               = 1'b1;
        computed             = 1'b0;
        aborted              = 1'b0;
        plan_target          = plan.target;
        plan_bank            = plan.bank;
        start_cycle          = cycle;
        plan_deadline        = cfg_deadline;
        late_cycle           = -1;
      end

      // Skip
      if (events.plan_skipped) begin
        plans_skipped++;
        if (commit.next_target !== expected_next + 1'b1) begin
          fail($sformatf("skip left next_target %0h after %0h", commit.next_target, expected_next));
        end
        if ((cfg_age > Slack) && at_or_after(expected_next, sf_prev + late_now)) begin
          fail($sformatf("target %0h skipped at %0h but was not late", expected_next, sf_prev));
        end
        expected_next = expected_next + 1;
      end

      // Compute
      if (plan.compute) begin
        computed = 1'b1;
        compute_cycle = cycle;
        if (expected_next == plan_target) begin
          expected_next = plan_target + 1;
        end
      end

      // Deadline
      if (active && (late_cycle < 0) && !at_or_after(plan_target, ref_sf + late_now)) begin
        late_cycle = cycle;
      end
      if (plan.abort) begin
        plans_aborted++;
        if (!active || !computed || aborted) begin
          fail("abort outside a computation or repeated");
        end else if ((cycle - start_cycle < plan_deadline) &&
                     ((late_cycle < 0) || (cycle < late_cycle))) begin
          fail($sformatf(
               "abort after %0d cycles before deadline %0d", cycle - start_cycle, plan_deadline));
        end
        aborted = 1'b1;
      end
      if (active && computed && !aborted && !plan.done && (cycle > compute_cycle + Slack)) begin
        if (cycle - start_cycle > plan_deadline + Slack) begin
          fail($sformatf(
               "no abort %0d cycles after start, deadline %0d", cycle - start_cycle, plan_deadline
               ));
        end
        if ((late_cycle >= 0) && (cycle > late_cycle + Slack)) begin
          fail($sformatf("no abort although target %0h became late", plan_target));
        end
      end

      // Done
      // An abort in the cycle of done comes too late to change the plan
      if (active && plan.done) begin
        if (!computed) begin
          fail("done before compute");
        end
        active   = 1'b0;
        cra_only = plan.done_cra_only;
      end
      if (plan.ready) begin
        plans_done++;
        if (plan.ready_bank !== plan_bank) begin
          fail("ready for the wrong bank");
        end
        if (plan.ready_cra_only !== cra_only) begin
          fail("ready_cra_only does not follow done_cra_only");
        end
        if (!events.plan_done || (events.plan_cra_only !== cra_only)) begin
          fail("plan_done or plan_cra_only event missing");
        end
        if (events.plan_cycles !== cycle - 1 - start_cycle) begin
          fail($sformatf(
               "plan_cycles %0d, expected %0d", events.plan_cycles, cycle - 1 - start_cycle));
        end
      end

      // Progress when every start condition holds
      if (!active && ref_valid && (|plan.bank_free) && (sf_age > 2) && (cfg_age > Slack) &&
          at_or_after(
              ref_sf + lead_now, expected_next
          ) && !plan.start && !events.plan_skipped) begin
        idle_ready_cycles++;
        if (idle_ready_cycles > Slack) begin
          fail($sformatf("no start or skip of %0h at %0h", expected_next, ref_sf));
          idle_ready_cycles = 0;
        end
      end else begin
        idle_ready_cycles = 0;
      end

      sf_prev = plan.current_sf;
      step_reference();
    end
  end

  // ===========================================================================
  // Waits and expectations
  // ===========================================================================
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_sf(int unsigned count);
    repeat (count * SfCycles) @(posedge clk);
  endtask

  task automatic set_config(int unsigned lead, int unsigned min_lead, int unsigned deadline);
    @(posedge clk);
    cfg_lead     <= LeadW'(lead);
    cfg_min_lead <= LeadW'(min_lead);
    cfg_deadline <= DeadlineW'(deadline);
    cfg_age = 0;
  endtask

  task automatic set_timing(int unsigned swap, int unsigned drain, int unsigned scan,
                            int unsigned pass_min, int unsigned pass_max, int unsigned emit);
    swap_delay_max  = swap;
    drain_delay_min = 0;
    drain_delay_max = drain;
    scan_cycles_max = scan;
    pass_cycles_min = pass_min;
    pass_cycles_max = pass_max;
    emit_cycles_max = emit;
  endtask

  task automatic wait_idle();
    int unsigned guard;
    guard = 0;
    while ((active || (alloc_state != AllocIdle)) && (guard < 20 * SfCycles)) begin
      @(posedge clk);
      guard++;
    end
    if (active) begin
      fail("plan did not finish");
    end
  endtask

  task automatic expect_equal(string what, int unsigned seen, int unsigned expected);
    if (seen != expected) begin
      fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
    end else begin
      $display("  %s: %0d", what, seen);
    end
  endtask

  task automatic expect_at_least(string what, int unsigned seen, int unsigned minimum);
    if (seen < minimum) begin
      fail($sformatf("%s: %0d, expected at least %0d", what, seen, minimum));
    end else begin
      $display("  %s: %0d", what, seen);
    end
  endtask

  task automatic expect_time_true();
    if (ref_sf !== true_sf) begin
      fail($sformatf("count %0h does not follow hub time %0h", ref_sf, true_sf));
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_normal();
    int unsigned started;
    $display("normal planning");
    started = plans_started;
    wait_sf(10);
    expect_at_least("plans started in 10 superframes", plans_started - started, 9);
    expect_equal("skips", plans_skipped, 0);
    expect_equal("time faults", faults_seen, 0);
  endtask

  task automatic test_bad_sync();
    int unsigned faults;
    int unsigned started;
    $display("corrupted and stray syncs");
    faults = faults_seen;
    started = plans_started;
    bad_number_pending = 7;
    wait_sf(2);
    stray_sync_pending = 1;
    wait_sf(3);
    expect_equal("time faults", faults_seen - faults, 2);
    expect_equal("realignments", ref_realigns, 0);
    expect_at_least("plans started meanwhile", plans_started - started, 4);
    expect_time_true();
  endtask

  task automatic test_jump(int offset, int unsigned expected_faults);
    int unsigned faults;
    int unsigned realigns;
    int unsigned started;
    $display("hub time jump by %0d", offset);
    faults = faults_seen;
    realigns = ref_realigns;
    jump_pending = offset;
    wait_sf(3);
    started = plans_started;
    expect_equal("time faults", faults_seen - faults, expected_faults);
    expect_equal("realignments", ref_realigns - realigns, 1);
    expect_time_true();
    wait_sf(6);
    expect_at_least("plans after realignment", plans_started - started, 3);
  endtask

  // A realignment while a plan drains must not move next_target past the
  // plan when it was kept, nor undo a reset when it was not.
  task automatic test_realign_in_drain(int offset);
    int unsigned realigns;
    int unsigned in_drain;
    $display("realignment during a drain, jump by %0d", offset);
    wait_idle();
    realigns = ref_realigns;
    in_drain = drain_realigns;
    drain_delay_min = SfCycles + 100;
    drain_delay_max = SfCycles + 200;
    jump_pending = offset;
    wait_sf(3);
    set_timing(20, 20, 100, 10, 300, 200);
    expect_equal("realignments", ref_realigns - realigns, 1);
    expect_equal("realignments while draining", drain_realigns - in_drain, 1);
    wait_sf(4);
    expect_time_true();
  endtask

  task automatic test_skip();
    int unsigned skipped;
    $display("plan writer stall and late skips");
    skipped   = plans_skipped;
    out_stall = 1'b1;
    wait_sf(8);
    out_stall = 1'b0;
    wait_sf(2);
    expect_at_least("targets skipped", plans_skipped - skipped, 2);
  endtask

  task automatic test_deadline_cycles();
    int unsigned aborts;
    $display("deadline by cycles");
    wait_idle();
    aborts = plans_aborted;
    set_config(4, 2, 300);
    alloc_stall = 1'b1;
    wait_sf(3);
    alloc_stall = 1'b0;
    wait_idle();
    set_config(4, 2, 800000);
    expect_at_least("aborts", plans_aborted - aborts, 2);
  endtask

  task automatic test_deadline_late();
    int unsigned aborts;
    $display("deadline by min_lead");
    wait_idle();
    aborts = plans_aborted;
    set_config(4, 2, 24'hFF_FFFF);
    alloc_stall = 1'b1;
    wait_sf(5);
    alloc_stall = 1'b0;
    wait_idle();
    expect_at_least("aborts", plans_aborted - aborts, 1);
    wait_sf(2);
  endtask

  task automatic test_lead_change();
    int unsigned started;
    $display("lead changes");
    started = plans_started;
    set_config(9, 3, 800000);
    wait_sf(2);
    expect_at_least("plans after a longer lead", plans_started - started, 6);
    started = plans_started;
    set_config(3, 2, 800000);
    wait_sf(5);
    expect_equal("plans while a shorter lead waits", plans_started - started, 0);
    wait_sf(5);
    expect_at_least("plans once time catches up", plans_started - started, 2);
    set_config(4, 12, 800000);
    wait_sf(4);
    set_config(4, 2, 800000);
  endtask

  task automatic test_random(int unsigned superframes);
    $display("random timing over %0d superframes", superframes);
    for (int unsigned index = 0; index < superframes; index++) begin
      int unsigned choice;
      choice = $urandom_range(99);
      if (choice < 4) begin
        bad_number_pending = $urandom_range(50, 1);
      end else if (choice < 7) begin
        stray_sync_pending = 1;
      end else if (choice < 9) begin
        jump_pending = $urandom_range(6, 1) - 3;
      end
      set_timing($urandom_range(40), $urandom_range(40), $urandom_range(400, 20), 0, $urandom_range(
                 2000), $urandom_range(3000));
      if ($urandom_range(9) == 0) begin
        set_config($urandom_range(8, 1), $urandom_range(8, 1), $urandom_range(4000, 200));
      end
      wait_sf(1);
    end
    set_timing(20, 20, 100, 10, 300, 200);
    set_config(4, 2, 800000);
    wait_sf(3);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) begin
      test = "all";
    end
    errors = 0;
    cycle = 0;
    ref_faults = 0;
    ref_realigns = 0;
    drain_realigns = 0;
    hub_running = 1'b0;
    hub_divider = 0;
    hub_tick = 1'b0;
    hub_sf_sync = 1'b0;
    hub_sf_number = '0;
    true_sf = 24'hFF_FFF0 - 1;
    true_unit = NumUnits - 1;
    jump_pending = 0;
    bad_number_pending = 0;
    stray_sync_pending = 0;
    alloc_stall = 1'b0;
    out_stall = 1'b0;
    cfg_lead = 4;
    cfg_min_lead = 2;
    cfg_deadline = 800000;
    cfg_age = 0;
    set_timing(20, 20, 100, 10, 300, 200);

    rst_n = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(50);
    hub_running = 1'b1;
    wait_sf(1);

    test_normal();
    if ((test == "all") || (test == "time")) begin
      test_bad_sync();
      test_jump(1000, 2);
      test_jump(2, 2);
      test_jump(-3, 2);
      test_jump(-1000, 2);
      test_jump(-4, 2);
      test_jump(-5, 2);
      test_realign_in_drain(2);
      test_realign_in_drain(-1000);
    end
    if ((test == "all") || (test == "plans")) begin
      test_skip();
      test_deadline_cycles();
      test_deadline_late();
      test_lead_change();
    end
    if ((test == "all") || (test == "random")) begin
      test_random(40);
    end

    expect_equal("time faults against the reference", faults_seen, ref_faults);
    $display("plans started %0d, done %0d, skipped %0d, aborted %0d", plans_started, plans_done,
             plans_skipped, plans_aborted);
    if (errors == 0) begin
      $display("oc_seq_tb: PASS");
    end else begin
      $display("oc_seq_tb: FAIL, %0d errors", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = Watchdog;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", limit);
  end

endmodule
