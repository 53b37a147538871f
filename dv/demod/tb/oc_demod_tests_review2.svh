// =============================================================================
// oc_demod_tests_review2.svh : directed tests of the design review findings
// =============================================================================

// -----------------------------------------------------------------------------
// Timing offsets close to the window edges
// -----------------------------------------------------------------------------
// Every burst sits edge_near to edge_far symbols inside one window edge, a
// legal offset. Up to a quarter symbol inside, the edge candidate wins and
// its fraction comes from its one inner neighbour. The requirements' bounds
// on timing and Es/N0 error and on the bit error rate are checked on these
// bursts alone, and every group must have been compared with the model. The
// rate bound holds at 1 dB above the ideal receiver's 1e-2 point, so +LEVEL
// sets it.
class oc_demod_test_timing_edge extends oc_demod_target_test;

  real         level_db   = 15.0;
  int unsigned modulation = 0;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    real near_value;
    real far_value;
    void'($value$plusargs("LEVEL=%f", level_db));
    void'($value$plusargs("MODULATION=%d", modulation));
    carriers = 6;
    class0_plan(16, level_db);
    env.plan.esn0_db      = '{level_db};
    env.plan.modcods      = '{modulation};
    env.channel.edge_near = 0.05;
    env.channel.edge_far  = 0.20;
    if ($value$plusargs("EDGE_NEAR=%f", near_value)) env.channel.edge_near = near_value;
    if ($value$plusargs("EDGE_FAR=%f", far_value)) env.channel.edge_far = far_value;
    superframes   = 2;
    tb_max_cycles = 4_000_000;
  endfunction

  // A small LLR shift leaves almost no LLR at 0
  virtual task configure();
    env.set_modcods(4, 4, 4);
  endtask

  virtual function void check();
    string name;
    string key;
    real   timing;
    real   esn0;
    real   ber;
    name   = oc_demod_measure::esn0_name(level_db);
    key    = {oc_demod_measure::modulation_name(modulation), "_", name};
    ber    = env.measure.ber(key);
    timing = env.measure.rms({"timing_", name});
    esn0   = env.measure.mean({"esn0_", name});
    tb_figure("timing_edge_band", $sformatf("%0.2f to %0.2f symbol inside the edges",
                                            env.channel.edge_near, env.channel.edge_far));
    tb_figure("timing_edge_rms_symbol", $sformatf("%0.4f (%0d bursts)", timing,
                                                  env.measure.samples({"timing_", name})));
    tb_figure("timing_edge_esn0_mean_error_dB", $sformatf("%0.2f (%0d bursts)", esn0,
                                                          env.measure.samples({"esn0_", name})));
    tb_figure("timing_edge_ber", $sformatf("%0.5f, %s at %0.2f dB", ber, key, level_db));
    if (env.measure.detected < 100)
      tb_error("timing_edge", $sformatf("%0d bursts detected, want 100 or more",
                                        env.measure.detected));
    if (timing > 0.05) tb_error("timing_edge", $sformatf("timing RMS %0.4f symbol", timing));
    if (esn0 > 0.5 || esn0 < -0.5)
      tb_error("timing_edge", $sformatf("Es/N0 mean error %0.2f dB", esn0));
    if (ber > 0.01) tb_error("timing_edge", $sformatf("bit error rate %0.5f", ber));

    // Bit for bit against the model
    if (env.scoreboard.groups_matched != env.measure.groups || env.scoreboard.groups_relaxed != 0 ||
        env.scoreboard.llr_checked == 0)
      tb_error("timing_edge", $sformatf("%0d of %0d groups compared (%0d relaxed), %0d LLR beats",
                                        env.scoreboard.groups_matched, env.measure.groups,
                                        env.scoreboard.groups_relaxed,
                                        env.scoreboard.llr_checked));
  endfunction

endclass

// -----------------------------------------------------------------------------
// Window starts behind an unsettled window
// -----------------------------------------------------------------------------
// The beat after slot 0's first one carries the index of slot 1's window
// start a cycle later, before slot 0's lookup has answered. With +CHAIN=1,
// slot 0 runs past its UW region instead, and a skip to slot 1's start cuts
// it while its region is searched. Three beats on, a skip to slot 2's start
// cuts slot 1 before slot 0's region is decided. With +GAP=1, the beat after
// slot 1's start skips two indices of slot 1, which ends its window with
// GAP. With +REPLACE=1, the beat after slot 1's start opens slot 2, so that
// two windows wait behind slot 0. The skipped indices pass one a cycle in
// every case, and the carrier is alone, so that no other beat delays the
// first of them.
class oc_demod_test_held_start extends oc_demod_test;

  localparam int unsigned Carrier = 1;

  bit chain;
  bit gap;
  bit replace;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    void'($value$plusargs("CHAIN=%d", chain));
    void'($value$plusargs("GAP=%d", gap));
    void'($value$plusargs("REPLACE=%d", replace));
    env.plan.class_of[Carrier] = 0;
    env.plan.span_slots        = 4;
    env.channel.set_level(Carrier, 15.0);
    superframes = 2;
  endfunction

  // Symbols from `from` on carry the indices in `to`, one a cycle, and the
  // source then skips on to the last of them
  function void jump(int unsigned from, int unsigned to[$]);
    int unsigned last;
    last = to[$];
    foreach (to[i]) env.samples.add_fault(Carrier, first_sf, from + i, FaultIndex, to[i]);
    for (int unsigned symbol = from + to.size(); symbol <= last; symbol++)
      env.samples.add_fault(Carrier, first_sf, symbol, FaultSkip);
    env.samples.rush(Carrier, first_sf, from, last);
  endfunction

  virtual task body();
    int unsigned first;
    int unsigned region_last;
    first       = 16 - env.plan.window;
    region_last = 79 + env.plan.window;
    if (chain) begin
      env.samples.add_fault(Carrier, first_sf, region_last + 1, FaultIndex, 1024 + first);
      env.samples.add_fault(Carrier, first_sf, region_last + 2, FaultIndex, 1025 + first);
      env.samples.add_fault(Carrier, first_sf, region_last + 3, FaultIndex, 1026 + first);
      jump(region_last + 4, '{2048 + first});
    end else if (gap) begin
      jump(first + 1, '{1024 + first, 1027 + first});
    end else if (replace) begin
      jump(first + 1, '{1024 + first, 2048 + first});
    end else begin
      jump(first + 1, '{1024 + first});
    end
    super.body();
  endtask

  function void expect_slot(int unsigned slot, int unsigned header, int unsigned status);
    oc_demod_outcome_t outcome;
    if (!env.measure.find_outcome(Carrier, first_sf, slot, outcome)) begin
      tb_error("held_start", $sformatf("no group for slot %0d", slot));
      return;
    end
    tb_figure($sformatf("held_start_slot_%0d", slot),
              $sformatf("header %s, trailer %s, %0d LLR beats", status_name(outcome.header_status),
                        status_name(outcome.status), outcome.written));
    if (outcome.header_status != header || outcome.status != status)
      tb_error("held_start", $sformatf("slot %0d: header %s, trailer %s, want %s and %s", slot,
                                       status_name(outcome.header_status),
                                       status_name(outcome.status), status_name(header),
                                       status_name(status)));
  endfunction

  virtual function void check();
    if (chain) begin
      expect_slot(0, StatusOk, StatusGap);
      expect_slot(1, StatusGap, StatusGap);
      expect_slot(2, StatusOk, StatusOk);
    end else if (gap) begin
      expect_slot(0, StatusGap, StatusGap);
      expect_slot(1, StatusGap, StatusGap);
      expect_slot(2, StatusOk, StatusOk);
    end else if (replace) begin
      expect_slot(0, StatusGap, StatusGap);
      expect_slot(1, StatusGap, StatusGap);
      expect_slot(2, StatusOk, StatusOk);
    end else begin
      expect_slot(0, StatusGap, StatusGap);
      expect_slot(1, StatusOk, StatusOk);
    end
  endfunction

endclass

// -----------------------------------------------------------------------------
// Window start on a cut while the old window's region is searched
// -----------------------------------------------------------------------------
// The beat after the UW region's last beat of slot 0 carries the index of
// the window start of slot 1, so it cuts the open window by a skip one class
// period after that region was queued. The skipped indices then pass one a
// cycle, so the carrier keeps its class rate of beats but not of indices.
// The slot 1 window must start on the cut beat.
class oc_demod_test_cut_busy extends oc_demod_test;

  localparam int unsigned Carrier = 1;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[Carrier] = 0;
    env.plan.class_of[40]      = 1;
    env.plan.span_slots        = 4;
    env.channel.set_level(Carrier, 15.0);
    env.channel.set_level(40, 15.0);
    superframes = 2;
  endfunction

  virtual task body();
    int unsigned last;
    int unsigned cut_symbol;
    last       = 79 + env.plan.window;
    cut_symbol = 1024 + 16 - env.plan.window;
    env.samples.add_fault(Carrier, first_sf, last + 1, FaultIndex, cut_symbol);
    for (int unsigned symbol = last + 2; symbol <= cut_symbol; symbol++)
      env.samples.add_fault(Carrier, first_sf, symbol, FaultSkip);
    env.samples.rush(Carrier, first_sf, last + 2, cut_symbol);
    super.body();
  endtask

  virtual function void check();
    oc_demod_outcome_t outcome;
    if (!env.measure.find_outcome(Carrier, first_sf, 1, outcome)) begin
      tb_error("cut_busy", "no group for slot 1");
      return;
    end
    tb_figure("cut_busy_slot_1", $sformatf("header %s, trailer %s, %0d LLR beats",
                                           status_name(outcome.header_status),
                                           status_name(outcome.status), outcome.written));
    if (outcome.header_status != StatusOk || outcome.status != StatusOk)
      tb_error("cut_busy", $sformatf("slot 1: header %s, trailer %s, want OK from the cut's window",
                                     status_name(outcome.header_status),
                                     status_name(outcome.status)));
  endfunction

endclass

// -----------------------------------------------------------------------------
// Window start on a cut, swept over the cut's offset
// -----------------------------------------------------------------------------
// Records come in pairs of slots j and j + 1 on twelve class-0 carriers.
// Slot j's window runs from its start to the cut at offset x, and the next
// beat, one class period later, is the start of slot j + 1's window. The cuts
// cover offsets 8 to 20 and 84 to 96, the end of the UW region among them,
// and each is used on at least one carrier and pair.
class oc_demod_test_cut_sweep extends oc_demod_test;

  localparam int unsigned CarrierCount = 12;
  localparam int unsigned Pairs        = 3;
  localparam int unsigned FirstSlot    = 10;
  localparam int unsigned PairStep     = 4;
  localparam int unsigned CloseBeats   = 16;
  localparam real         Level        = 25.0;

  int unsigned cuts   [$];
  int unsigned cut_of [CarrierCount][Pairs];
  int unsigned tid;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    for (int c = 0; c < CarrierCount; c++) begin
      env.plan.class_of[c] = 0;
      env.channel.set_level(c, Level);
    end
    env.plan.span_slots           = FirstSlot + PairStep * (Pairs - 1) + 2;
    env.samples.short_superframes = 1'b1;
    first_sf                      = 24'h0CC000;
    for (int unsigned x = 8; x <= 20; x++) cuts.push_back(x);
    for (int unsigned x = 84; x <= 96; x++) cuts.push_back(x);
    for (int k = 0; k < Pairs; k++)
      for (int c = 0; c < CarrierCount; c++) cut_of[c][k] = cuts[(k * CarrierCount + c) % cuts.size()];
  endfunction

  virtual task configure();
    env.set_window(8);
    env.set_modcod(0, 0, modcod_word(0, 12));
    env.write(RegBank0Epoch, 32'h8000_0000);
  endtask

  // Bursts without timing or frequency offset
  function oc_demod_list pair_list(int unsigned carrier);
    oc_demod_list list;
    list          = new();
    list.carrier  = carrier;
    list.sf       = first_sf;
    list.epoch    = 0;
    list.class_id = 0;
    list.beats.push_back(oc_demod_list::header(first_sf, 0, 0, 2 * Pairs));
    for (int k = 0; k < Pairs; k++)
      for (int unsigned slot = FirstSlot + PairStep * k; slot <= FirstSlot + PairStep * k + 1;
           slot++) begin
        oc_demod_burst_truth burst;
        burst        = env.channel.draw_burst(carrier, first_sf, slot, 0, 8, Level);
        burst.timing = 0.0;
        burst.freq   = 0.0;
        burst.tid    = tid++;
        burst.modcod = 0;
        env.channel.add_burst(burst);
        list.beats.push_back(oc_demod_list::record(burst.tid, slot, 0));
      end
    return list;
  endfunction

  // Leaps from each window's last beat to the next window's first. The next
  // superframe sends a few beats on every carrier to close the bank.
  function void plan_beats(int unsigned carrier);
    int unsigned end_symbol;
    end_symbol = env.plan.span_symbols(carrier);
    env.samples.add_fault(carrier, first_sf, 0, FaultLeap, 1024 * FirstSlot + 8);
    for (int k = 0; k < Pairs; k++) begin
      int unsigned slot;
      int unsigned next;
      slot = FirstSlot + PairStep * k;
      next = k + 1 < Pairs ? 1024 * (slot + PairStep) + 8 : end_symbol;
      env.samples.add_fault(carrier, first_sf, 1024 * slot + cut_of[carrier][k] + 1, FaultLeap,
                            1024 * (slot + 1) + 8);
      env.samples.add_fault(carrier, first_sf, 1024 * (slot + 1) + 985, FaultLeap, next);
    end
    env.samples.add_fault(carrier, first_sf + 1, CloseBeats, FaultLeap, end_symbol);
  endfunction

  virtual task body();
    int unsigned  numbers[$];
    oc_demod_list built  [$];
    configure();
    for (int c = 0; c < CarrierCount; c++) begin
      built.push_back(pair_list(c));
      plan_beats(c);
    end
    numbers = '{first_sf, first_sf + 1};
    env.run_built(numbers, built);
  endtask

  // Slot j ends with GAP and slot j + 1 is served in full
  virtual function void check();
    for (int k = 0; k < Pairs; k++)
      for (int c = 0; c < CarrierCount; c++) begin
        oc_demod_outcome_t cut;
        oc_demod_outcome_t next;
        int unsigned       slot;
        int unsigned       x;
        bit                cut_seen;
        bit                next_seen;
        slot      = FirstSlot + PairStep * k;
        x         = cut_of[c][k];
        cut_seen  = env.measure.find_outcome(c, first_sf, slot, cut);
        next_seen = env.measure.find_outcome(c, first_sf, slot + 1, next);
        tb_figure($sformatf("cut_sweep_x_%0d", x),
                  $sformatf("carrier %0d slot %0d %s, slot %0d header %s trailer %s %0d LLR beats",
                            c, slot, cut_seen ? status_name(cut.status) : "none", slot + 1,
                            next_seen ? status_name(next.header_status) : "none",
                            next_seen ? status_name(next.status) : "none",
                            next_seen ? next.written : 0));
        if (!cut_seen || cut.status != StatusGap)
          tb_error("cut_sweep", $sformatf("cut at %0d, carrier %0d slot %0d: trailer %s, want GAP",
                                          x, c, slot, cut_seen ? status_name(cut.status) : "none"));
        if (!next_seen || next.header_status != StatusOk || next.status != StatusOk ||
            next.written != DataSymbols)
          tb_error("cut_sweep", $sformatf(
                   "cut at %0d, carrier %0d slot %0d: header %s, trailer %s, %0d LLR beats, want OK",
                   x, c, slot + 1, next_seen ? status_name(next.header_status) : "none",
                   next_seen ? status_name(next.status) : "none", next_seen ? next.written : 0));
      end
  endfunction

endclass
