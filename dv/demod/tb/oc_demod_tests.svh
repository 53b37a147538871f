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
// Resets with every READY input high
// -----------------------------------------------------------------------------
// AXI constrains only the VALID inputs in reset, so BREADY, RREADY and the
// ready of both output sinks stay high through each reset here while every
// VALID input is low. A reset of three cycles after a normal start is
// followed by a read of ID in the first cycle after it, and two more fall in
// mid-traffic.
class oc_demod_test_reset_ready extends oc_demod_test;

  localparam int unsigned MidResets = 2;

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
    env.axil.ready_percent = 100;
    superframes = 2;
  endfunction

  // Released on a falling edge, as the environment does
  task ready_reset(int unsigned cycles);
    env.burst_sink.ready.high_in_reset  = 1'b1;
    env.report_sink.ready.high_in_reset = 1'b1;
    env.axil_vif.bready <= 1'b1;
    env.axil_vif.rready <= 1'b1;
    env.sys.rst_n       <= 1'b0;
    repeat (cycles) @(posedge env.sys.clk);
    @(negedge env.sys.clk);
    env.sys.rst_n <= 1'b1;
    env.resets++;
  endtask

  task short_reset();
    logic [31:0] data;
    logic [ 1:0] resp;
    bit          aborted;
    bit          done;

    ready_reset(3);
    done = 1'b0;
    fork
      begin
        env.axil.read(RegId, data, resp, aborted, 1'b1);
        done = 1'b1;
      end
    join_none
    @(posedge env.sys.clk);
    if (!(env.axil_vif.arvalid && env.axil_vif.arready))
      tb_error("reset_ready", "ID read not taken in the first cycle after reset");
    while (!done) @(posedge env.sys.clk);
    if (aborted || resp !== RespOkay || data !== 32'h4F43_4444)
      tb_error("reset_ready", $sformatf("ID read after reset: rresp %0d data %08h", resp, data));
  endtask

  virtual task body();
    configure();
    repeat (100) @(posedge env.sys.clk);
    short_reset();

    for (int n = 0; n < MidResets; n++) begin
      int unsigned reset_at;
      configure();
      reset_at = urand_range(30_000, 150_000);
      fork
        begin
          fork
            env.run_superframes(first_sf + 20 * n, superframes);
            repeat (reset_at) @(posedge env.sys.clk);
          join_any
          disable fork;
        end
      join
      tb_note(0, "reset_ready", $sformatf("reset at cycle %0d", tb_cycle));
      ready_reset(urand_range(3, 40));
      @(posedge env.sys.clk);
    end

    configure();
    env.run_superframes(first_sf + 20 * MidResets, superframes);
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
// Interrupt clear against an event a few cycles either side of it, then the
// trailer causes against their trailers on m_burst
// -----------------------------------------------------------------------------
// The race event is a beat counted in BAD_BEATS, and the offset is the cycle
// its beat is taken less that of the clearing write. From offset 0 on the bit
// stays set, below -8 it is clear, and in between either is accepted.
class oc_demod_test_irq_race extends oc_demod_test;

  localparam int unsigned Carrier   = 4;
  localparam int          RaceEarly = -8;
  localparam logic [31:0] TrailerIrqs = 32'h1F;

  // Race outcomes inside the uncertain offsets
  int unsigned tried     [int];
  int unsigned left_set;
  int unsigned left_clear;

  // First trailer of each status: cycle, irq then, and the bit read before
  // and after the test's own clear
  int unsigned trailers  [8];
  bit          irq_seen  [8];
  bit          bit_before[8];
  bit          bit_after [8];
  int unsigned statuses  [$];
  bit          race_done;
  bit          clearing;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[Carrier] = 0;
    env.plan.span_slots        = 4;
    env.channel.set_level(Carrier, 15.0);
    superframes = 3;
    axi_delay   = 0;
  endfunction

  virtual task configure();
    super.configure();
    env.write(RegIrqEnable, TrailerIrqs);
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  function oc_demod_list slot_list(int unsigned sf, int unsigned epoch, int unsigned slots[$]);
    oc_demod_list list;
    list          = new();
    list.carrier  = Carrier;
    list.sf       = sf & 24'hFFFFFF;
    list.epoch    = epoch;
    list.class_id = 0;
    list.beats.push_back(oc_demod_list::header(sf, epoch, 0, slots.size()));
    foreach (slots[i]) begin
      oc_demod_burst_truth burst;
      burst     = env.channel.draw_burst(Carrier, list.sf, slots[i], 0, env.plan.window, 15.0);
      burst.tid = 200 + 4 * (sf - first_sf) + i;
      env.channel.add_burst(burst);
      list.beats.push_back(oc_demod_list::record(burst.tid, slots[i], 0));
    end
    return list;
  endfunction

  // The race runs in a superframe without records. The next one holds an OK,
  // a MISSED, a GAP and a LATE burst, and the last one a NO_EPOCH burst,
  // because epoch 200 is 200 past the first epoch of bank 0.
  task build(ref int unsigned numbers[$], ref oc_demod_list built[$]);
    oc_demod_list        list;
    oc_demod_burst_truth silent;
    int unsigned         none[$];
    numbers = '{first_sf, first_sf + 1, first_sf + 2};
    built.push_back(slot_list(first_sf, 0, none));

    list           = slot_list(first_sf + 1, 0, '{0, 1, 2, 3});
    silent         = env.channel.find(Carrier, first_sf + 1, 1);
    silent.present = 1'b0;
    env.samples.add_fault(Carrier, first_sf + 1, 2048 + 500, FaultSkip);
    list.release_beat   = 4;
    list.release_symbol = 3072 + 600;
    built.push_back(list);

    built.push_back(slot_list(first_sf + 2, 200, '{0}));
  endtask

  // ---------------------------------------------------------------------------
  // Race
  // ---------------------------------------------------------------------------
  task bad_beat();
    env.marked_user = {SymbolW'(400_000), SfTagW'(first_sf), CarrierW'(Carrier)};
    env.samples.send_raw('0, env.marked_user);
  endtask

  task race();
    logic [31:0] data;
    logic [1:0]  resp;
    bit          aborted;
    int          earliest;

    for (int attempt = 0; attempt < 48; attempt++) begin
      int     delay;
      longint offset;

      // The first beat sets the bit well before the race
      bad_beat();
      repeat (12) @(posedge env.sys.clk);
      delay = attempt % 16 - 12;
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
      repeat (12) @(posedge env.sys.clk);
      env.read(RegIrqStatus, data);
      tried[int'(offset)]++;
      if (offset >= 0 && data[6] !== 1'b1)
        tb_error("irq_race", $sformatf("beat %0d cycles after the clearing write: bit clear",
                                       offset));
      else if (offset < RaceEarly && data[6] !== 1'b0)
        tb_error("irq_race", $sformatf("beat %0d cycles before the clearing write: bit set",
                                       -offset));
      else if (offset < 0 && offset >= RaceEarly) begin
        if (data[6]) left_set++;
        else left_clear++;
      end
    end

    foreach (tried[o]) $display("irq_race: offset %0d tried %0d times", o, tried[o]);
    $display("irq_race: %0d clearing writes within 8 cycles after the beat, %0d left the bit set",
             left_set + left_clear, left_set);
    if (!tried.exists(0)) tb_error("irq_race", "no beat in the cycle of the clearing write");
    if (left_set + left_clear == 0) tb_error("irq_race", "no clearing write within 8 cycles");
    earliest = 0;
    foreach (tried[o]) if (o < earliest) earliest = o;
    if (earliest >= RaceEarly) tb_error("irq_race", "no clearing write 9 or more cycles late");
  endtask

  // ---------------------------------------------------------------------------
  // Trailer causes
  // ---------------------------------------------------------------------------
  // The bit of a status must be set when its first trailer leaves, so irq is
  // high in that cycle with only the trailer causes enabled.
  task watch_trailers();
    forever begin
      int unsigned status;
      @(posedge env.sys.clk);
      if (!(env.sys.rst_n && env.burst_vif.tvalid && env.burst_vif.tready &&
            env.burst_vif.tlast && env.burst_vif.tdata[63:62] == KindTrailer))
        continue;
      status = env.burst_vif.tdata[61:59];
      if (status == StatusOk || status > StatusNoEpoch) continue;
      trailers[status]++;
      if (trailers[status] > 1) continue;
      irq_seen[status] = tb_irq;
      statuses.push_back(status);
    end
  endtask

  // Reads the bit after the trailer, clears it and reads it again. Only this
  // task clears trailer causes.
  task clear_trailer_bits();
    logic [31:0] data;
    forever begin
      int unsigned status;
      while (!race_done || statuses.size() == 0) @(posedge env.sys.clk);
      status   = statuses.pop_front();
      clearing = 1'b1;
      env.read(RegIrqStatus, data);
      bit_before[status] = data[status-1];
      env.write(RegIrqStatus, 32'(1) << (status - 1));
      env.read(RegIrqStatus, data);
      bit_after[status] = data[status-1];
      clearing          = 1'b0;
    end
  endtask

  virtual task body();
    int unsigned  numbers[$];
    oc_demod_list built[$];

    configure();
    build(numbers, built);
    fork
      env.run_built(numbers, built);
      watch_trailers();
    join_none
    while (!env.samples.started) @(posedge env.sys.clk);
    repeat (100) @(posedge env.sys.clk);
    race();
    race_done = 1'b1;

    fork
      clear_trailer_bits();
    join_none
    while (env.samples.busy() || env.lists.busy()) @(posedge env.sys.clk);
    repeat (6000) @(posedge env.sys.clk);
    while (statuses.size() != 0 || clearing) @(posedge env.sys.clk);
  endtask

  // The clear is exact only when no other trailer of the status followed
  virtual function void check();
    int unsigned want[$] = '{StatusMissed, StatusLate, StatusGap, StatusNoEpoch};
    foreach (want[i])
      if (trailers[want[i]] == 0)
        tb_error("irq_race", $sformatf("no trailer with status %s", status_name(want[i])));
    for (int status = StatusMissed; status <= StatusNoEpoch; status++) begin
      string note;
      if (trailers[status] == 0) continue;
      if (!irq_seen[status])
        tb_error("irq_race", $sformatf("irq low as the first %s trailer left", status_name(status)));
      if (!bit_before[status])
        tb_error("irq_race", $sformatf("%s clear after its trailer left", status_name(status)));
      if (trailers[status] == 1 && bit_after[status])
        tb_error("irq_race", $sformatf("%s set after its clear", status_name(status)));
      note = "";
      if (trailers[status] > 1) note = " (not checked)";
      $display("irq_race: %0d %s trailers, irq %b, bit %b before and %b after the clear%s",
               trailers[status], status_name(status), irq_seen[status], bit_before[status],
               bit_after[status], note);
    end
  endfunction

endclass
