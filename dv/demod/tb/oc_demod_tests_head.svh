// =============================================================================
// oc_demod_tests_head.svh : window starts behind an ended, unsent head
// =============================================================================

// -----------------------------------------------------------------------------
// Start while the head's ended window has not sent its end
// -----------------------------------------------------------------------------
// The target, carrier 8 of class 0, sends slots 10 to 10 + ROUNDS at the
// class rate, each with a record, except that its beat at offset 976 + W and
// its next window start go in a train at one beat a cycle, with d - 1 beats
// of carrier 40, which has no list, between them. Carriers 0 to BUSY - 1
// send only in the trains. Each window they start ends a round later with a
// skip to offset 15 - W of the next slot, just before the target's last
// beat, so that their ends hold the end server when the target's end is due.
// The delay d is 1 in the first round and grows by one a round, so the start
// comes both before and after the target's end. With +SKIP=1 the target
// sends offset 15 - W of the next slot in place of its last beat, so that
// its window ends with GAP and keeps the LLRs its stored beats allow.
class oc_demod_test_head_end extends oc_demod_pool_test;

  localparam int unsigned Target    = 8;
  localparam int unsigned Filler    = 40;
  localparam int unsigned FirstSlot = 10;

  int unsigned rounds = 8;
  int unsigned busy   = 4;
  bit          skip;

  // Per round: cycles of the beat that ended the target's window and of the
  // start behind it
  longint      end_beat   [$];
  longint      start_beat [$];

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    super.set_defaults();
    void'($value$plusargs("ROUNDS=%d", rounds));
    void'($value$plusargs("BUSY=%d", busy));
    void'($value$plusargs("SKIP=%d", skip));
    if (busy > Target) busy = Target;
    if (rounds < 1) rounds = 1;
    if (rounds > 12) rounds = 12;
  endfunction

  function int unsigned delay(int unsigned round);
    return round + 1;
  endfunction

  function int unsigned last_slot();
    return FirstSlot + rounds;
  endfunction

  function int unsigned index(int unsigned slot, int unsigned offset);
    return 1024 * slot + offset;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function void plan_target();
    use_carrier(Target, 0);
    for (int unsigned slot = FirstSlot; slot <= last_slot(); slot++) begin
      send(Target, slot, slot == FirstSlot ? 16 - Window : 17 - Window,
           slot == last_slot() ? 976 + Window : 975 + Window);
      record_drawn(Target, slot);
    end
  endfunction

  // Busy carriers send only the beats of the trains
  function void plan_busy(int unsigned carrier);
    use_carrier(carrier, 0);
    for (int unsigned slot = FirstSlot; slot < last_slot(); slot++) record_drawn(carrier, slot);
  endfunction

  function void queue_beat(int unsigned carrier, int unsigned symbol);
    env.samples.queue_train(carrier, first_sf, symbol, symbol);
  endfunction

  // Waits for a beat of the carrier with this index and returns its cycle
  task wait_beat(int unsigned carrier, int unsigned symbol, output longint cycle);
    forever begin
      logic [TuserW-1:0] user;
      @(posedge env.sys.clk);
      user = env.sample_vif.tuser;
      if (env.sample_vif.tvalid && env.sample_vif.tready && user[5:0] == carrier &&
          user[13:6] == first_sf[7:0] && user[32:14] == symbol) begin
        cycle = longint'(env.sys.cycle);
        return;
      end
    end
  endtask

  // The train of each round follows the target's beat at offset 975 + W
  task send_rounds();
    longint cycle;
    wait_beat(Target, index(FirstSlot, 16 - Window), cycle);
    for (int unsigned c = 0; c < busy; c++) queue_beat(c, index(FirstSlot, 16 - Window));

    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned slot;
      int unsigned ending;
      slot   = FirstSlot + round;
      ending = skip ? index(slot + 1, 15 - Window) : index(slot, 976 + Window);
      wait_beat(Target, index(slot, 975 + Window), cycle);

      for (int unsigned c = 0; c < busy; c++) queue_beat(c, index(slot + 1, 15 - Window));
      queue_beat(Target, ending);
      for (int unsigned n = 1; n < delay(round); n++) queue_beat(Filler, n);
      queue_beat(Target, index(slot + 1, 16 - Window));
      if (round + 1 < rounds)
        for (int unsigned c = 0; c < busy; c++) queue_beat(c, index(slot + 1, 16 - Window));

      wait_beat(Target, ending, cycle);
      end_beat.push_back(cycle);
      wait_beat(Target, index(slot + 1, 16 - Window), cycle);
      start_beat.push_back(cycle);
    end
  endtask

  virtual task body();
    for (int unsigned c = 0; c < busy; c++) plan_busy(c);
    plan_target();
    fork
      send_rounds();
    join_none
    run_traffic();
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // The ring monitor counts edges from one, so its cycles run one ahead of
  // the testbench's.
  function void check_timing();
    tb_ring_event_t regions[$];
    tb_ring_event_t ends[$];
    int unsigned    ahead;
    tb_ring_windows(Target, regions, ends);
    if (ends.size() != rounds + 1 || start_beat.size() != rounds) begin
      tb_error(tb_test_name, $sformatf("%0d window ends and %0d rounds, want %0d and %0d",
                                       ends.size(), start_beat.size(), rounds + 1, rounds));
      return;
    end
    ahead = 0;
    for (int unsigned round = 0; round < rounds; round++) begin
      longint sent;
      sent = ends[round].cycle - 1;
      if (start_beat[round] < sent) ahead++;
      tb_figure($sformatf("%s_slot_%0d", tb_test_name, FirstSlot + round), $sformatf(
                "start %0d and end %0d cycles after the beat that ended the window",
                start_beat[round] - end_beat[round], sent - end_beat[round]));
    end
    tb_figure({tb_test_name, "_starts_ahead_of_end"}, $sformatf("%0d of %0d rounds", ahead,
                                                                  rounds));
    if (ahead == 0)
      tb_error(tb_test_name, "no start came before the end of the window ahead of it");
  endfunction

  virtual function void check();
    for (int unsigned c = 0; c < busy; c++) begin
      oc_demod_outcome_t outcome;
      expect_record_order(c);
      for (int unsigned slot = FirstSlot; slot < last_slot(); slot++)
        expect_slot(c, slot, StatusGap, StatusGap, 0, outcome);
    end
    expect_record_order(Target);
    for (int unsigned slot = FirstSlot; slot < last_slot(); slot++)
      if (skip) expect_cut(Target, slot, 975 + Window);
      else expect_searched(Target, slot);
    expect_searched(Target, last_slot());
    check_timing();

    // Busy windows stay open from one train to the next, so only the
    // target's trailers are held to the bound
    for (int unsigned c = 0; c < busy; c++) last_beat[c].delete();
    expect_latency();
    expect_model();
  endfunction

endclass
