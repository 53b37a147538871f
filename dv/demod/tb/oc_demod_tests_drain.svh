// =============================================================================
// oc_demod_tests_drain.svh : end of test inside an output stall
// =============================================================================

// -----------------------------------------------------------------------------
// Drain that begins while m_burst and m_report are held
// -----------------------------------------------------------------------------
// Both outputs are held from HoldLead cycles before the last superframe ends
// until the drain releases them, so the drain begins with the last slot's
// groups and reports in their queues and no output beat for far longer than
// its quiet time. Those groups must still come out before the counters are
// read. With +LATE_HOLD=n both outputs are held again for n cycles from
// LateStart cycles after the drain began, while the queue still holds groups.
class oc_demod_test_drain_in_stall extends oc_demod_test;

  localparam longint HoldLead  = 16_000;
  localparam int     LateStart = 100;

  int unsigned     late_hold;

  bit              held_at_drain;
  longint          drain_cycle;
  longint          silent_cycles;
  longint unsigned burst_beats_before;
  longint unsigned reports_before;
  longint unsigned late_beats_before;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    int unsigned counts[6];
    counts = '{8, 4, 0, 0, 0, 0};
    env.plan.assign_classes(counts);
    env.plan.span_slots = 2;
    env.plan.fill       = 100;
    env.plan.esn0_db    = '{15.0};
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 15.0);
    superframes = 2;
  endfunction

  // Holds both outputs once the last superframe is within HoldLead of its end
  task hold_outputs(int unsigned last_sf);
    while (!(env.samples.started && env.samples.current_sf == last_sf &&
             longint'(env.samples.now) >= env.samples.sf_end - HoldLead))
      @(posedge env.sys.clk);
    if (env.draining) return;
    env.burst_sink.ready.held  = 1'b1;
    env.report_sink.ready.held = 1'b1;
    if (late_hold == 0) return;

    // Second hold, inside the drain
    while (!env.draining) @(posedge env.sys.clk);
    repeat (LateStart) @(posedge env.sys.clk);
    env.burst_sink.ready.held  = 1'b1;
    env.report_sink.ready.held = 1'b1;
    late_beats_before          = env.burst_beats;
    repeat (late_hold) @(posedge env.sys.clk);
    env.burst_sink.ready.held  = 1'b0;
    env.report_sink.ready.held = 1'b0;
  endtask

  virtual task body();
    void'($value$plusargs("LATE_HOLD=%d", late_hold));
    env.scoreboard.allow_llr_drop    = 1'b1;
    env.scoreboard.allow_burst_drop  = 1'b1;
    env.scoreboard.allow_report_drop = 1'b1;
    env.model.trailer_margin         = 400_000;
    configure();
    fork
      hold_outputs((first_sf + superframes - 1) & 24'hFFFFFF);
    join_none
    env.run_superframes(first_sf, superframes);

    // State as the drain begins
    held_at_drain      = env.burst_sink.ready.held && env.report_sink.ready.held;
    drain_cycle        = longint'(env.sys.cycle);
    silent_cycles      = drain_cycle - env.last_output;
    burst_beats_before = env.burst_beats;
    reports_before     = env.reports;
  endtask

  virtual function void check();
    int unsigned records;
    records = env.channel.bursts.num();
    tb_figure("drain_in_stall_queued", $sformatf(
              "%0d burst beats and %0d reports after %0d silent cycles",
              env.burst_beats - burst_beats_before, env.reports - reports_before, silent_cycles));
    if (!held_at_drain) tb_error("drain_in_stall", "outputs not held as the drain began");
    if (silent_cycles <= oc_demod_env::DrainQuiet)
      tb_error("drain_in_stall", $sformatf("last output %0d cycles before the drain, want over %0d",
                                           silent_cycles, oc_demod_env::DrainQuiet));
    if (env.burst_beats == burst_beats_before)
      tb_error("drain_in_stall", "no burst beat left after the drain began");
    if (env.reports == reports_before)
      tb_error("drain_in_stall", "no report left after the drain began");
    if (env.scoreboard.groups_matched + env.scoreboard.bursts_dropped != records)
      tb_error("drain_in_stall", $sformatf("%0d groups and %0d dropped for %0d records",
                                           env.scoreboard.groups_matched,
                                           env.scoreboard.bursts_dropped, records));
    if (late_hold > 0 && env.burst_beats == late_beats_before)
      tb_error("drain_in_stall", "no burst beat left after the hold inside the drain");
    if (env.scoreboard.llr_dropped == 0) tb_error("drain_in_stall", "no LLR beat dropped");
  endfunction

endclass
