// =============================================================================
// oc_demod_tests.svh : basic traffic, reset and register tests
// =============================================================================

// -----------------------------------------------------------------------------
// Smoke: QPSK bursts on a class-0 and a class-1 carrier at 15 dB
// -----------------------------------------------------------------------------
class oc_demod_test_smoke extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[3]  = 0;
    env.plan.class_of[17] = 1;
    env.plan.span_slots   = 2;
    env.plan.esn0_db      = '{15.0};
    env.plan.modcods      = '{0};
    env.channel.set_level(3, 15.0);
    env.channel.set_level(17, 15.0);
    superframes = 2;
  endfunction

  virtual function void check();
    expect_all(StatusOk);
  endfunction

endclass

// -----------------------------------------------------------------------------
// Random QPSK loads on mixed classes, several Es/N0, random backpressure
// -----------------------------------------------------------------------------
class oc_demod_test_qpsk_random extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    int unsigned counts[6];
    counts = '{3, 2, 2, 1, 0, 0};
    env.plan.assign_classes(counts);
    env.plan.span_slots = 8;
    env.plan.fill       = 75;
    env.plan.esn0_db    = '{3.0, 6.0, 10.0, 15.0};
    env.plan.modcods    = '{0};
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 15.0);
    superframes  = 2;
    burst_ready  = 70;
    report_ready = 60;
    stall_ppm    = 50;
    stall_max    = 400;
  endfunction

endclass

// -----------------------------------------------------------------------------
// Full load: 64 carriers on 4,090 table slots, every simulated slot a burst
// -----------------------------------------------------------------------------
class oc_demod_test_full_load extends oc_demod_test;

  // Carriers of classes 0 to 5: 409 class-5 slot units on 64 carriers
  int unsigned counts[6] = '{6, 4, 6, 10, 27, 11};

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.assign_classes(counts);
    env.plan.span_slots = 64;
    env.plan.fill       = 100;
    env.plan.esn0_db    = '{15.0};
    env.plan.modcods    = '{0};
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 15.0);
    superframes   = 1;
    lead          = 1;
    tb_max_cycles = 2_400_000;
  endfunction

  virtual task body();
    if (env.plan.table_slots() != 4090)
      tb_error("full_load", $sformatf("plan holds %0d slots, want 4090", env.plan.table_slots()));
    super.body();
  endtask

  virtual function void check();
    expect_all(StatusOk);
    tb_figure("full_load_sample_peak_4096", $sformatf("%0d", env.samples.peak_count));
    tb_figure("ring_occupancy_bound_full_load", $sformatf("%0d (carrier %0d)",
              env.measure.occupancy_max, env.measure.occupancy_carrier));
  endfunction

endclass

// -----------------------------------------------------------------------------
// Lookup burst: 64 class-3 carriers in phase, so that all 64 window starts of
// a slot arrive in 64 consecutive cycles and queue for the burst table. With
// +NO_EPOCH=1 no MODCOD bank is valid, so every lookup gives a NO_EPOCH side
// burst and the plan takes lookups only as fast as the output takes those.
// -----------------------------------------------------------------------------
class oc_demod_test_lookup_burst extends oc_demod_test;

  int unsigned counts[6] = '{0, 0, 0, 64, 0, 0};
  bit          no_epoch;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.assign_classes(counts);
    env.plan.span_slots = 16;
    env.plan.fill       = 100;
    env.plan.esn0_db    = '{15.0};
    env.plan.modcods    = '{0};
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 15.0);
    env.samples.aligned = 1'b1;
    superframes = 1;
    lead        = 1;
    void'($value$plusargs("NO_EPOCH=%d", no_epoch));
  endfunction

  virtual task configure();
    super.configure();
    if (no_epoch) env.write(RegBank0Epoch, 32'h0);
  endtask

  virtual function void check();
    expect_all(no_epoch ? StatusNoEpoch : StatusOk);
  endfunction

endclass

// -----------------------------------------------------------------------------
// Reset in mid-traffic, then traffic again
// -----------------------------------------------------------------------------
class oc_demod_test_reset extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[0]  = 0;
    env.plan.class_of[9]  = 1;
    env.plan.class_of[40] = 0;
    env.plan.span_slots   = 4;
    env.plan.esn0_db      = '{12.0};
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 12.0);
    superframes = 2;
  endfunction

  virtual task body();
    int unsigned reset_at;
    configure();
    reset_at = urand_range(30_000, 150_000);
    fork
      begin
        fork
          env.run_superframes(first_sf, superframes);
          repeat (reset_at) @(posedge env.sys.clk);
        join_any
        disable fork;
      end
    join
    tb_note(0, "reset", $sformatf("reset at cycle %0d", tb_cycle));
    env.reset(urand_range(1, 40));
    configure();
    env.run_superframes(first_sf + 40, superframes);
  endtask

endclass

// -----------------------------------------------------------------------------
// An access on every input port in the first cycle after reset
// -----------------------------------------------------------------------------
class oc_demod_test_first_access extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[5] = 0;
    env.plan.span_slots  = 1;
    env.channel.set_level(5, 15.0);
    superframes = 1;
  endfunction

  // Reset is released by hand here, so that the list and the sample beat can
  // be placed after the sources have emptied their queues in reset.
  task first_cycle();
    oc_demod_list list;
    logic [1:0]   resp;
    bit           aborted;
    bit           done;

    env.sys.rst_n <= 1'b0;
    repeat (8) @(posedge env.sys.clk);
    @(negedge env.sys.clk);
    list          = new();
    list.carrier  = 5;
    list.sf       = first_sf;
    list.class_id = 0;
    list.beats.push_back(oc_demod_list::header(list.sf, 0, 0, 0));
    env.lists.add(list);
    env.samples.current_sf   = first_sf;
    env.samples.pending      = 1'b1;
    env.samples.beat_data    = '0;
    env.samples.beat_user    = {SymbolW'(1000), SfTagW'(first_sf), CarrierW'(5)};
    env.samples.release_next = 1'b1;
    env.lists.release_next   = 1'b1;
    env.lists.ignore_lead    = 1'b1;
    env.lists.gap_percent    = 0;

    @(posedge env.sys.clk);
    env.sys.rst_n <= 1'b1;
    done = 1'b0;
    fork
      begin
        env.axil.write(RegThreshold, 32'd150, resp, aborted, 1'b1);
        done = 1'b1;
      end
    join_none
    @(posedge env.sys.clk);
    if (!(env.axil_vif.awvalid && env.axil_vif.awready && env.axil_vif.wvalid &&
          env.axil_vif.wready))
      tb_error("first_access", "register write not taken in the first cycle after reset");
    if (!(env.list_vif.tvalid && env.list_vif.tready))
      tb_error("first_access", "list beat not taken in the first cycle after reset");
    if (!(env.sample_vif.tvalid && env.sample_vif.tready))
      tb_error("first_access", "sample beat not taken in the first cycle after reset");
    while (!done) @(posedge env.sys.clk);
    env.lists.ignore_lead = 1'b0;
    env.lists.gap_percent = list_gap;
    if (resp !== RespOkay) tb_error("first_access", $sformatf("bresp %0d", resp));
  endtask

  virtual task body();
    first_cycle();
    configure();
    env.run_superframes(first_sf + 1, superframes);
  endtask

endclass

// -----------------------------------------------------------------------------
// Registers: reset values, refused values and write-one-to-clear
// -----------------------------------------------------------------------------
class oc_demod_test_registers extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  task expect_read(logic [11:0] addr, logic [31:0] want);
    logic [31:0] data;
    env.read(addr, data);
    if (data !== want)
      tb_error("registers", $sformatf("read %03h: %08h, want %08h", addr, data, want));
  endtask

  task expect_write(logic [11:0] addr, logic [31:0] data, logic [1:0] want);
    logic [1:0] resp;
    env.write_reg(addr, data, resp);
    if (resp !== want)
      tb_error("registers", $sformatf("write %03h <= %08h: bresp %0d, want %0d", addr, data, resp,
                                      want));
  endtask

  task reset_values();
    expect_read(RegId, 32'h4F43_4444);
    expect_read(RegStatus, 32'h0000_0003);
    expect_read(RegIrqStatus, 32'h0);
    expect_read(RegIrqEnable, 32'h0);
    expect_read(RegWindow, 32'd8);
    expect_read(RegThreshold, 32'd144);
    expect_read(RegLoopGain, 32'h0000_0801);
    expect_read(RegPilot, 32'h0000_4B1E);
    expect_read(RegUw0, 32'h1ACF_FC1D);
    expect_read(RegUw0 + 4, 32'h5E4D_3A27);
    expect_read(RegUw0 + 8, 32'hC3A5_960F);
    expect_read(RegUw0 + 12, 32'h8E71_B24D);
    expect_read(RegBank0Epoch, 32'h0);
    expect_read(RegBank1Epoch, 32'h0);
    for (int n = 0; n < Counters; n++) expect_read(RegCounters + 12'(4 * n), 32'h0);
    for (int n = 0; n < 16; n++) begin
      expect_read(RegBank0Mc + 12'(4 * n), 32'h0);
      expect_read(RegBank1Mc + 12'(4 * n), 32'h0);
    end
    expect_read(12'h030, 32'h0);
    expect_read(12'h0FC, 32'h0);
    expect_read(12'hFFC, 32'h0);
  endtask

  task window_limits();
    for (int w = 0; w <= 15; w++) begin
      expect_write(RegWindow, w, w <= 8 ? RespOkay : RespSlverr);
      expect_read(RegWindow, w <= 8 ? w : 8);
    end
    expect_write(RegWindow, 32'hFFFF_FFF3, RespOkay);
    expect_read(RegWindow, 32'd3);
    expect_write(RegWindow, 32'd8, RespOkay);
  endtask

  task field_masks();
    expect_write(RegThreshold, 32'hFFFF_FFFF, RespOkay);
    expect_read(RegThreshold, 32'h3FF);
    expect_write(RegLoopGain, 32'hFFFF_FFFF, RespOkay);
    expect_read(RegLoopGain, 32'h0F0F);
    expect_write(RegPilot, 32'hFFFF_1234, RespOkay);
    expect_read(RegPilot, 32'h1234);
    expect_write(RegBank1Epoch, 32'hFFFF_FFFF, RespOkay);
    expect_read(RegBank1Epoch, 32'h8000_00FF);
    expect_write(RegBank1Mc + 12'h3C, 32'hFFFF_FFFF, RespOkay);
    expect_read(RegBank1Mc + 12'h3C, 32'h07FF_FFFF);
    expect_write(RegId, 32'h0, RespOkay);
    expect_read(RegId, 32'h4F43_4444);
    expect_write(12'h030, 32'h1234_5678, RespOkay);
    expect_read(12'h030, 32'h0);
  endtask

  // A list whose first beat is no header raises LIST_ERROR
  task irq_clear();
    oc_demod_list list;
    logic [31:0]  data;

    expect_write(RegIrqEnable, 32'h1FF, RespOkay);
    list         = new();
    list.carrier = 2;
    list.beats.push_back(oc_demod_list::record(1, 0, 0));
    env.lists.ignore_lead = 1'b1;
    env.lists.add(list);
    while (env.lists.busy()) @(posedge env.sys.clk);
    repeat (20) @(posedge env.sys.clk);
    expect_read(RegIrqStatus, 32'h80);
    if (env.sys.rst_n && tb_irq !== 1'b1) tb_error("registers", "irq low with LIST_ERROR enabled");
    env.read_counter(CountListErrors, data);
    if (data != 1) tb_error("registers", $sformatf("LIST_ERRORS %0d, want 1", data));
    expect_write(RegIrqStatus, 32'h7F, RespOkay);
    expect_read(RegIrqStatus, 32'h80);
    expect_write(RegIrqEnable, 32'h7F, RespOkay);
    repeat (2) @(posedge env.sys.clk);
    if (tb_irq !== 1'b0) tb_error("registers", "irq high with LIST_ERROR disabled");
    expect_write(RegIrqEnable, 32'h1FF, RespOkay);
    expect_write(RegIrqStatus, 32'h80, RespOkay);
    expect_read(RegIrqStatus, 32'h0);
    repeat (2) @(posedge env.sys.clk);
    if (tb_irq !== 1'b0) tb_error("registers", "irq high after the clear");
  endtask

  virtual task body();
    reset_values();
    window_limits();
    field_masks();
    irq_clear();
  endtask

endclass

// -----------------------------------------------------------------------------
// Interrupt clear against an event a few cycles either side of it
// -----------------------------------------------------------------------------
// The event is a beat counted in BAD_BEATS. It is taken to happen in the cycle
// its beat is taken, and the clearing write in the cycle its data is taken, so
// the bit must stay set when the beat comes in that cycle or later.
class oc_demod_test_irq_race extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[4] = 0;
    env.plan.span_slots  = 1;
    env.plan.fill        = 0;
    env.channel.set_level(4, 15.0);
    superframes = 1;
    axi_delay   = 0;
  endfunction

  task bad_beat();
    env.marked_user = {SymbolW'(400_000), SfTagW'(first_sf), CarrierW'(4)};
    env.samples.send_raw('0, env.marked_user);
  endtask

  virtual task body();
    logic [31:0] data;
    logic [1:0]  resp;
    bit          aborted;
    int unsigned tried[int];

    configure();
    fork
      env.run_superframes(first_sf, superframes);
    join_none
    while (!env.samples.started) @(posedge env.sys.clk);
    repeat (100) @(posedge env.sys.clk);

    for (int attempt = 0; attempt < 28; attempt++) begin
      int     delay;
      longint offset;
      bit     want;

      bad_beat();
      repeat (6) @(posedge env.sys.clk);
      delay = attempt % 7 - 3;
      fork
        begin
          if (delay < 0) repeat (-delay) @(posedge env.sys.clk);
          env.axil.write(RegIrqStatus, 32'h40, resp, aborted, 1'b1);
        end
        begin
          if (delay > 0) repeat (delay) @(posedge env.sys.clk);
          bad_beat();
        end
      join
      offset = env.marked_sample - env.last_write;
      want   = offset >= 0;
      repeat (6) @(posedge env.sys.clk);
      env.read(RegIrqStatus, data);
      tried[int'(offset)]++;
      if (data[6] !== want)
        tb_error("irq_race", $sformatf("beat %0d cycles after the clearing write: bit %b, want %b",
                                       offset, data[6], want));
      if (!want) env.write(RegIrqStatus, 32'h40);
    end
    foreach (tried[o]) $display("irq_race: offset %0d tried %0d times", o, tried[o]);
    if (!tried.exists(0)) tb_error("irq_race", "no beat in the cycle of the clearing write");
    while (env.samples.busy()) @(posedge env.sys.clk);
  endtask

endclass
