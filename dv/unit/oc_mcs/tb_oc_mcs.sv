// =============================================================================
// tb_oc_mcs.sv : unit testbench of MODCOD assignment
// =============================================================================

bind oc_mcs oc_mcs_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .esn0_valid     (esn0.valid),
    .esn0_ready     (esn0.ready),
    .esn0_init      (esn0.init),
    .esn0_tid       (esn0.tid),
    .esn0_class     (esn0.report_class),
    .esn0_value     (esn0.value),
    .snap_valid     (scan.snap_valid),
    .snap_ready     (scan.snap_ready),
    .snap           (scan.snap),
    .dem_valid      (scan.dem_valid),
    .dem_ready      (scan.dem_ready),
    .dem            (scan.dem),
    .carrier_enable (tables.carrier_enable),
    .carrier_class  (tables.carrier_class),
    .modcod_esn0_req(tables.modcod_esn0_req),
    .modcod_payload (tables.modcod_payload),
    .no_usable_class(events.no_usable_class)
);

module tb_oc_mcs;
  import oc_pkg::*;

  parameter int unsigned Terminals = 256;

  localparam int EsnMax = 2 ** (Esn0W - 1) - 1;
  localparam int EsnMin = -(2 ** (Esn0W - 1));
  localparam int unsigned WatchdogCycles = 400_000;

  typedef struct packed {
    logic   init;
    tid_t   tid;
    class_t report_class;
    esn0_t  value;
  } report_item_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  oc_esn0_if esn0 ();
  oc_scan_if scan ();
  oc_tables_if tables ();
  oc_event_if events ();

  oc_mcs #(
      .Terminals(Terminals)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .esn0  (esn0.mcs),
      .scan  (scan.mcs),
      .tables(tables.user),
      .events(events.mcs)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  int model_acc   [Terminals];
  int model_held  [Terminals];
  bit model_loaded[Terminals];
  int model_count [Terminals];
  int model_min   [Terminals];
  bit logged      [Terminals];

  function automatic int clamp_esn0(int value);
    if (value > EsnMax) return EsnMax;
    if (value < EsnMin) return EsnMin;
    return value;
  endfunction

  function automatic int floor_div(int value, int divisor);
    if (value >= 0) return value / divisor;
    return -((-value + divisor - 1) / divisor);
  endfunction

  function automatic int class_offset(int k);
    return int'(ClassOffsetQ4[k]);
  endfunction

  function automatic void model_apply(report_item_t item);
    int tid;
    int referred;
    int shift;
    int smoothed;
    int limit;
    tid = int'(item.tid);
    if (item.init) begin
      model_held[tid]   = int'($signed(tables.cfg.esn0_init));
      model_loaded[tid] = 1'b0;
      model_count[tid]  = 0;
      logged[tid]       = 1'b1;
      return;
    end

    referred = clamp_esn0(int'(item.value) - class_offset(int'(item.report_class)));
    shift    = int'(tables.cfg.smooth_shift);
    if (!model_loaded[tid]) begin
      model_acc[tid] = referred * (1 << shift);
    end else begin
      model_acc[tid] = model_acc[tid] + referred - floor_div(model_acc[tid], 1 << shift);
    end
    model_loaded[tid] = 1'b1;

    smoothed = clamp_esn0(floor_div(model_acc[tid], 1 << shift));
    limit    = (tables.cfg.hyst_n == 0) ? 1 : int'(tables.cfg.hyst_n);
    if (smoothed <= model_held[tid]) begin
      model_held[tid]  = smoothed;
      model_count[tid] = 0;
    end else begin
      model_count[tid]++;
      if (model_count[tid] == 1 || smoothed < model_min[tid]) begin
        model_min[tid] = smoothed;
      end
      if (model_count[tid] >= limit) begin
        model_held[tid]  = model_min[tid];
        model_count[tid] = 0;
      end
    end
  endfunction

  function automatic int ceil_bursts(int rate, int payload);
    longint volume;
    longint divisor;
    longint count;
    volume  = 64 * longint'(rate);
    divisor = 25 * longint'(payload);
    count   = (volume + divisor - 1) / divisor;
    return (count > 255) ? 255 : int'(count);
  endfunction

  function automatic bit has_carrier(int k);
    for (int c = 0; c < NumCarriers; c++) begin
      if (tables.carrier_enable[c] && int'(tables.carrier_class[c]) == k) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic demand_t model_decide(snapshot_t snap);
    demand_t dem;
    int      best_score;
    int      pref;
    int      fallback_class;
    int      fallback_modcod;
    int      chosen_payload;

    dem            = '0;
    dem.tid        = snap.tid;
    dem.present    = snap.present;
    dem.group      = snap.group;
    dem.vbdc_bytes = snap.vbdc_bytes;
    if (!snap.present) return dem;

    best_score = -1;
    pref       = -1;
    for (int k = 0; k < NumClasses; k++) begin
      int estimate;
      int best_modcod;
      int best_payload;
      estimate     = model_held[int'(snap.tid)] + class_offset(k);
      estimate     = (estimate > EsnMax) ? EsnMax : estimate;
      best_modcod  = -1;
      best_payload = 0;
      for (int m = 0; m < NumModcods; m++) begin
        int payload;
        int needed;
        payload = int'(tables.modcod_payload[m]);
        needed  = int'($signed(tables.modcod_esn0_req[m])) + int'(tables.cfg.margin);
        if (payload != 0 && estimate >= needed && payload > best_payload) begin
          best_modcod  = m;
          best_payload = payload;
        end
      end
      if (k >= int'(snap.class_min) && has_carrier(k) && best_modcod >= 0) begin
        dem.usable[k]  = 1'b1;
        dem.modcod[k]  = modcod_t'(best_modcod);
        dem.payload[k] = payload_t'(best_payload);
        if (best_payload * (1 << (NumClasses - 1 - k)) > best_score) begin
          best_score = best_payload * (1 << (NumClasses - 1 - k));
          pref       = k;
        end
      end
    end

    if (pref >= 0) begin
      chosen_payload = int'(dem.payload[pref]);
    end else begin
      dem.no_usable   = 1'b1;
      fallback_class  = -1;
      fallback_modcod = -1;
      for (int k = int'(snap.class_min); k < NumClasses; k++) begin
        if (has_carrier(k)) fallback_class = k;
      end
      for (int m = 0; m < NumModcods; m++) begin
        if (tables.modcod_payload[m] != 0 && (fallback_modcod < 0 || $signed(
                tables.modcod_esn0_req[m]
            ) < $signed(
                tables.modcod_esn0_req[fallback_modcod]
            ))) begin
          fallback_modcod = m;
        end
      end
      if (fallback_class < 0 || fallback_modcod < 0) return dem;
      pref              = fallback_class;
      chosen_payload    = int'(tables.modcod_payload[fallback_modcod]);
      dem.usable[pref]  = 1'b1;
      dem.modcod[pref]  = modcod_t'(fallback_modcod);
      dem.payload[pref] = payload_t'(chosen_payload);
    end

    dem.pref_class = class_t'(pref);
    dem.n_cra      = burst_count_t'(ceil_bursts(int'(snap.cra_kbps), chosen_payload));
    dem.n_rbdc     = burst_count_t'(ceil_bursts(int'(snap.rbdc_kbps), chosen_payload));
    return dem;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus queues and scoreboard
  // ---------------------------------------------------------------------------
  report_item_t report_queue        [$];
  snapshot_t    snap_queue          [$];
  demand_t      expected            [$];
  int           report_gap_pct = 0;
  int           snap_gap_pct = 0;
  int           dem_ready_pct = 100;
  int           checks = 0;
  int           errors = 0;
  int           events_seen = 0;
  int           events_due = 0;
  int           reports_sent = 0;
  int           snaps_sent = 0;
  int           report_stalls = 0;
  longint       cycle = 0;
  longint       first_snap = -1;
  longint       first_dem = -1;
  longint       last_dem = -1;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      esn0.valid      <= 1'b0;
      scan.snap_valid <= 1'b0;
      scan.dem_ready  <= 1'b0;
    end else begin
      cycle++;

      // Transfers of this edge
      if (esn0.valid && esn0.ready) begin
        report_item_t item;
        item.init         = esn0.init;
        item.tid          = esn0.tid;
        item.report_class = esn0.report_class;
        item.value        = esn0.value;
        model_apply(item);
        reports_sent++;
      end
      if (esn0.valid && !esn0.ready) begin
        report_stalls++;
      end
      if (scan.snap_valid && scan.snap_ready) begin
        demand_t predicted;
        predicted = model_decide(scan.snap);
        expected.push_back(predicted);
        if (predicted.present && predicted.no_usable) events_due++;
        if (first_snap < 0) first_snap = cycle;
        snaps_sent++;
      end
      if (scan.dem_valid && scan.dem_ready) begin
        demand_t want;
        if (expected.size() == 0) begin
          check(1'b0, $sformatf("demand for tid %0d without a snapshot", scan.dem.tid));
        end else begin
          want = expected.pop_front();
          if (first_dem < 0) first_dem = cycle;
          last_dem = cycle;
          check(scan.dem === want, $sformatf(
                "tid %0d: got %p, expected %p", want.tid, scan.dem, want));
        end
      end
      if (events.no_usable_class) events_seen++;

      // Next stimulus
      if (!esn0.valid || esn0.ready) begin
        if (report_queue.size() != 0 && $urandom_range(99) >= report_gap_pct) begin
          report_item_t item;
          item = report_queue.pop_front();
          esn0.valid        <= 1'b1;
          esn0.init         <= item.init;
          esn0.tid          <= item.tid;
          esn0.report_class <= item.report_class;
          esn0.value        <= item.value;
        end else begin
          esn0.valid <= 1'b0;
        end
      end
      if (!scan.snap_valid || scan.snap_ready) begin
        if (snap_queue.size() != 0 && $urandom_range(99) >= snap_gap_pct) begin
          scan.snap_valid <= 1'b1;
          scan.snap       <= snap_queue.pop_front();
        end else begin
          scan.snap_valid <= 1'b0;
        end
      end
      scan.dem_ready <= ($urandom_range(99) < dem_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic send_init(int tid);
    report_item_t item;
    item              = '0;
    item.init         = 1'b1;
    item.tid          = tid_t'(tid);
    item.report_class = class_t'($urandom_range(7));
    item.value        = esn0_t'($urandom);
    report_queue.push_back(item);
  endtask

  task automatic send_report(int tid, int value, int report_class = 0);
    report_item_t item;
    item.init         = 1'b0;
    item.tid          = tid_t'(tid);
    item.report_class = class_t'(report_class);
    item.value        = esn0_t'(clamp_esn0(value));
    report_queue.push_back(item);
  endtask

  task automatic send_snap(int tid, bit present = 1'b1, int class_min = 0, int cra = 0,
                           int rbdc = 0, int vbdc = 0, int group = 0);
    snapshot_t snap;
    snap.tid        = tid_t'(tid);
    snap.present    = present;
    snap.group      = group_t'(group);
    snap.class_min  = class_t'(class_min);
    snap.cra_kbps   = rate_t'(cra);
    snap.rbdc_kbps  = rate_t'(rbdc);
    snap.vbdc_bytes = vbdc_t'(vbdc);
    snap_queue.push_back(snap);
  endtask

  localparam int unsigned IdleLimit = 200_000;

  task automatic wait_idle();
    int unsigned cycles;
    cycles = 0;
    do begin
      @(posedge clk);
      cycles++;
      if (cycles == IdleLimit) begin
        $fatal(1, "no progress: %0d reports, %0d snapshots and %0d demands left",
               report_queue.size(), snap_queue.size(), expected.size());
      end
    end while (report_queue.size() != 0 || esn0.valid || snap_queue.size() != 0 ||
               scan.snap_valid || expected.size() != 0);
    repeat (12) @(posedge clk);
    check(events_seen == events_due, $sformatf(
          "%0d no-usable events, expected %0d", events_seen, events_due));
    events_seen = 0;
    events_due  = 0;
  endtask

  // Reset changes on the falling edge, so that a property sees the same
  // value of rst_n in its disable condition and in its sampled values.
  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    report_queue.delete();
    snap_queue.delete();
    expected.delete();
    for (int t = 0; t < Terminals; t++) logged[t] = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    events_seen = 0;
    events_due  = 0;
  endtask

  task automatic clear_tables();
    tables.carrier_enable  = '0;
    tables.carrier_class   = '0;
    tables.modcod_esn0_req = '0;
    tables.modcod_payload  = '0;
    tables.modcod_recip    = '0;
  endtask

  // One carrier per class in the mask, carrier k carrying class k
  task automatic set_classes(class_mask_t mask);
    tables.carrier_enable = '0;
    tables.carrier_class  = '0;
    for (int k = 0; k < NumClasses; k++) begin
      tables.carrier_enable[k] = mask[k];
      tables.carrier_class[k]  = class_t'(k);
    end
  endtask

  task automatic set_modcod(int m, int esn0_req, int payload);
    tables.modcod_esn0_req[m] = esn0_t'(esn0_req);
    tables.modcod_payload[m]  = payload_t'(payload);
    tables.modcod_recip[m]    = (payload == 0) ? '0 : recip_t'((1 << 22) / (25 * payload));
  endtask

  // MODCOD m needs base + m, so the class-0 choice reads H back exactly
  task automatic set_ruler(int base);
    set_classes(6'b000001);
    tables.cfg.margin = '0;
    for (int m = 0; m < NumModcods; m++) begin
      set_modcod(m, base + m, 100 + 10 * m);
    end
  endtask

  task automatic set_config(int margin, int shift, int hyst_n, int esn0_init);
    tables.cfg.margin       = MarginW'(margin);
    tables.cfg.smooth_shift = ShiftW'(shift);
    tables.cfg.hyst_n       = HystW'(hyst_n);
    tables.cfg.esn0_init    = esn0_t'(esn0_init);
  endtask

  task automatic probe(int tid);
    set_ruler(model_held[tid] - 7);
    send_snap(tid);
    wait_idle();
  endtask

  function automatic void expect_held(int tid, int value, string where);
    check(model_held[tid] == value, $sformatf(
          "%s: model held %0d for tid %0d, hand value %0d", where, model_held[tid], tid, value));
  endfunction

  function automatic snapshot_t make_snap(int tid, int class_min);
    snapshot_t snap;
    snap           = '0;
    snap.tid       = tid_t'(tid);
    snap.present   = 1'b1;
    snap.class_min = class_t'(class_min);
    return snap;
  endfunction

  task automatic logon_all();
    for (int t = 0; t < Terminals; t++) send_init(t);
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Threshold at requirement plus margin
  // ---------------------------------------------------------------------------
  task automatic test_threshold();
    demand_t predicted;
    int      level     [3];
    int      boundary;

    clear_tables();
    set_classes(6'b111111);
    set_config(8, 2, 4, EsnMax);
    set_modcod(0, EsnMin, 100);
    set_modcod(3, 100, 300);
    set_modcod(5, -2000, 0);

    // Class 0 boundary at 108, then a negative boundary at -12
    for (int round = 0; round < 2; round++) begin
      boundary = (round == 0) ? 108 : -12;
      if (round == 1) set_modcod(3, -20, 300);
      for (int i = 0; i < 3; i++) begin
        level[i] = boundary - 1 + i;
        send_init(10 + i);
        send_report(10 + i, level[i]);
      end
      wait_idle();
      for (int i = 0; i < 3; i++) begin
        expect_held(10 + i, level[i], "threshold");
        predicted = model_decide(make_snap(10 + i, 0));
        check(predicted.modcod[0] == ((i == 0) ? 4'd0 : 4'd3), "threshold: class 0 choice");
        send_snap(10 + i, 1'b1, 0, 1000, 64);
      end
      wait_idle();
    end

    // Measured at class 3, so the class 3 estimate lands on the boundary
    set_modcod(3, 100, 300);
    for (int i = 0; i < 3; i++) begin
      send_init(20 + i);
      send_report(20 + i, 107 + i, 3);
    end
    wait_idle();
    for (int i = 0; i < 3; i++) begin
      predicted = model_decide(make_snap(20 + i, 3));
      check(predicted.usable[3] && predicted.modcod[3] == ((i == 0) ? 4'd0 : 4'd3),
            "threshold: class 3 choice");
      send_snap(20 + i, 1'b1, 3, 500, 500);
    end
    wait_idle();

    // Equal scores prefer the lower class
    clear_tables();
    set_classes(6'b000011);
    set_modcod(0, EsnMin, 100);
    set_modcod(1, 100, 200);
    send_init(30);
    send_report(30, 100 - 48 + 8);
    wait_idle();
    predicted = model_decide(make_snap(30, 0));
    check(predicted.pref_class == 3'd0 && predicted.usable == 6'b000011, "threshold: score tie");
    send_snap(30, 1'b1, 0, 100, 100);
    wait_idle();

    // Equal payloads prefer the lower MODCOD
    set_modcod(4, 0, 500);
    set_modcod(9, -10, 500);
    set_modcod(11, 20, 500);
    predicted = model_decide(make_snap(30, 0));
    check(predicted.modcod[0] == 4'd4 && predicted.modcod[1] == 4'd4, "threshold: payload tie");
    send_snap(30, 1'b1, 0, 100, 100);
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Steady reports converge from above and below
  // ---------------------------------------------------------------------------
  task automatic test_converge();
    int shifts [6] = '{0, 1, 2, 3, 5, 7};
    int target;
    int count;

    clear_tables();
    for (int i = 0; i < 6; i++) begin
      set_config(0, shifts[i], 2, EsnMax);
      target = 300 - 17 * i;
      count  = (1 << shifts[i]) * 12 + 20;
      send_init(40 + 2 * i);
      send_init(41 + 2 * i);
      send_report(40 + 2 * i, target + 400);
      send_report(41 + 2 * i, target - 400);
      for (int n = 0; n < count; n++) begin
        send_report(40 + 2 * i, target);
        send_report(41 + 2 * i, target);
      end
      wait_idle();
      expect_held(40 + 2 * i, target, "converge from above");
      expect_held(41 + 2 * i, target, "converge from below");
      probe(40 + 2 * i);
      probe(41 + 2 * i);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Saturation of R, S and the class estimates
  // ---------------------------------------------------------------------------
  task automatic test_extremes();
    demand_t predicted;
    clear_tables();
    set_classes(6'b111111);
    set_config(0, 0, 1, EsnMax);
    set_modcod(0, EsnMin, 100);
    set_modcod(1, EsnMax, 200);

    // Held value at the top of the range, so every estimate saturates
    send_init(80);
    send_report(80, EsnMax + 100);
    wait_idle();
    expect_held(80, EsnMax, "extremes: top");
    predicted = model_decide(make_snap(80, 0));
    check(predicted.usable == 6'b111111 && predicted.modcod[5] == 4'd1, "extremes: top usable");
    send_snap(80, 1'b1, 0, 65535, 1);
    wait_idle();

    // The lowest report measured at class 5
    send_init(81);
    send_report(81, EsnMin, 5);
    wait_idle();
    expect_held(81, EsnMin, "extremes: bottom");
    send_snap(81, 1'b1, 0, 1, 65535);
    wait_idle();

    // A smaller shift on a loaded accumulator drives S past the range
    for (int i = 0; i < 2; i++) begin
      set_config(0, 7, 1, 0);
      send_init(82 + i);
      send_report(82 + i, (i == 0) ? 2000 : -2000);
      wait_idle();
      set_config(0, 1, 1, 0);
      send_report(82 + i, (i == 0) ? 2000 : -2000);
      wait_idle();
      expect_held(82 + i, (i == 0) ? EsnMax : EsnMin, "extremes: shift lowered");
      send_snap(82 + i);
      wait_idle();
      for (int n = 0; n < 30; n++) send_report(82 + i, 5);
      wait_idle();
      probe(82 + i);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drop at once, raise after hyst_n reports to the run minimum
  // ---------------------------------------------------------------------------
  task automatic test_hysteresis();
    int values[17] = '{
        420,
        410,
        415,
        412,
        414,
        413,
        411,
        414,
        415,
        411,
        414,
        413,
        415,
        600,
        700,
        650,
        500
    };
    int helds[17] = '{
        420,
        410,
        410,
        410,
        412,
        412,
        411,
        411,
        411,
        411,
        411,
        411,
        413,
        413,
        413,
        600,
        500
    };

    clear_tables();
    set_config(0, 0, 3, EsnMax);
    send_init(60);
    for (int i = 0; i < 17; i++) begin
      send_report(60, values[i]);
      wait_idle();
      expect_held(60, helds[i], $sformatf("hysteresis step %0d", i));
      probe(60);
    end

    // hyst_n of 0 raises at the first report above H
    set_config(0, 0, 0, 100);
    send_init(61);
    send_report(61, 130);
    wait_idle();
    expect_held(61, 130, "hyst_n 0");
    probe(61);

    // Lowering hyst_n in a run ends it at the next report above H
    set_config(0, 0, 8, 100);
    send_init(62);
    for (int i = 0; i < 4; i++) send_report(62, 140 - i);
    wait_idle();
    expect_held(62, 100, "long run");
    set_config(0, 0, 2, 100);
    send_report(62, 150);
    wait_idle();
    expect_held(62, 137, "shortened run");
    probe(62);

    // Smoothing and hysteresis together
    set_config(0, 2, 4, 0);
    send_init(63);
    for (int i = 0; i < 40; i++) begin
      send_report(63, (i < 20) ? 200 : 50, i % 6);
      if (i % 4 == 3) begin
        wait_idle();
        probe(63);
      end
    end
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Back-to-back reports on one terminal and on a shared row
  // ---------------------------------------------------------------------------
  task automatic test_back_to_back();
    int base;
    clear_tables();
    report_gap_pct = 0;
    for (int round = 0; round < 40; round++) begin
      set_config(0, $urandom_range(7), $urandom_range(15), int'($urandom_range(200)) - 100);
      base = int'($urandom_range(400)) - 200;
      for (int t = 0; t < 8; t++) begin
        if (round == 0 || $urandom_range(9) == 0) send_init(t);
      end
      for (int n = 0; n < 200; n++) begin
        int tid;
        int pick;
        pick = $urandom_range(9);
        tid  = (round % 4 == 0) ? 3 : (pick < 5 ? pick : $urandom_range(7));
        if ($urandom_range(49) == 0) begin
          send_init(tid);
        end else begin
          send_report(tid, base + int'($urandom_range(40)) + class_offset(pick % 6), pick % 6);
        end
      end
      wait_idle();
      for (int t = 0; t < 8; t++) probe(t);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Logon records among reports of one row
  // ---------------------------------------------------------------------------
  // Tids 4 to 7 share a row. Fillers on other rows set the distance in cycles
  // between the two records, from back to back up to past the write history.
  task automatic send_fillers(int count);
    for (int n = 0; n < count; n++) send_report(200 + 4 * n, int'($urandom_range(200)));
  endtask

  // Tid 4 gets a loaded accumulator, a held value below the next reports and
  // a run in progress, which a lost logon record would leave behind.
  task automatic load_tid4(int init);
    set_config(0, 2, 4, init);
    send_init(4);
    send_init(5);
    wait_idle();
    send_report(4, init - 300);
    send_report(4, init - 250);
    send_report(4, init - 200);
    wait_idle();
    check(model_held[4] < init - 250 && model_count[4] != 0 && model_loaded[4],
          "logon forwarding: tid 4 not loaded with a run");
  endtask

  task automatic test_logon_forwarding();
    int init;
    clear_tables();
    report_gap_pct = 0;
    for (int gap = 0; gap <= 5; gap++) begin
      init = 40 + 10 * gap;

      // Report of tid 5, then the logon of tid 4
      load_tid4(init);
      send_report(5, int'($urandom_range(200)) - 100);
      send_fillers(gap);
      send_init(4);
      wait_idle();
      expect_held(4, init, $sformatf("logon %0d cycles after a row partner's report", gap + 1));
      probe(4);
      probe(5);

      // First report after that logon sets the accumulator outright
      send_report(4, init - 60);
      wait_idle();
      expect_held(4, init - 60, $sformatf("first report, logon %0d cycles behind", gap + 1));
      probe(4);

      // Logon of tid 4, then a report of tid 4 and one of tid 5
      load_tid4(init);
      send_init(4);
      send_fillers(gap);
      send_report(4, init - 70);
      send_report(5, int'($urandom_range(200)) - 100);
      wait_idle();
      expect_held(4, init - 70, $sformatf("report %0d cycles after its own logon", gap + 1));
      probe(4);
      probe(5);

      // A run after the logon starts from zero
      for (int n = 0; n < 3; n++) send_report(4, init + 20);
      wait_idle();
      expect_held(4, init - 70, "run of three after logon");
      probe(4);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Snapshot offered with a report of the same row
  // ---------------------------------------------------------------------------
  // With a shift of 0 and hyst_n of 1 every report sets H, and the ruler reads
  // H back, so a lookup that runs ahead of the row write shows a stale value.
  task automatic test_snap_after_report();
    int tid;
    int neighbour;
    clear_tables();
    set_config(0, 0, 1, 0);
    set_ruler(-8);
    report_gap_pct = 0;
    for (int t = 0; t < 8; t++) send_init(t);
    wait_idle();
    for (int n = 0; n < 300; n++) begin
      snap_gap_pct = ($urandom_range(3) == 0) ? 50 : 0;
      tid          = $urandom_range(7);
      neighbour    = (tid & ~3) | int'($urandom_range(3));
      send_report(tid, int'($urandom_range(15)) - 8);
      if ($urandom_range(1) == 0) begin
        send_report(neighbour, int'($urandom_range(15)) - 8);
      end
      send_snap(($urandom_range(1) == 0) ? tid : neighbour);
      wait_idle();
    end
    snap_gap_pct = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Burst counts against exact integer ceilings
  // ---------------------------------------------------------------------------
  function automatic int gcd64(int payload);
    int common;
    common = 1;
    while (common < 64 && payload % (2 * common) == 0) common *= 2;
    return common;
  endfunction

  function automatic int pick_rate(int payload);
    int step;
    int rate;
    case ($urandom_range(
        5
    ))
      0: return 0;
      1: return 65535;
      2: return $urandom_range(65535);
      3: return $urandom_range(255);
      default: begin
        // On or next to an exact multiple of 25 x payload
        step = 25 * payload / gcd64(payload);
        rate = step * int'($urandom_range(65535 / step)) + int'($urandom_range(2)) - 1;
        return (rate < 0) ? 0 : ((rate > 65535) ? 65535 : rate);
      end
    endcase
  endfunction

  task automatic test_ceilings();
    int payload;
    clear_tables();
    set_config(0, 0, 1, 0);
    set_classes(6'b000001);
    logon_all();
    dem_ready_pct = 70;
    for (int round = 0; round < 60; round++) begin
      case (round % 6)
        0: payload = 1;
        1: payload = 4095;
        2: payload = 1 << $urandom_range(11);
        default: payload = $urandom_range(4095, 1);
      endcase
      tables.modcod_payload = '0;
      set_modcod(round % NumModcods, EsnMin, payload);
      for (int t = Terminals - 1; t >= 0; t--) begin
        send_snap(t, 1'b1, 0, pick_rate(payload), pick_rate(payload), $urandom);
      end
      wait_idle();
    end
    dem_ready_pct = 100;
  endtask

  // ---------------------------------------------------------------------------
  // No usable class
  // ---------------------------------------------------------------------------
  task automatic test_fallback();
    demand_t predicted;
    clear_tables();
    set_config(8, 2, 4, 0);
    send_init(70);
    send_init(71);
    wait_idle();

    // Every requirement above the estimate, two tied for the lowest
    set_classes(6'b001010);
    set_modcod(2, 900, 400);
    set_modcod(5, 700, 300);
    set_modcod(9, 700, 200);
    set_modcod(12, 600, 0);
    predicted = model_decide(make_snap(70, 0));
    check(predicted.no_usable && predicted.usable == 6'b001000 && predicted.modcod[3] == 4'd5,
          "fallback: class 3 with MODCOD 5");
    send_snap(70, 1'b1, 0, 800, 300);
    send_snap(70, 1'b1, 1, 800, 300);

    // No carrier from class_min up
    predicted = model_decide(make_snap(70, 4));
    check(predicted.no_usable && predicted.usable == '0, "fallback: no carrier");
    send_snap(70, 1'b1, 4, 800, 300);
    wait_idle();

    // A lower class with a carrier but below class_min
    set_modcod(5, -100, 300);
    set_classes(6'b000101);
    predicted = model_decide(make_snap(71, 1));
    check(!predicted.no_usable && predicted.pref_class == 3'd2, "fallback: class 2 usable");
    send_snap(71, 1'b1, 1, 64, 64);
    wait_idle();
    set_classes(6'b000001);
    predicted = model_decide(make_snap(71, 1));
    check(predicted.no_usable && predicted.usable == '0 && predicted.present,
          "fallback: no class left");
    send_snap(71, 1'b1, 1, 64, 64);
    send_snap(71, 1'b1, 0, 64, 64);
    wait_idle();

    // No enabled MODCOD at all
    tables.modcod_payload = '0;
    set_classes(6'b111111);
    predicted = model_decide(make_snap(70, 0));
    check(predicted.no_usable && predicted.usable == '0, "fallback: no MODCOD");
    send_snap(70, 1'b1, 0, 800, 300);

    // Absent terminals carry nothing
    send_snap(72, 1'b0, 0, 800, 300, 77, 5);
    send_snap(73, 1'b0, 2, 0, 0, 0, 0);
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Report and snapshot rates
  // ---------------------------------------------------------------------------
  task automatic test_throughput();
    int     stalls_before;
    longint span;

    clear_tables();
    randomize_tables();
    set_config(8, 2, 4, 0);
    report_gap_pct = 0;
    snap_gap_pct   = 0;
    dem_ready_pct  = 100;

    // One report per cycle with no scan in progress, runs on one tid and one row
    stalls_before  = report_stalls;
    for (int n = 0; n < 2048; n++) begin
      int tid;
      tid = (n < 512) ? 5 : ((n < 1024) ? (n % 4) : $urandom_range(Terminals - 1));
      if (!logged[tid] && n < 1024) send_init(tid);
      else send_report(tid, int'($urandom_range(600)) - 300, $urandom_range(5));
    end
    wait_idle();
    check(report_stalls == stalls_before, $sformatf(
          "throughput: %0d report stall cycles outside a scan", report_stalls - stalls_before));

    // One snapshot per cycle through to the demand port
    first_snap = -1;
    first_dem  = -1;
    for (int t = Terminals - 1; t >= 0; t--) begin
      send_snap(t, logged[t], $urandom_range(5), $urandom, $urandom);
    end
    wait_idle();
    span = last_dem - first_snap + 1;
    $display("oc_mcs throughput: %0d snapshots in %0d cycles, first demand after %0d cycles",
             Terminals, span, first_dem - first_snap);
    check(span <= longint'(Terminals) + 20, "throughput: below one snapshot per cycle");
  endtask

  // ---------------------------------------------------------------------------
  // Random tables, configuration, reports and scans
  // ---------------------------------------------------------------------------
  task automatic randomize_tables();
    for (int c = 0; c < NumCarriers; c++) begin
      tables.carrier_enable[c] = ($urandom_range(3) == 0);
      tables.carrier_class[c]  = class_t'($urandom_range(5));
    end
    for (int m = 0; m < NumModcods; m++) begin
      case ($urandom_range(
          4
      ))
        0: set_modcod(m, int'($urandom_range(600)) - 250, 0);
        1: set_modcod(m, int'($urandom_range(600)) - 250, 100 * $urandom_range(4, 1));
        default: set_modcod(m, int'($urandom_range(600)) - 250, $urandom_range(4095, 1));
      endcase
    end
  endtask

  task automatic random_round(int reports);
    set_config($urandom_range(40), $urandom_range(4), $urandom_range(6), int'($urandom_range(400
               )) - 200);
    for (int n = 0; n < reports; n++) begin
      int tid;
      tid = ($urandom_range(1) == 0) ? $urandom_range(15) : $urandom_range(Terminals - 1);
      if (!logged[tid] || $urandom_range(30) == 0) begin
        send_init(tid);
      end else begin
        send_report(tid, int'($urandom_range(700)) - 300, $urandom_range(5));
      end
    end
  endtask

  task automatic random_scan();
    for (int t = Terminals - 1; t >= 0; t--) begin
      send_snap(t, logged[t] && ($urandom_range(7) != 0), $urandom_range(5), $urandom,
                ($urandom_range(2) == 0) ? 0 : $urandom, $urandom, $urandom_range(31));
    end
  endtask

  task automatic test_random();
    clear_tables();
    for (int round = 0; round < 12; round++) begin
      report_gap_pct = $urandom_range(2) * 30;
      snap_gap_pct   = $urandom_range(2) * 30;
      dem_ready_pct  = 40 + $urandom_range(60);
      random_round(600);
      wait_idle();
      randomize_tables();
      random_scan();
      wait_idle();
    end
    report_gap_pct = 0;
    snap_gap_pct   = 0;
    dem_ready_pct  = 100;
  endtask

  // Reports and snapshots offered together, which the plan sequence avoids
  task automatic test_mixed();
    clear_tables();
    randomize_tables();
    report_gap_pct = 50;
    snap_gap_pct   = 50;
    for (int round = 0; round < 6; round++) begin
      random_round(300);
      random_scan();
      wait_idle();
    end
    report_gap_pct = 0;
    snap_gap_pct   = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Reset under traffic
  // ---------------------------------------------------------------------------
  task automatic test_reset();
    clear_tables();
    randomize_tables();
    for (int round = 0; round < 6; round++) begin
      dem_ready_pct = 60;
      random_round(200);
      random_scan();
      repeat ($urandom_range(400, 20)) @(posedge clk);
      do_reset($urandom_range(5, 1));

      // Traffic from the first cycle after reset
      for (int t = 0; t < 16; t++) send_init(t);
      for (int t = 0; t < 16; t++) send_report(t, int'($urandom_range(600)) - 300);
      wait_idle();
      for (int t = 15; t >= 0; t--) send_snap(t, 1'b1, 0, $urandom_range(2000), 0);
      wait_idle();
    end
    dem_ready_pct = 100;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic run_test(string name);
    int errors_before;
    errors_before = errors;
    case (name)
      "threshold":         test_threshold();
      "converge":          test_converge();
      "extremes":          test_extremes();
      "hysteresis":        test_hysteresis();
      "back_to_back":      test_back_to_back();
      "snap_after_report": test_snap_after_report();
      "logon_forwarding":  test_logon_forwarding();
      "ceilings":          test_ceilings();
      "fallback":          test_fallback();
      "throughput":        test_throughput();
      "random":            test_random();
      "mixed":             test_mixed();
      "reset":             test_reset();
      default:             check(1'b0, {"unknown test ", name});
    endcase
    $display("oc_mcs %s: %s", name, (errors == errors_before) ? "passed" : "failed");
  endtask

  string tests[$] = '{
      "threshold",
      "converge",
      "extremes",
      "hysteresis",
      "back_to_back",
      "snap_after_report",
      "logon_forwarding",
      "ceilings",
      "fallback",
      "throughput",
      "random",
      "mixed",
      "reset"
  };

  initial begin
    string only;
    int    passed;
    int    failed;
    int    errors_before;

    clear_tables();
    set_config(8, 2, 4, 0);
    esn0.valid      = 1'b0;
    scan.snap_valid = 1'b0;
    scan.dem_ready  = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    if ($value$plusargs("test=%s", only)) begin
      tests = '{only};
    end

    passed = 0;
    failed = 0;
    foreach (tests[i]) begin
      errors_before = errors;
      run_test(tests[i]);
      if (errors == errors_before) passed++;
      else failed++;
    end

    $display("oc_mcs: %0d reports, %0d snapshots, %0d report stall cycles, %0d checks",
             reports_sent, snaps_sent, report_stalls, checks);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "oc_mcs unit test failed");
    end
    $finish;
  end

  // Watchdog
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = WatchdogCycles;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog expired after %0d cycles", limit);
  end

endmodule
