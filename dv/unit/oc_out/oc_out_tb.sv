// =============================================================================
// oc_out_tb.sv : plan writer unit testbench
// =============================================================================

`timescale 1ns / 1ps

module oc_out_tb;
  import oc_pkg::*;
  import oc_out_tb_pkg::*;

  localparam int unsigned Watchdog = 2_000_000;
  localparam sf_t CurrentSf = 24'h00_1234;

  typedef struct {
    bit          dropped;
    int unsigned records;
    int unsigned vbdc;
  } plan_event_t;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================
  logic                clk;
  logic                rst_n;
  logic [   PlanW-1:0] m_plan_tdata;
  logic                m_plan_tvalid;
  logic                m_plan_tready;
  logic                m_plan_tlast;
  logic [   ListW-1:0] m_list_tdata;
  logic [CarrierW-1:0] m_list_tdest;
  logic                m_list_tvalid;
  logic                m_list_tready;
  logic                m_list_tlast;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  oc_planwr_if planwr ();
  oc_plan_ctrl_if plan ();
  oc_event_if events ();

  oc_out dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_plan_tdata (m_plan_tdata),
      .m_plan_tvalid(m_plan_tvalid),
      .m_plan_tready(m_plan_tready),
      .m_plan_tlast (m_plan_tlast),
      .m_list_tdata (m_list_tdata),
      .m_list_tdest (m_list_tdest),
      .m_list_tvalid(m_list_tvalid),
      .m_list_tready(m_list_tready),
      .m_list_tlast (m_list_tlast),
      .planwr       (planwr.out),
      .plan         (plan.out),
      .events       (events.out)
  );

  // ===========================================================================
  // Stream sinks
  // ===========================================================================
  int unsigned plan_ready_percent;
  int unsigned list_ready_percent;
  bit          plan_stall;
  bit          list_stall;

  always @(posedge clk) begin
    m_plan_tready <= !plan_stall && ($urandom_range(99) < plan_ready_percent);
    m_list_tready <= !list_stall && ($urandom_range(99) < list_ready_percent);
  end

  // Long stalls with short openings, while enabled
  bit plan_bursts;
  bit list_bursts;

  task automatic stall_bursts(ref bit enable, ref bit stall);
    forever begin
      @(posedge clk);
      if (enable) begin
        int unsigned length;
        length = $urandom_range(3000, 500);
        stall = 1'b1;
        while ((length > 0) && enable) begin
          @(posedge clk);
          length--;
        end
        stall = 1'b0;
        repeat ($urandom_range(40, 1)) @(posedge clk);
      end
    end
  endtask

  initial begin
    plan_bursts = 1'b0;
    list_bursts = 1'b0;
  end

  initial stall_bursts(plan_bursts, plan_stall);
  initial stall_bursts(list_bursts, list_stall);

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  plan_beat_t                 plan_expected   [       $];
  list_beat_t                 list_expected   [       $];
  plan_event_t                event_expected  [       $];
  int unsigned                plan_left       [int unsigned];
  int unsigned                list_left       [int unsigned];
  int unsigned                bank_plan       [NumBanks];
  int unsigned                plan_owner      [       $];
  int unsigned                list_owner      [       $];
  logic        [NumBanks-1:0] free_seen;

  int unsigned                cycle;
  int unsigned                errors;
  int unsigned                plan_beats;
  int unsigned                list_beats;
  int unsigned                plans_emitted;
  int unsigned                plans_dropped;
  int unsigned                plan_last_cycle;
  int unsigned                list_last_cycle;
  int unsigned                plan_first      [int unsigned];
  int unsigned                plan_end        [int unsigned];
  int unsigned                list_first      [int unsigned];
  int unsigned                list_end        [int unsigned];
  int unsigned                decisions;
  int unsigned                handoff_cycle   [       $];
  bit                         handoff_idle    [       $];
  int unsigned                decision_worst;

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // Plan stream
      if (m_plan_tvalid && m_plan_tready) begin
        plan_beats++;
        plan_last_cycle = cycle;
        if (plan_expected.size() == 0) begin
          fail("unexpected plan beat");
        end else begin
          plan_beat_t  expected;
          int unsigned owner;
          expected = plan_expected.pop_front();
          owner = plan_owner.pop_front();
          if ((m_plan_tdata !== expected.data) || (m_plan_tlast !== expected.last)) begin
            fail($sformatf(
                 "plan beat %h last %0b, expected %h last %0b",
                 m_plan_tdata,
                 m_plan_tlast,
                 expected.data,
                 expected.last
                 ));
          end
          if (!plan_first.exists(owner)) begin
            plan_first[owner] = cycle;
          end
          plan_left[owner]--;
          if (plan_left[owner] == 0) begin
            plan_end[owner] = cycle;
          end
        end
      end

      // Burst-list stream
      if (m_list_tvalid && m_list_tready) begin
        list_beats++;
        list_last_cycle = cycle;
        if (list_expected.size() == 0) begin
          fail("unexpected list beat");
        end else begin
          list_beat_t  expected;
          int unsigned owner;
          expected = list_expected.pop_front();
          owner = list_owner.pop_front();
          if ((m_list_tdata !== expected.data) || (m_list_tdest !== expected.dest) ||
              (m_list_tlast !== expected.last)) begin
            fail($sformatf(
                 "list beat %h dest %0d last %0b, expected %h dest %0d last %0b",
                 m_list_tdata,
                 m_list_tdest,
                 m_list_tlast,
                 expected.data,
                 expected.dest,
                 expected.last
                 ));
          end
          if (!list_first.exists(owner)) begin
            list_first[owner] = cycle;
          end
          list_left[owner]--;
          if (list_left[owner] == 0) begin
            list_end[owner] = cycle;
          end
        end
      end

      // Hand-offs, and whether the streams were idle at them
      if (plan.ready) begin
        handoff_cycle.push_back(cycle);
        handoff_idle.push_back(plan.bank_free[!plan.ready_bank]);
      end

      // Events
      if (events.plan_emitted || events.plan_dropped) begin
        decisions++;
        if (plan.decision_parity !== decisions[0]) begin
          fail("decision parity does not follow the plan events");
        end
        if (handoff_cycle.size() != 0) begin
          int unsigned handed;
          handed = handoff_cycle.pop_front();
          if (handoff_idle.pop_front() && (cycle - handed > decision_worst)) begin
            decision_worst = cycle - handed;
          end
        end
        if (event_expected.size() == 0) begin
          fail("unexpected plan event");
        end else begin
          plan_event_t expected;
          expected = event_expected.pop_front();
          if (plan.decision_emitted !== !expected.dropped) begin
            fail($sformatf("decision for the allocator %0b, expected %0b",
                           plan.decision_emitted, !expected.dropped));
          end
          if (expected.dropped) begin
            plans_dropped++;
            if (!events.plan_dropped || !events.vbdc_dropped ||
                (events.vbdc_bytes != expected.vbdc)) begin
              fail($sformatf(
                   "drop event wrong, bytes %0d expected %0d", events.vbdc_bytes, expected.vbdc));
            end
          end else begin
            plans_emitted++;
            if (!events.plan_emitted || !events.vbdc_granted ||
                (events.plan_records != expected.records) ||
                (events.vbdc_bytes != expected.vbdc)) begin
              fail($sformatf(
                   "emit event wrong, records %0d bytes %0d, expected %0d and %0d",
                   events.plan_records,
                   events.vbdc_bytes,
                   expected.records,
                   expected.vbdc
                   ));
            end
          end
        end
      end

      // A bank is released only when at most the last beat of each stream is
      // still in its output register
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (plan.bank_free[bank] && !free_seen[bank]) begin
          if ((plan_left[bank_plan[bank]] > 1) || (list_left[bank_plan[bank]] > 1)) begin
            fail($sformatf(
                 "bank %0d released with %0d plan and %0d list beats left",
                 bank,
                 plan_left[bank_plan[bank]],
                 list_left[bank_plan[bank]]
                 ));
          end
        end
      end
      free_seen = plan.bank_free;
    end else begin
      free_seen = '1;
      decisions = 0;
      handoff_cycle.delete();
      handoff_idle.delete();
    end
  end

  // ===========================================================================
  // Plan source
  // ===========================================================================
  // The tests queue plan images, and one driver hands them to the unit as the
  // sequencer and the placer do.
  plan_image   pending     [$];
  bit          driving;
  logic        next_bank;
  int unsigned plan_serial;
  int unsigned plan_count;
  int unsigned ready_cycle;

  // Superframe of the next emitted plan, so that every plan has its own
  function automatic sf_t next_sf();
    plan_serial++;
    return CurrentSf + sf_t'(plan_serial);
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic plan_image new_plan(sf_t sf, bit cra_only, int unsigned write_gap);
    plan_image image;
    image           = new();
    image.sf        = sf;
    image.epoch     = epoch_t'($urandom);
    image.cra_only  = cra_only;
    image.write_gap = write_gap;
    image.serial    = plan_count;
    plan_count++;
    return image;
  endfunction

  task automatic expect_plan(plan_image image, logic bank);
    plan_event_t plan_event;
    plan_beat_t  plan_beats [$];
    list_beat_t  list_beats [$];
    plan_event.dropped = sf_at_or_after(plan.current_sf, image.sf);
    plan_event.records = image.records();
    plan_event.vbdc    = image.vbdc_bytes();
    event_expected.push_back(plan_event);
    bank_plan[bank] = image.serial;
    plan_left[image.serial] = 0;
    list_left[image.serial] = 0;
    if (!plan_event.dropped) begin
      image.plan_beats(plan_beats);
      image.list_beats(list_beats);
      foreach (plan_beats[index]) begin
        plan_expected.push_back(plan_beats[index]);
        plan_owner.push_back(image.serial);
      end
      foreach (list_beats[index]) begin
        list_expected.push_back(list_beats[index]);
        list_owner.push_back(image.serial);
      end
      plan_left[image.serial] = plan_beats.size();
      list_left[image.serial] = list_beats.size();
    end
  endtask

  initial begin
    driving = 1'b0;
    forever begin
      plan_image   image;
      logic        bank;
      int unsigned order [$];

      while ((pending.size() == 0) || !rst_n) begin
        @(posedge clk);
      end
      driving = 1'b1;
      image   = pending.pop_front();

      // Bank handoff, preferring the bank not used last
      while (!(|plan.bank_free)) begin
        @(posedge clk);
      end
      bank = plan.bank_free[next_bank] ? next_bank : !next_bank;
      next_bank = !bank;
      plan.start <= 1'b1;
      plan.bank  <= bank;
      @(posedge clk);
      plan.start <= 1'b0;
      wait_cycles($urandom_range(8, 1));

      // Metadata
      planwr.begin_plan     <= 1'b1;
      planwr.bank           <= bank;
      planwr.sf             <= image.sf;
      planwr.epoch          <= image.epoch;
      planwr.carrier_enable <= image.enabled;
      for (int carrier = 0; carrier < NumCarriers; carrier++) begin
        planwr.carrier_class[carrier] <= image.classes[carrier];
      end
      @(posedge clk);
      planwr.begin_plan <= 1'b0;
      planwr.bank       <= 1'bx;
      planwr.sf         <= 'x;
      planwr.epoch      <= 'x;

      // Entries in a random order
      order.delete();
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (image.used[slot]) begin
          order.push_back(slot);
        end
      end
      order.shuffle();
      foreach (order[index]) begin
        int unsigned gap;
        planwr.wr_valid <= 1'b1;
        planwr.wr_slot  <= slot_t'(order[index]);
        planwr.wr_entry <= image.entry[order[index]];
        @(posedge clk);
        gap = $urandom_range(image.write_gap);
        if (gap > 0) begin
          planwr.wr_valid <= 1'b0;
          planwr.wr_slot  <= 'x;
          planwr.wr_entry <= 'x;
          wait_cycles(gap);
        end
      end
      planwr.wr_valid <= 1'b0;
      planwr.wr_slot  <= 'x;
      planwr.wr_entry <= 'x;

      // Complete
      wait_cycles($urandom_range(4, 1));
      expect_plan(image, bank);
      plan.ready          <= 1'b1;
      plan.ready_bank     <= bank;
      plan.ready_cra_only <= image.cra_only;
      @(posedge clk);
      plan.ready          <= 1'b0;
      plan.ready_bank     <= 1'bx;
      plan.ready_cra_only <= 1'bx;
      ready_cycle = cycle;
      driving = 1'b0;
    end
  end

  task automatic wait_issued();
    while ((pending.size() != 0) || driving) begin
      @(posedge clk);
    end
  endtask

  task automatic wait_drained(int unsigned limit = 400000);
    int unsigned guard;
    wait_issued();
    guard = 0;
    while (((plan_expected.size() != 0) || (list_expected.size() != 0) ||
            (event_expected.size() != 0) || (plan.bank_free != '1)) && (guard < limit)) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= limit) begin
      fail($sformatf(
           "streams not drained, %0d plan and %0d list beats left",
           plan_expected.size(),
           list_expected.size()
           ));
    end
  endtask

  task automatic set_sinks(int unsigned plan_percent, int unsigned list_percent);
    plan_ready_percent = plan_percent;
    list_ready_percent = list_percent;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic report(string what, int unsigned value);
    $display("  %s: %0d", what, value);
  endtask

  task automatic test_basic();
    int unsigned densities[5] = '{0, 10, 50, 300, 1000};
    $display("basic plans at full speed");
    set_sinks(100, 100);
    foreach (densities[index]) begin
      plan_image image;
      image = new_plan(next_sf(), 1'b0, 0);
      image.random_carriers(60, 5);
      image.fill(densities[index], 40);
      pending.push_back(image);
      image = new_plan(next_sf(), 1'b1, 2);
      image.random_carriers(60, 5);
      image.fill(densities[index], 40);
      pending.push_back(image);
    end
    wait_drained();
    report("plans emitted", plans_emitted);
  endtask

  task automatic test_edges();
    plan_image image;
    $display("edge plans");
    set_sinks(100, 100);

    // No carrier at all
    image = new_plan(next_sf(), 1'b0, 0);
    image.class0_carriers(0);
    image.fill(0, 0);
    pending.push_back(image);

    // Every slot of the largest plan, written back to back
    image = new_plan(next_sf(), 1'b0, 0);
    image.largest_carriers();
    image.fill(1000, 50);
    pending.push_back(image);
    image = new_plan(next_sf(), 1'b1, 0);
    image.largest_carriers();
    image.fill(1000, 50);
    pending.push_back(image);

    // CRA-only plan without a CRA burst
    image = new_plan(next_sf(), 1'b1, 0);
    image.random_carriers(80, 5);
    image.fill(200, 0);
    pending.push_back(image);
    wait_drained();
    report("plans emitted", plans_emitted);
  endtask

  // Plans without an enabled carrier: a plan header alone and no list at
  // all, so the buffer must not wait for the list sink, which stays stalled.
  task automatic test_no_carrier();
    int unsigned list_before;
    int unsigned emitted_before;
    int unsigned release_worst;
    $display("plans without a carrier");
    wait_drained();
    set_sinks(100, 100);
    list_stall     = 1'b1;
    list_before    = list_beats;
    emitted_before = plans_emitted;
    release_worst  = 0;
    for (int index = 0; index < 6; index++) begin
      plan_image   image;
      int unsigned waited;
      image = new_plan(next_sf(), (index % 3) == 2, 0);
      image.class0_carriers(0);
      image.fill(0, 0);
      pending.push_back(image);
      wait_issued();
      waited = 0;
      while ((plan.bank_free != '1) && (waited < 1000)) begin
        @(posedge clk);
        waited++;
      end
      if (plan.bank_free != '1) begin
        fail($sformatf("plan %0d without a carrier kept its buffer", index));
      end
      if (waited > release_worst) begin
        release_worst = waited;
      end
    end
    wait_drained(2000);
    list_stall = 1'b0;
    report("cycles from ready to release, worst", release_worst);
    if (list_beats != list_before) begin
      fail($sformatf("%0d list beats from plans without a carrier", list_beats - list_before));
    end
    if (plans_emitted - emitted_before != 6) begin
      fail($sformatf("%0d of 6 plans without a carrier emitted", plans_emitted - emitted_before));
    end
  endtask

  task automatic test_drop();
    int unsigned dropped;
    $display("late plans dropped at emission");
    dropped = plans_dropped;
    set_sinks(100, 100);
    for (int index = 0; index < 8; index++) begin
      plan_image image;
      sf_t sf;
      case (index % 4)
        0: sf = CurrentSf;
        1: sf = CurrentSf - 1;
        2: sf = next_sf();
        default: sf = CurrentSf - 24'h40_0000;
      endcase
      image = new_plan(sf, index >= 4, 0);
      image.random_carriers(70, 5);
      image.fill($urandom_range(600), 30);
      pending.push_back(image);
    end
    wait_drained();
    report("plans dropped", plans_dropped - dropped);
    if (plans_dropped - dropped != 6) begin
      fail("expected 6 dropped plans");
    end
  endtask

  task automatic test_throughput();
    plan_image   image;
    int unsigned records;
    $display("throughput with one stream stalled");
    wait_drained();
    image = new_plan(next_sf(), 1'b0, 0);
    image.class0_carriers(12);
    image.fill(500, 50);
    records = image.records();
    report("records", records);

    // Plan stream alone
    set_sinks(100, 100);
    list_stall = 1'b1;
    pending.push_back(image);
    wait_issued();
    while (plan_expected.size() != 0) begin
      @(posedge clk);
    end
    report("plan stream cycles, list stalled", plan_last_cycle - ready_cycle);
    if (plan_last_cycle - ready_cycle > records + records / 16 + 16) begin
      fail("plan stream slower than one beat per cycle");
    end

    // Burst lists alone
    plan_stall  = 1'b1;
    list_stall  = 1'b0;
    ready_cycle = cycle;
    while (list_expected.size() != 0) begin
      @(posedge clk);
    end
    report("list stream cycles, plan stalled", list_last_cycle - ready_cycle);
    if (list_last_cycle - ready_cycle > records + 12 + records / 16 + 16) begin
      fail("list stream slower than one beat per cycle");
    end
    plan_stall = 1'b0;
    wait_drained();

    // Both streams
    image.sf = next_sf();
    pending.push_back(image);
    wait_drained();
    report("both streams cycles",
           ((plan_last_cycle > list_last_cycle) ? plan_last_cycle : list_last_cycle) - ready_cycle);
  endtask

  task automatic test_backpressure(int unsigned plans);
    $display("random backpressure over %0d plans", plans);
    for (int index = 0; index < plans; index++) begin
      plan_image image;
      case ($urandom_range(
          5
      ))
        0: set_sinks(100, 100);
        1: set_sinks($urandom_range(100, 5), $urandom_range(100, 5));
        2: set_sinks(100, $urandom_range(20, 1));
        3: set_sinks($urandom_range(20, 1), 100);
        default: set_sinks($urandom_range(100, 30), $urandom_range(100, 30));
      endcase
      image = new_plan(next_sf(), $urandom_range(3) == 0, $urandom_range(3));
      image.random_carriers($urandom_range(100, 5), 5);
      image.fill($urandom_range(1000), $urandom_range(100));
      pending.push_back(image);

      // Long stall of one stream while the other runs
      if ($urandom_range(3) == 0) begin
        if ($urandom_range(1) == 0) begin
          plan_stall = 1'b1;
        end else begin
          list_stall = 1'b1;
        end
        wait_cycles($urandom_range(12000, 2000));
        plan_stall = 1'b0;
        list_stall = 1'b0;
      end
      wait_issued();
    end
    set_sinks(100, 100);
    wait_drained();
    report("plans emitted", plans_emitted);
    report("plan beats", plan_beats);
    report("list beats", list_beats);
  endtask

  // A stream whose sink is always ready must end a plan of R records on C
  // carriers within 2R + 4 (plan) or 2R + C + 3 (lists) cycles of its first
  // beat of the plan, whatever the other sink does, and within R + 8 or
  // R + C + 7 cycles when the other sink is held low throughout.
  int unsigned plan_span_worst;
  int unsigned list_span_worst;

  task automatic check_span(plan_image image, bit check_plan, bit check_list, bit other_held = 0);
    int unsigned records;
    int unsigned carriers;
    int unsigned span;
    int unsigned bound;
    int unsigned factor;
    records  = image.records();
    carriers = $countones(image.enabled);
    factor   = other_held ? 1 : 2;
    if (check_plan) begin
      span  = plan_end[image.serial] - plan_first[image.serial];
      bound = (records == 0) ? 0 : factor * records + (other_held ? 8 : 4);
      $display("  plan stream: %0d records in %0d cycles, bound %0d", records, span, bound);
      if (span > bound) begin
        fail($sformatf("plan stream took %0d cycles, bound %0d", span, bound));
      end
      if (span > plan_span_worst) begin
        plan_span_worst = span;
      end
    end
    if (check_list) begin
      span  = list_end[image.serial] - list_first[image.serial];
      bound = factor * records + carriers + (other_held ? 7 : 3);
      $display("  list stream: %0d records on %0d carriers in %0d cycles, bound %0d", records,
               carriers, span, bound);
      if (span > bound) begin
        fail($sformatf("list stream took %0d cycles, bound %0d", span, bound));
      end
      if (span > list_span_worst) begin
        list_span_worst = span;
      end
    end
  endtask

  task automatic wait_stream_end(plan_image image, bit on_plan);
    bit ended;
    ended = 1'b0;
    while (!ended) begin
      @(posedge clk);
      ended = on_plan ? plan_end.exists(image.serial) : list_end.exists(image.serial);
    end
  endtask

  function automatic plan_image full_plan(int unsigned density_per_mille, bit cra_only);
    plan_image image;
    image = new_plan(next_sf(), cra_only, 0);
    image.full_size_carriers();
    image.fill(density_per_mille, 50);
    return image;
  endfunction

  task automatic test_rates();
    plan_image image;
    $display("stream rates at full size");
    wait_drained();
    plan_span_worst = 0;
    list_span_worst = 0;
    for (int round = 0; round < 3; round++) begin
      int unsigned density;
      bit          cra_only;
      density  = (round == 0) ? 1000 : $urandom_range(1000, 300);
      cra_only = (round == 2);

      // Both sinks always ready
      set_sinks(100, 100);
      image = full_plan(density, cra_only);
      pending.push_back(image);
      wait_drained();
      check_span(image, 1'b1, 1'b1);

      // Other sink stalled for long periods, held at random, or held low
      for (int stream = 0; stream < 2; stream++) begin
        for (int mode = 0; mode < 3; mode++) begin
          image = full_plan(density, cra_only);
          if (stream == 0) begin
            set_sinks(100, (mode == 1) ? $urandom_range(60, 1) : 100);
            list_bursts = (mode == 0);
            list_stall  = (mode == 2);
          end else begin
            set_sinks((mode == 1) ? $urandom_range(60, 1) : 100, 100);
            plan_bursts = (mode == 0);
            plan_stall  = (mode == 2);
          end
          pending.push_back(image);
          wait_issued();
          wait_stream_end(image, stream == 0);
          plan_bursts = 1'b0;
          list_bursts = 1'b0;
          plan_stall  = 1'b0;
          list_stall  = 1'b0;
          set_sinks(100, 100);
          wait_drained();
          check_span(image, stream == 0, stream == 1, mode == 2);
        end
      end
    end

    // Lists of the last carriers empty, so their headers trail the records
    for (int round = 0; round < 2; round++) begin
      set_sinks(100, 100);
      image = full_plan(1000, 1'b0);
      image.empty_from($urandom_range(8, 1));
      pending.push_back(image);
      wait_drained();
      check_span(image, 1'b1, 1'b1);
    end
    report("worst plan stream cycles", plan_span_worst);
    report("worst list stream cycles", list_span_worst);
  endtask

  task automatic test_reset();
    plan_image image;
    $display("reset during emission");
    set_sinks(50, 30);
    image = new_plan(next_sf(), 1'b0, 0);
    image.random_carriers(90, 2);
    image.fill(700, 50);
    pending.push_back(image);
    wait_issued();
    wait_cycles(300);
    rst_n <= 1'b0;
    wait_cycles(3);
    if (m_plan_tvalid || m_list_tvalid || (plan.bank_free != '1)) begin
      fail("streams or banks busy in reset");
    end
    plan_expected.delete();
    list_expected.delete();
    plan_owner.delete();
    list_owner.delete();
    event_expected.delete();
    plan_left.delete();
    list_left.delete();
    bank_plan = '{0, 0};
    rst_n <= 1'b1;
    set_sinks(100, 100);
    image = new_plan(next_sf(), 1'b0, 0);
    image.random_carriers(60, 5);
    image.fill(300, 50);
    pending.push_back(image);
    wait_drained();
    report("plans emitted", plans_emitted);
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
    plan_beats = 0;
    list_beats = 0;
    plans_emitted = 0;
    plans_dropped = 0;
    decisions = 0;
    decision_worst = 0;
    plan_left.delete();
    list_left.delete();
    bank_plan   = '{0, 0};
    plan_stall  = 1'b0;
    list_stall  = 1'b0;
    next_bank   = 1'b0;
    plan_serial = 0;
    plan_count  = 0;
    ready_cycle = 0;
    set_sinks(100, 100);
    plan.start = 1'b0;
    plan.bank = 1'b0;
    plan.current_sf = CurrentSf;
    plan.ready = 1'b0;
    plan.ready_bank = 1'b0;
    plan.ready_cra_only = 1'b0;
    planwr.begin_plan = 1'b0;
    planwr.wr_valid = 1'b0;

    rst_n = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(5);

    test_basic();
    if ((test == "all") || (test == "edges")) begin
      test_edges();
      test_no_carrier();
      test_drop();
    end
    if ((test == "all") || (test == "throughput")) begin
      test_throughput();
    end
    if ((test == "all") || (test == "backpressure")) begin
      test_backpressure(24);
    end
    if ((test == "all") || (test == "rates")) begin
      test_rates();
    end
    if ((test == "all") || (test == "reset")) begin
      test_reset();
    end

    wait_drained();
    $display("plans emitted %0d, dropped %0d, plan beats %0d, list beats %0d", plans_emitted,
             plans_dropped, plan_beats, list_beats);

    // A plan handed off to idle streams is decided before the allocator can
    // start the next scan
    report("cycles from hand-off to decision with idle streams, worst", decision_worst);
    if (decision_worst > 2) begin
      fail($sformatf("plan decided %0d cycles after its hand-off to idle streams",
                     decision_worst));
    end
    if (errors == 0) begin
      $display("oc_out_tb: PASS");
    end else begin
      $display("oc_out_tb: FAIL, %0d errors", errors);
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
