// =============================================================================
// oc_demod_tests_directed.svh : fast input, register words and zero samples
// =============================================================================

// -----------------------------------------------------------------------------
// Common steps
// -----------------------------------------------------------------------------
class oc_demod_directed_test extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  // Lists of one superframe from the plan, all taken before its first beat.
  // The list source sends a list only up to its lead ahead of current_sf.
  task send_lists(int unsigned sf);
    oc_demod_list built[$];
    if (!env.samples.busy()) env.samples.current_sf = sf;
    env.plan.build(sf, built);
    foreach (built[i]) env.lists.add(built[i]);
    while (env.lists.busy() && env.sys.rst_n) @(posedge env.sys.clk);
  endtask

  // Beats of the carriers in turn, symbol by symbol, one every two cycles
  task send_fast(int unsigned carriers[$], int unsigned sf, int unsigned first,
                 int unsigned last);
    env.samples.current_sf = sf;
    for (int unsigned symbol = first; symbol <= last; symbol++) begin
      foreach (carriers[i]) begin
        env.samples.send_raw(env.channel.beat(carriers[i], sf, symbol),
                             {SymbolW'(symbol), SfTagW'(sf), CarrierW'(carriers[i])});
      end
    end
  endtask

  // Beats of one carrier, with beats of a carrier without a list after every
  // group of them, so that the carrier gets group / (group + filler) of the
  // port's rate
  task send_shared(int unsigned carrier, int unsigned other, int unsigned sf, int unsigned first,
                   int unsigned last, int unsigned group, int unsigned filler);
    int unsigned other_symbol;
    env.samples.current_sf = sf;
    other_symbol = 0;
    for (int unsigned symbol = first; symbol <= last; symbol++) begin
      env.samples.send_raw(env.channel.beat(carrier, sf, symbol),
                           {SymbolW'(symbol), SfTagW'(sf), CarrierW'(carrier)});
      if ((symbol - first) % group == group - 1) begin
        repeat (filler) begin
          env.samples.send_raw('0, {SymbolW'(other_symbol), SfTagW'(sf), CarrierW'(other)});
          other_symbol++;
        end
      end
    end
  endtask

  function void expect_only(int unsigned allowed[$]);
    for (int s = 0; s < 8; s++) begin
      bit listed;
      listed = 1'b0;
      foreach (allowed[i]) if (allowed[i] == s) listed = 1'b1;
      if (env.measure.status_count[s] != 0 && !listed)
        tb_error(tb_test_name, $sformatf("%0d trailers %s", env.measure.status_count[s],
                                         status_name(s)));
    end
    if (env.measure.groups == 0) tb_error(tb_test_name, "no burst group came out");
  endfunction

endclass

// -----------------------------------------------------------------------------
// Input faster than the class rate
// -----------------------------------------------------------------------------
// Five carriers of classes 0 and 1 send in lockstep, so that their UW regions
// end within a few cycles. While the UW engine and its input register hold
// the first two, the region queue holds both classes. Next a class-0 carrier
// takes 3 beats in 10 cycles, a little faster than the pipeline reads one
// carrier, so that a window's last beats are still unread when the next
// window starts. Last, a class-0 carrier sends alone at one beat every two
// cycles, so that its ring fills and its windows overrun.
class oc_demod_test_fast_input extends oc_demod_directed_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[10] = 0;
    env.plan.class_of[11] = 0;
    env.plan.class_of[12] = 1;
    env.plan.class_of[14] = 0;
    env.plan.class_of[15] = 1;
    env.plan.span_slots   = 2;
    env.plan.esn0_db      = '{15.0};
    for (int c = 10; c <= 16; c++) env.channel.set_level(c, 15.0);
  endfunction

  virtual task body();
    int unsigned lockstep[$] = '{10, 11, 12, 14, 15};
    int unsigned alone[$] = '{13};
    int unsigned group = 3;
    int unsigned filler = 2;

    void'($value$plusargs("GROUP=%d", group));
    void'($value$plusargs("FILLER=%d", filler));

    configure();
    send_lists(first_sf);
    send_fast(lockstep, first_sf, 0, 2047);
    env.drain();

    env.plan.clear();
    env.plan.class_of[16] = 0;
    env.plan.span_slots = 4;
    send_lists(first_sf + 1);
    send_shared(16, 17, first_sf + 1, 0, 4095, group, filler);
    env.drain();

    env.scoreboard.allow_overrun = 1'b1;
    env.plan.clear();
    env.plan.class_of[13] = 0;
    env.plan.span_slots = 2;
    send_lists(first_sf + 2);
    send_fast(alone, first_sf + 2, 0, 2047);
  endtask

  virtual function void check();
    expect_only('{StatusOk, StatusOverrun});
    if (env.measure.status_count[StatusOverrun] == 0)
      tb_error("fast_input", "no trailer with status OVERRUN");
  endfunction

endclass

// -----------------------------------------------------------------------------
// Register words away from their reset values
// -----------------------------------------------------------------------------
// W is 0, and UW, PILOT, THRESHOLD and LOOP_GAIN hold other values. MODCOD
// entry 3 uses the spare modulation code, which decodes as QPSK.
class oc_demod_test_register_words extends oc_demod_directed_test;

  localparam logic [127:0] Uw    = 128'h5B2E_C1F0_39A7_64D8_0E9C_B35A_F217_86C4;
  localparam logic [ 15:0] Pilot = 16'hC35A;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[20] = 0;
    env.plan.class_of[21] = 1;
    env.plan.span_slots   = 4;
    env.plan.window       = 0;
    env.plan.esn0_db      = '{12.0, 15.0};
    env.plan.modcods      = '{0, 3};
    env.channel.set_level(20, 15.0);
    env.channel.set_level(21, 15.0);
    superframes = 2;
  endfunction

  virtual task configure();
    super.configure();
    env.set_modcod(0, 3, modcod_word(3, 11));
    for (int n = 0; n < 4; n++) env.write(RegUw0 + 12'(4 * n), Uw[32*n+:32]);
    env.write(RegPilot, 32'(Pilot));
    env.write(RegThreshold, 32'd200);
    env.write(RegLoopGain, 32'h0000_0702);
    env.channel.uw    = Uw;
    env.channel.pilot = Pilot;
  endtask

  virtual function void check();
    expect_all(StatusOk);
  endfunction

endclass

// -----------------------------------------------------------------------------
// Windows of zero samples
// -----------------------------------------------------------------------------
// Bursts without signal on carriers without noise: every UW metric is 0.
class oc_demod_test_zero_samples extends oc_demod_directed_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[30] = 0;
    env.plan.class_of[31] = 2;
    env.plan.span_slots   = 4;
    env.plan.empty        = 100;
    env.channel.noise_rms[30] = 0.0;
    env.channel.noise_rms[31] = 0.0;
    superframes = 1;
  endfunction

endclass

// -----------------------------------------------------------------------------
// UW register unlike the sent UW in its last segment
// -----------------------------------------------------------------------------
// Half the symbols of the fourth segment differ, so its correlation is close
// to 0 while the other three still detect the burst. The gain taken from it
// is far too high and the normalized symbols saturate.
class oc_demod_test_uw_mismatch extends oc_demod_directed_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[40] = 0;
    env.plan.class_of[41] = 1;
    env.plan.span_slots   = 4;
    env.plan.esn0_db      = '{15.0};
    env.channel.set_level(40, 15.0);
    env.channel.set_level(41, 15.0);
    superframes = 1;
  endfunction

  virtual task configure();
    super.configure();
    env.write(RegUw0 + 12'hC, env.channel.uw[127:96] ^ 32'h0000_FFFF);
  endtask

  // The reference model clips both ways at both steps
  virtual function void check();
    string steps[2] = '{"normalization", "derotation"};
    for (int step = 0; step < 2; step++) begin
      tb_figure({tb_test_name, "_clipped_", steps[step]},
                $sformatf("%0d high, %0d low", oc_demod_ref_dsp::clipped[step][0],
                          oc_demod_ref_dsp::clipped[step][1]));
      for (int side = 0; side < 2; side++)
        if (oc_demod_ref_dsp::clipped[step][side] == 0)
          tb_error("uw_mismatch", $sformatf("no symbol clipped %s in the %s",
                                            side == 0 ? "high" : "low", steps[step]));
    end
  endfunction

endclass

// -----------------------------------------------------------------------------
// Carriers that fall silent
// -----------------------------------------------------------------------------
// Carrier 20 stops in the middle of its first window and carrier 22 never
// sends, so that the bank close sweeps fifteen records at once. Carrier 23
// (class 5) starts a window in each of its ten slots, each after the last
// lookup has answered, so that the close finds a carrier with every slot
// looked up. Carrier 24 (class 3, one record) stops before the end of its
// first UW region, so that its region is only queued once the ingest ends the
// window. Carrier 21, which has no list, moves the input to the next two
// superframes, and the open windows of carriers 20 and 24 end with GAP when
// the input is two superframes ahead of them.
class oc_demod_test_silent_close extends oc_demod_directed_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[20] = 0;
    env.plan.class_of[22] = 0;
    env.plan.class_of[23] = 5;
    env.plan.class_of[24] = 3;
    env.plan.span_slots   = 8;
    env.plan.esn0_db      = '{15.0};
    for (int c = 20; c <= 24; c++) env.channel.set_level(c, 15.0);
  endfunction

  virtual task body();
    int unsigned mover[$] = '{21};
    int unsigned short[$] = '{24};

    configure();
    send_lists(first_sf);
    send_shared(20, 21, first_sf, 0, 600, 1, 1);
    send_fast(short, first_sf, 0, 40);
    for (int unsigned slot = 0; slot < 10; slot++) begin
      int unsigned symbol;
      symbol = slot * 1024 + BurstStart - env.plan.window;
      env.samples.send_raw(env.channel.beat(23, first_sf, symbol),
                           {SymbolW'(symbol), SfTagW'(first_sf), CarrierW'(23)});
      repeat (20) @(posedge env.sys.clk);
    end
    send_fast(mover, first_sf + 1, 0, 199);
    send_fast(mover, first_sf + 2, 0, 199);
  endtask

  virtual function void check();
    expect_only('{StatusGap});
    if (env.measure.status_count[StatusGap] != 17)
      tb_error("silent_close", $sformatf("%0d GAP trailers, want 17",
                                         env.measure.status_count[StatusGap]));
  endfunction

endclass

// -----------------------------------------------------------------------------
// Report queue overflow
// -----------------------------------------------------------------------------
// Seventy-two bursts end OK while m_report is held, so that the 64-entry report
// queue fills and the later reports are dropped.
class oc_demod_test_report_drop extends oc_demod_directed_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    int unsigned counts[6] = '{12, 0, 0, 0, 0, 0};
    env.plan.assign_classes(counts);
    env.plan.span_slots = 6;
    env.plan.esn0_db    = '{15.0};
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 15.0);
    superframes = 1;
  endfunction

  virtual task body();
    env.scoreboard.allow_report_drop = 1'b1;
    env.report_sink.ready.held       = 1'b1;
    super.body();
  endtask

  virtual function void check();
    expect_all(StatusOk);
    if (env.scoreboard.reports_dropped == 0) tb_error("report_drop", "no report dropped");
  endfunction

endclass
