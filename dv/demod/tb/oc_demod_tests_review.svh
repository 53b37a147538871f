// =============================================================================
// oc_demod_tests_review.svh : directed tests of the plan review findings
// =============================================================================

// -----------------------------------------------------------------------------
// Common base: windows of carriers whose every simulated slot holds a record
// -----------------------------------------------------------------------------
class oc_demod_window_test extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  // Region bases and window ends of a carrier, paired in order
  function bit carrier_windows(int unsigned carrier, ref tb_ring_event_t regions[$],
                               ref tb_ring_event_t ends[$]);
    if (!tb_ring_monitor) begin
      tb_error("windows", "no ring monitor in the build, windows not checked");
      return 1'b0;
    end
    tb_ring_windows(carrier, regions, ends);
    if (regions.size() != ends.size() || regions.size() == 0) begin
      tb_error("windows", $sformatf("carrier %0d: %0d regions and %0d window ends", carrier,
                                    regions.size(), ends.size()));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // No beat is stored between the end of one window and the next window
  function void check_nothing_after_end(int unsigned carrier);
    tb_ring_event_t regions[$];
    tb_ring_event_t ends[$];
    if (!carrier_windows(carrier, regions, ends)) return;
    for (int k = 1; k < regions.size(); k++)
      if (regions[k].count != ends[k-1].count)
        tb_error("windows", $sformatf(
                 "carrier %0d: window %0d ended %s at count %0d, window %0d starts at %0d",
                 carrier, k - 1, status_name(ends[k-1].status), ends[k-1].count, k,
                 regions[k].count));
  endfunction

  // Data symbols whose last interpolation tap lies in the first `beats`
  // beats of a window, from the timing field of the burst's estimate
  static function int unsigned kept_symbols(int timing, int unsigned window, int unsigned beats);
    int          t0;
    int unsigned count;
    t0    = timing + 512;
    count = 0;
    for (int d = 0; d < int'(DataSymbols); d++) begin
      int k;
      int last;
      k    = 64 + 64 * (d / 56) + 8 + d % 56;
      last = ((t0 >> 4) + 2 * k + 2) >> 1;
      if (last - (16 - int'(window)) < int'(beats)) count++;
    end
    return count;
  endfunction

endclass

// -----------------------------------------------------------------------------
// Lists 16 superframes ahead of the samples through every table bank
// -----------------------------------------------------------------------------
class oc_demod_test_list_lead extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[2]  = 0;
    env.plan.class_of[9]  = 1;
    env.plan.class_of[11] = 0;
    env.plan.class_of[20] = 2;
    env.plan.class_of[33] = 3;
    env.plan.class_of[45] = 4;
    env.plan.class_of[58] = 5;
    env.plan.span_slots   = 1;
    env.plan.fill         = 75;
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 15.0);
    superframes = 20;
    lead        = 16;
  endfunction

  virtual function void check();
    int furthest;
    furthest = 0;
    foreach (env.lists.sent[i])
      if (env.lists.sent[i].taken_ahead > furthest) furthest = env.lists.sent[i].taken_ahead;
    tb_figure("list_lead_furthest_ahead", $sformatf("%0d", furthest));
    if (furthest < int'(lead))
      tb_error("list_lead", $sformatf("lists taken at most %0d superframes ahead, want %0d",
                                      furthest, lead));
    check_list_holds();
    expect_all(StatusOk);
  endfunction

endclass

// -----------------------------------------------------------------------------
// Long and random m_burst and m_report stalls across 26 carriers
// -----------------------------------------------------------------------------
// The carriers take 0.50 beats a cycle. Every record must give one group with
// its two header beats and its trailer, or be counted as dropped whole.
class oc_demod_test_output_stall extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    int unsigned counts[6];
    counts = '{6, 8, 8, 4, 0, 0};
    env.plan.assign_classes(counts);
    env.plan.span_slots = 8;
    env.plan.fill       = 100;
    env.plan.esn0_db    = '{12.0};
    env.plan.modcods    = '{0, 1};
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 12.0);
    superframes  = 2;
    burst_ready  = 40;
    report_ready = 25;
    stall_ppm    = 40;
    stall_max    = 30_000;
  endfunction

  virtual task body();
    env.scoreboard.allow_llr_drop    = 1'b1;
    env.scoreboard.allow_burst_drop  = 1'b1;
    env.scoreboard.allow_report_drop = 1'b1;
    env.model.trailer_margin         = 400_000;
    configure();
    // m_report alone held for longer than its queue lasts while m_burst takes
    // every beat, then m_burst alone, then both
    fork
      begin
        env.burst_sink.ready.ready_percent = 100;
        env.burst_sink.ready.stall_ppm     = 0;
        env.report_sink.ready.held         = 1'b1;
        repeat (220_000) @(posedge env.sys.clk);
        env.report_sink.ready.held         = 1'b0;
        if (!env.draining) begin
          env.burst_sink.ready.ready_percent = burst_ready;
          env.burst_sink.ready.stall_ppm     = stall_ppm;
        end
        repeat (10_000) @(posedge env.sys.clk);
        // A stall that would start once the drain has begun is skipped, or
        // the outputs would hold their last groups through the quiet time
        env.burst_sink.ready.held = !env.draining;
        repeat (50_000) @(posedge env.sys.clk);
        env.burst_sink.ready.held = 1'b0;
        repeat (20_000) @(posedge env.sys.clk);
        env.burst_sink.ready.held  = !env.draining;
        env.report_sink.ready.held = !env.draining;
        repeat (50_000) @(posedge env.sys.clk);
        env.burst_sink.ready.held  = 1'b0;
        env.report_sink.ready.held = 1'b0;
      end
    join_none
    env.run_superframes(first_sf, superframes);
  endtask

  virtual function void check();
    int unsigned records;
    records = env.channel.bursts.num();
    tb_figure("output_stall_drops", $sformatf(
              "%0d of %0d bursts, %0d LLR beats, %0d reports", env.scoreboard.bursts_dropped,
              records, env.scoreboard.llr_dropped, env.scoreboard.reports_dropped));
    if (env.scoreboard.groups_matched + env.scoreboard.bursts_dropped != records)
      tb_error("output_stall", $sformatf("%0d groups and %0d dropped for %0d records",
                                         env.scoreboard.groups_matched,
                                         env.scoreboard.bursts_dropped, records));
    if (env.scoreboard.bursts_dropped == 0) tb_error("output_stall", "no burst dropped whole");
    if (env.scoreboard.llr_dropped == 0) tb_error("output_stall", "no LLR beat dropped");
    if (env.scoreboard.reports_dropped == 0) tb_error("output_stall", "no report dropped");
  endfunction

endclass

// -----------------------------------------------------------------------------
// Group-only commits in consecutive superframes, then a MODCOD change
// -----------------------------------------------------------------------------
// Every superframe brings a new epoch on the same MODCOD bank. In mid-traffic
// the free bank takes new LLR shifts and is tagged with a later first epoch,
// so the LLRs of every burst show which bank served it.
class oc_demod_test_epoch_steps extends oc_demod_test;

  localparam int unsigned FirstEpoch = 10;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[6]  = 0;
    env.plan.class_of[14] = 1;
    env.plan.class_of[27] = 0;
    env.plan.span_slots   = 2;
    env.plan.modcods      = '{0, 1};
    env.plan.esn0_db      = '{18.0};
    env.plan.epoch        = FirstEpoch;
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 18.0);
    superframes = 12;
    lead        = 2;
  endfunction

  task expect_write(logic [11:0] addr, logic [31:0] data, logic [1:0] want);
    logic [1:0] resp;
    env.write_reg(addr, data, resp);
    if (resp !== want)
      tb_error("epoch_steps", $sformatf("write %03h <= %08h: bresp %0d, want %0d", addr, data,
                                        resp, want));
  endtask

  function void build_steps(int unsigned first, int unsigned count, ref int unsigned numbers[$],
                            ref oc_demod_list built[$]);
    for (int unsigned n = first; n < first + count; n++) begin
      env.plan.epoch = FirstEpoch + n;
      numbers.push_back((first_sf + n) & 24'hFFFFFF);
      env.plan.build(first_sf + n, built);
    end
  endfunction

  virtual task body();
    int unsigned  numbers[$];
    int unsigned  later_numbers[$];
    oc_demod_list built[$];
    oc_demod_list later[$];
    logic [31:0]  status;
    int unsigned  steps;

    configure();
    steps = superframes / 2;
    build_steps(0, steps, numbers, built);
    fork
      env.run_built(numbers, built);
    join_none

    // MODCOD change while bank 0 serves bursts in flight
    while (env.samples.current_sf != ((first_sf + 2) & 24'hFFFFFF)) @(posedge env.sys.clk);
    repeat (20_000) @(posedge env.sys.clk);
    expect_write(RegBank0Mc, modcod_word(0, 9), RespSlverr);
    expect_write(RegBank1Mc, modcod_word(0, 10), RespOkay);
    expect_write(RegBank1Mc + 4, modcod_word(1, 9), RespOkay);
    expect_write(RegBank1Epoch, 32'h8000_0000 | (FirstEpoch + steps), RespOkay);
    env.read(RegStatus, status);

    // Lists of the new epochs go in after the tag
    build_steps(steps, superframes - steps, later_numbers, later);
    foreach (later[i]) env.lists.add(later[i]);
    env.samples.start(later_numbers);
    while (env.samples.busy()) @(posedge env.sys.clk);
    env.drain();

    // Bank 0 is free once its last superframe has closed, and bank 1 is held
    // by the table of the last superframe, which no later beat closes
    env.read(RegStatus, status);
    if (status !== 32'h5)
      tb_error("epoch_steps", $sformatf("STATUS %08h at the end, want 5", status));
    expect_write(RegBank0Mc, modcod_word(0, 12), RespOkay);
    expect_write(RegBank1Mc, modcod_word(0, 12), RespSlverr);
  endtask

  virtual function void check();
    expect_all(StatusOk);
  endfunction

endclass

// -----------------------------------------------------------------------------
// Silent terminals: noise-only windows in slots that hold records
// -----------------------------------------------------------------------------
// Carrier 8 is silent in every slot of the first superframe, carrier 21 in
// every second slot, and the slower carriers in their first slot. A missed
// burst stores no more of its window, so its unread beats never overrun.
class oc_demod_test_missed extends oc_demod_window_test;

  int unsigned silent_windows;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[8]  = 0;
    env.plan.class_of[21] = 0;
    env.plan.class_of[40] = 1;
    env.plan.class_of[52] = 2;
    env.plan.span_slots   = 4;
    env.plan.esn0_db      = '{10.0};
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 10.0);
    superframes = 2;
  endfunction

  function void silence(int unsigned carrier, int unsigned slot);
    oc_demod_burst_truth burst;
    burst = env.channel.find(carrier, first_sf, slot);
    if (burst == null) begin
      tb_error("missed", $sformatf("no record at carrier %0d slot %0d", carrier, slot));
      return;
    end
    burst.present = 1'b0;
    silent_windows++;
  endfunction

  virtual task body();
    int unsigned  numbers[$];
    oc_demod_list built[$];
    logic [31:0]  data;

    configure();
    env.write(RegIrqEnable, 32'h1FF);
    env.build_superframes(first_sf, superframes, numbers, built);
    for (int slot = 0; slot < 4; slot++) silence(8, slot);
    silence(21, 0);
    silence(21, 2);
    silence(40, 0);
    silence(52, 0);
    env.run_built(numbers, built);
    env.drain();

    expect_irq_status(32'h001);
    if (tb_irq !== 1'b1) tb_error("missed", "irq low with MISSED set and enabled");
    env.read_counter(CountMissed, data);
    if (data != env.measure.status_count[StatusMissed])
      tb_error("missed", $sformatf("MISSED counter %0d, %0d MISSED trailers", data,
                                   env.measure.status_count[StatusMissed]));
    env.read_counter(CountOverrun, data);
    if (data != 0) tb_error("missed", $sformatf("OVERRUN counter %0d", data));
    env.write(RegIrqStatus, 32'h001);
    expect_irq_status(32'h000);
    repeat (2) @(posedge env.sys.clk);
    if (tb_irq !== 1'b0) tb_error("missed", "irq high after the clear");
  endtask

  virtual function void check();
    int unsigned missed;
    missed = env.measure.status_count[StatusMissed];
    tb_figure("missed_windows", $sformatf("%0d MISSED of %0d silent windows, %0d false detections",
                                          missed, silent_windows, env.measure.false_detections));
    if (env.measure.status_count[StatusOverrun] != 0)
      tb_error("missed", $sformatf("%0d OVERRUN trailers",
                                   env.measure.status_count[StatusOverrun]));
    if (env.measure.noise_windows != silent_windows)
      tb_error("missed", $sformatf("%0d noise-only groups, %0d silent windows sent",
                                   env.measure.noise_windows, silent_windows));
    if (missed == 0 || missed != env.measure.noise_windows - env.measure.false_detections)
      tb_error("missed", $sformatf("%0d MISSED trailers for %0d noise-only windows", missed,
                                   env.measure.noise_windows - env.measure.false_detections));
    foreach (env.plan.class_of[c]) if (env.plan.class_of[c] >= 0) check_nothing_after_end(c);
  endfunction

endclass

// -----------------------------------------------------------------------------
// Ring overrun on one carrier
// -----------------------------------------------------------------------------
// The sample source breaks the class rate on purpose here: slot 1 of carrier
// 10 arrives one beat a cycle, faster than the UW engine and the symbol
// pipeline drain the ring. The sum stays below the input limit.
class oc_demod_test_overrun extends oc_demod_window_test;

  localparam int unsigned Victim = 10;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[Victim] = 0;
    env.plan.class_of[41]     = 1;
    env.plan.span_slots       = 4;
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 15.0);
    superframes = 2;
  endfunction

  virtual task body();
    logic [31:0] data;
    env.scoreboard.allow_overrun = 1'b1;
    env.samples.rush(Victim, first_sf, 1024, 2047);
    configure();
    env.write(RegIrqEnable, 32'h1FF);
    env.run_superframes(first_sf, superframes);
    env.drain();

    expect_irq_status(32'h008);
    if (tb_irq !== 1'b1) tb_error("overrun", "irq low with OVERRUN set and enabled");
    env.read_counter(CountOverrun, data);
    if (data != 1) tb_error("overrun", $sformatf("OVERRUN counter %0d, want 1", data));
    env.write(RegIrqStatus, 32'h008);
    expect_irq_status(32'h000);
    repeat (2) @(posedge env.sys.clk);
    if (tb_irq !== 1'b0) tb_error("overrun", "irq high after the clear");
  endtask

  virtual function void check();
    oc_demod_outcome_t overrun;
    oc_demod_outcome_t next;
    tb_ring_event_t    regions[$];
    tb_ring_event_t    ends[$];
    int unsigned       stored;
    int unsigned       kept;

    if (env.measure.status_count[StatusOverrun] != 1)
      tb_error("overrun", $sformatf("%0d OVERRUN trailers, want 1",
                                    env.measure.status_count[StatusOverrun]));
    if (!env.measure.find_outcome(Victim, first_sf, 1, overrun)) begin
      tb_error("overrun", "no group for slot 1 of the rushed carrier");
      return;
    end
    if (overrun.status != StatusOverrun || overrun.header_status != StatusOk)
      tb_error("overrun", $sformatf("rushed burst: header %s, trailer %s, want OK and OVERRUN",
                                    status_name(overrun.header_status),
                                    status_name(overrun.status)));

    // The window keeps the beats stored before the overrun and no more
    check_nothing_after_end(Victim);
    if (carrier_windows(Victim, regions, ends) && ends.size() > 1) begin
      stored = CountW'(ends[1].count - regions[1].count);
      kept   = kept_symbols(overrun.timing, env.plan.window, stored);
      tb_figure("overrun_window_beats", $sformatf("%0d stored, %0d LLR beats", stored,
                                                  overrun.written));
      if (ends[1].status != StatusOverrun)
        tb_error("overrun", $sformatf("window 1 of carrier %0d ended %s", Victim,
                                      status_name(ends[1].status)));
      if (overrun.written + overrun.dropped != kept)
        tb_error("overrun", $sformatf("%0d LLR beats after %0d stored beats, want %0d",
                                      overrun.written + overrun.dropped, stored, kept));
    end

    if (!env.measure.find_outcome(Victim, first_sf, 2, next))
      tb_error("overrun", "no group for slot 2 of the rushed carrier");
    else if (next.status != StatusOk || next.written != DataSymbols)
      tb_error("overrun", $sformatf("next burst %s with %0d LLR beats", status_name(next.status),
                                    next.written));
  endfunction

endclass
