// =============================================================================
// oc_demod_tests_head.svh : window starts behind an ended, unsent head
// =============================================================================

// -----------------------------------------------------------------------------
// Start while the head's ended window has not sent its end
// -----------------------------------------------------------------------------
// Carriers 0 to BUSY - 1 and the target, carrier 8, all of class 0, send
// slots 10 to 10 + ROUNDS at the class rate, each with a record. The beat
// at offset 976 + W of every slot and the beat at offset 16 - W of the next
// slot go back to back instead, one a cycle: the busy carriers' last beats,
// then the target's, then d - 1 beats of carrier 40, which has no list, then
// the target's next start and last the busy carriers' starts. The target's
// head is its open window, and its end leaves a few cycles after the last
// beat, so the start lands in front of it for the small delays. The delay d
// runs from 1 in the first round up by one a round. With +SKIP=1 the target
// sends the index at offset 15 - W of the next slot in place of its last
// beat, so its window ends with GAP and the start comes d beats later.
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
  // Every carrier sends the same number of beats a round at the class rate,
  // so the group stays in step and the target sends last in it.
  function void plan_carrier(int unsigned carrier);
    use_carrier(carrier, 0);
    for (int unsigned slot = FirstSlot; slot <= last_slot(); slot++) begin
      send(carrier, slot, slot == FirstSlot ? 16 - Window : 17 - Window,
           slot == last_slot() ? 976 + Window : 975 + Window);
      record_drawn(carrier, slot);
    end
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
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned slot;
      int unsigned ending;
      longint      cycle;
      slot   = FirstSlot + round;
      ending = skip ? index(slot + 1, 15 - Window) : index(slot, 976 + Window);
      wait_beat(Target, index(slot, 975 + Window), cycle);

      for (int unsigned c = 0; c < busy; c++) queue_beat(c, index(slot, 976 + Window));
      queue_beat(Target, ending);
      for (int unsigned n = 1; n < delay(round); n++) queue_beat(Filler, n);
      queue_beat(Target, index(slot + 1, 16 - Window));
      for (int unsigned c = 0; c < busy; c++) queue_beat(c, index(slot + 1, 16 - Window));

      wait_beat(Target, ending, cycle);
      end_beat.push_back(cycle);
      wait_beat(Target, index(slot + 1, 16 - Window), cycle);
      start_beat.push_back(cycle);
    end
  endtask

  virtual task body();
    for (int unsigned c = 0; c < busy; c++) plan_carrier(c);
    plan_carrier(Target);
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
      expect_record_order(c);
      for (int unsigned slot = FirstSlot; slot <= last_slot(); slot++) expect_searched(c, slot);
    end
    expect_record_order(Target);
    for (int unsigned slot = FirstSlot; slot < last_slot(); slot++)
      if (skip) expect_cut(Target, slot, 975 + Window);
      else expect_searched(Target, slot);
    expect_searched(Target, last_slot());
    check_timing();
    expect_latency();
    expect_model();
  endfunction

endclass
