// =============================================================================
// oc_demod_test_base.svh : test skeleton and common knobs
// =============================================================================

class oc_demod_test;

  // Highest ring occupancy allowed on the worst mixes
  localparam int unsigned RingOccupancyBound = 120;

  oc_demod_env env;

  // Knobs, each settable by a plusarg of the same name
  int unsigned superframes   = 2;
  int unsigned first_sf      = 24'h000100;
  int unsigned lead          = 4;
  int unsigned burst_ready   = 100;
  int unsigned report_ready  = 100;
  int unsigned stall_ppm     = 0;
  int unsigned stall_max     = 2000;
  int unsigned list_gap      = 10;
  int unsigned axi_delay     = 2;

  function new(oc_demod_env env);
    this.env = env;
  endfunction

  virtual function void set_defaults();
  endfunction

  function void read_plusargs();
    void'($value$plusargs("SF=%d", superframes));
    void'($value$plusargs("FIRST_SF=%h", first_sf));
    void'($value$plusargs("LEAD=%d", lead));
    void'($value$plusargs("SPAN=%d", env.plan.span_slots));
    void'($value$plusargs("FILL=%d", env.plan.fill));
    void'($value$plusargs("BURST_READY=%d", burst_ready));
    void'($value$plusargs("REPORT_READY=%d", report_ready));
    void'($value$plusargs("STALL_PPM=%d", stall_ppm));
    void'($value$plusargs("STALL_MAX=%d", stall_max));
    void'($value$plusargs("MAX_CYCLES=%d", tb_max_cycles));
    void'($value$plusargs("MESSAGES=%d", env.scoreboard.max_messages));
  endfunction

  function void apply_knobs();
    env.lists.lead                      = lead;
    env.lists.gap_percent               = list_gap;
    env.axil.max_delay                  = axi_delay;
    env.burst_sink.ready.ready_percent  = burst_ready;
    env.burst_sink.ready.stall_ppm      = stall_ppm;
    env.burst_sink.ready.stall_max      = stall_max;
    env.report_sink.ready.ready_percent = report_ready;
    env.report_sink.ready.stall_ppm     = stall_ppm;
    env.report_sink.ready.stall_max     = stall_max;
  endfunction

  // Usual setup after reset: MODCOD bank 0 for epoch 0 and W from the plan
  virtual task configure();
    env.set_modcods();
    if (env.plan.window != WindowMax) env.set_window(env.plan.window);
  endtask

  virtual task body();
    configure();
    env.run_superframes(first_sf, superframes);
  endtask

  // Checks of the test's own, after the drain
  virtual function void check();
  endfunction

  task run();
    set_defaults();
    read_plusargs();
    apply_knobs();
    env.start();
    body();
    env.drain();
    env.final_check();
    env.measure.print_statuses();
    check();
    check_latency();
    report_ring();
    finish();
  endtask

  function void finish();
    int unsigned errors;
    errors = env.errors();
    $display("%0d sample beats, %0d list beats, %0d burst beats, %0d reports, %0d cycles",
             env.sample_beats, env.list_beats, env.burst_beats, env.reports, tb_cycle);
    if (errors == 0) $display("PASS %s", tb_test_name);
    else $display("FAIL %s: %0d errors", tb_test_name, errors);
  endfunction

  // Trailer latency holds only while the output is always ready, which a
  // test can also break by holding m_burst
  function void check_latency();
    if (env.measure.latency_count == 0) return;
    tb_figure({tb_test_name, "_trailer_latency_max"}, $sformatf("%0d", env.measure.latency_max));
    if (burst_ready < 100 || stall_ppm != 0 || env.burst_sink.ready.held_cycles != 0) begin
      $display("%s: trailer latency not checked, m_burst was not always ready", tb_test_name);
      return;
    end
    if (env.measure.latency_max > 4096)
      tb_error("latency", $sformatf("trailer %0d cycles after the last beat of its window",
                                    env.measure.latency_max));
  endfunction

  // Highest occupancy of any ring, from the ring monitor
  virtual function void report_ring();
    if (!tb_ring_monitor) begin
      $display("FIGURE ring_occupancy_max not measured, no ring monitor in the build");
      return;
    end
    tb_figure("ring_occupancy_max", $sformatf("%0d (carrier %0d)", tb_ring_occupancy_max,
                                              tb_ring_occupancy_carrier));
    tb_figure("ring_count_max", $sformatf("%0d", tb_ring_count_max));
    if (tb_ring_faults != 0)
      tb_error("ring", $sformatf("%0d window or region faults", tb_ring_faults));
  endfunction

  // A list up to 17 superframes ahead of the input waits only while slots
  // without a record are written, at most 320 / 2^class cycles per list. The
  // writes of one list can hold the first beat of the next, so each list is
  // allowed its own share and that of the list before it.
  function void check_list_holds(int unsigned skipped[$] = {});
    int unsigned allowed;
    int unsigned previous_share;
    longint      held_total;
    longint      share_total;
    previous_share = 0;
    held_total     = 0;
    share_total    = 0;
    foreach (env.lists.sent[i]) begin
      oc_demod_list list;
      int unsigned  share;
      list           = env.lists.sent[i];
      share          = SlotsPerSf >> list.class_id;
      allowed        = share + previous_share;
      previous_share = share;
      if (list.sf inside {skipped}) continue;
      held_total += list.held_cycles;
      share_total += share;
      if (list.held_cycles > allowed)
        tb_error("lists", $sformatf("%s held %0d cycles, more than %0d", list.name(),
                                    list.held_cycles, allowed));
    end
    if (held_total > share_total)
      tb_error("lists", $sformatf("lists held %0d cycles in all, more than %0d", held_total,
                                  share_total));
    tb_figure({tb_test_name, "_list_held_cycles"}, $sformatf("%0d of %0d allowed", held_total,
                                                             share_total));
  endfunction

  // Reads IRQ_STATUS and compares it with the causes expected
  task expect_irq_status(logic [31:0] want);
    logic [31:0] data;
    env.read(RegIrqStatus, data);
    if (data !== want)
      tb_error("irq", $sformatf("IRQ_STATUS %03h, want %03h", data, want));
  endtask

  // Status counts expected of every burst group
  function void expect_all(int unsigned status);
    for (int s = 0; s < 8; s++)
      if (s != int'(status) && env.measure.status_count[s] != 0)
        tb_error("test", $sformatf("%0d trailers %s, want every one %s", env.measure.status_count[s],
                                   status_name(s), status_name(status)));
    if (env.measure.groups == 0) tb_error("test", "no burst group came out");
  endfunction

endclass
