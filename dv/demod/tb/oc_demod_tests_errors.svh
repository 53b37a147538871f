// =============================================================================
// oc_demod_tests_errors.svh : error cases of the input, lists and output
// =============================================================================

// -----------------------------------------------------------------------------
// LATE: the records of the highest carrier's list wait after its header until
// two of its windows have started. In the third and fourth superframes its
// slot 2 record is taken 2 and about 120 cycles after the window start, while
// the lookup may still find it.
// -----------------------------------------------------------------------------
class oc_demod_test_late extends oc_demod_test;

  localparam int unsigned Carrier = 20;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[5]       = 0;
    env.plan.class_of[Carrier] = 0;
    env.plan.span_slots        = 4;
    env.channel.set_level(5, 15.0);
    env.channel.set_level(Carrier, 15.0);
    superframes = 4;
  endfunction

  // The list source pauses from a few beats before the window start of slot
  // 2 until delay cycles after it, then sends the held record.
  task record_after_start(int unsigned sf, int unsigned delay);
    int unsigned start_symbol;
    start_symbol = 2048 + 16 - env.plan.window;
    while (env.samples.current_sf != sf || env.samples.next_symbol[Carrier] < start_symbol - 4)
      @(posedge env.sys.clk);
    env.lists.gap_percent = 100;
    env.marked_sample     = -1;
    env.marked_user       = {SymbolW'(start_symbol), SfTagW'(sf), CarrierW'(Carrier)};
    while (env.marked_sample < 0) @(posedge env.sys.clk);
    repeat (delay) @(posedge env.sys.clk);
    env.lists.gap_percent = list_gap;
  endtask

  virtual task body();
    int unsigned  numbers[$];
    oc_demod_list built[$];
    configure();
    env.build_superframes(first_sf, superframes, numbers, built);
    foreach (built[i]) begin
      if (built[i].carrier != Carrier) continue;
      if (built[i].sf == numbers[1]) begin
        built[i].release_beat   = 1;
        built[i].release_symbol = 1024 + 600;
      end else if (built[i].sf == numbers[2] || built[i].sf == numbers[3]) begin
        built[i].release_beat   = 3;
        built[i].release_symbol = 2048 + 16 - env.plan.window + 1;
      end
    end
    fork
      begin
        record_after_start(numbers[2], 0);
        record_after_start(numbers[3], 120);
      end
    join_none
    env.run_built(numbers, built);
  endtask

  virtual function void check();
    int unsigned want;
    want = 2 + env.scoreboard.races_late;
    $display("late: %0d records taken during their lookup, %0d of them LATE",
             env.model.lookup_races, env.scoreboard.races_late);
    if (env.model.lookup_races != 2)
      tb_error("late", $sformatf("%0d records taken during their lookup, want 2",
                                 env.model.lookup_races));
    if (env.measure.status_count[StatusLate] != want)
      tb_error("late", $sformatf("%0d LATE trailers, want %0d", env.measure.status_count[StatusLate],
                                 want));
  endfunction

endclass

// -----------------------------------------------------------------------------
// GAP: a skipped and a repeated index inside windows, a skip outside
// -----------------------------------------------------------------------------
class oc_demod_test_gap extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[1]  = 0;
    env.plan.class_of[30] = 1;
    env.plan.span_slots   = 4;
    env.channel.set_level(1, 15.0);
    env.channel.set_level(30, 15.0);
    superframes = 2;
  endfunction

  virtual task body();
    env.samples.add_fault(1, first_sf, 1024 + 500, FaultSkip);
    env.samples.add_fault(1, first_sf, 2048 + 60, FaultSkip);
    env.samples.add_fault(1, first_sf, 3072 + 1000, FaultSkip);
    env.samples.add_fault(30, first_sf, 1024 + 700, FaultRepeat);
    env.samples.add_fault(30, first_sf + 1, 20, FaultSkip);
    super.body();
  endtask

  virtual function void check();
    if (env.measure.status_count[StatusGap] != 4)
      tb_error("gap", $sformatf("%0d GAP trailers, want 4", env.measure.status_count[StatusGap]));
  endfunction

endclass

// -----------------------------------------------------------------------------
// GAP on a window start: a run of skipped indices ends on the first beat of
// the next slot's window, after the UW region on carrier 1 and inside it on
// carrier 30, so the beat that cuts one window must start the next
// -----------------------------------------------------------------------------
class oc_demod_test_gap_start extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[1]  = 0;
    env.plan.class_of[30] = 1;
    env.plan.span_slots   = 4;
    env.channel.set_level(1, 15.0);
    env.channel.set_level(30, 15.0);
    superframes = 2;
  endfunction

  virtual task body();
    for (int symbol = 1024 + 900; symbol < 2048 + 8; symbol++)
      env.samples.add_fault(1, first_sf, symbol, FaultSkip);
    for (int symbol = 40; symbol < 1024 + 8; symbol++)
      env.samples.add_fault(30, first_sf, symbol, FaultSkip);
    super.body();
  endtask

  virtual function void check();
    if (env.measure.status_count[StatusGap] != 2)
      tb_error("gap_start", $sformatf("%0d GAP trailers, want 2",
                                      env.measure.status_count[StatusGap]));
  endfunction

endclass

// -----------------------------------------------------------------------------
// Silent carrier: open window closed at n + 2, unlooked-up slots at the close
// -----------------------------------------------------------------------------
class oc_demod_test_silent extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[2]  = 0;
    env.plan.class_of[9]  = 1;
    env.plan.class_of[33] = 2;
    env.plan.span_slots   = 8;
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 15.0);
    superframes = 3;
  endfunction

  virtual task body();
    env.samples.add_fault(9, first_sf, 1024 + 600, FaultSilence);
    super.body();
  endtask

  virtual function void check();
    if (env.measure.status_count[StatusGap] != 3)
      tb_error("silent", $sformatf("%0d GAP trailers, want 3", env.measure.status_count[StatusGap]));
  endfunction

endclass

// -----------------------------------------------------------------------------
// Bad beats: indices out of range for the class, carriers without a list
// -----------------------------------------------------------------------------
class oc_demod_test_bad_beats extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[4]  = 0;
    env.plan.class_of[12] = 1;
    env.plan.class_of[50] = 0;
    env.plan.no_list[50]  = 1'b1;
    env.plan.span_slots   = 4;
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 15.0);
    superframes = 2;
  endfunction

  // Out-of-range beats go between windows, where the next beat's index
  // cannot end one.
  virtual task body();
    env.samples.add_fault(4, first_sf, 1000, FaultIndex, 327_680);
    env.samples.add_fault(4, first_sf, 2030, FaultIndex, 500_000);
    env.samples.add_fault(12, first_sf, 1000, FaultIndex, 163_840);
    env.samples.add_fault(12, first_sf + 1, 1010, FaultIndex, 327_679);
    super.body();
  endtask

endclass

// -----------------------------------------------------------------------------
// List rules: each rule broken once between good lists
// -----------------------------------------------------------------------------
class oc_demod_test_list_rules extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[4]  = 0;
    env.plan.class_of[8]  = 1;
    env.plan.class_of[10] = 0;
    foreach (env.plan.no_list[c]) env.plan.no_list[c] = 1'b1;
    env.plan.span_slots = 4;
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 15.0);
    superframes = 2;
  endfunction

  function oc_demod_list make(int unsigned carrier, int unsigned sf, int unsigned epoch,
                              int unsigned class_id, int unsigned starts[$], int records = -1);
    oc_demod_list list;
    int           last;
    list          = new();
    list.carrier  = carrier;
    list.sf       = sf & 24'hFFFFFF;
    list.epoch    = epoch;
    list.class_id = class_id;
    list.beats.push_back(oc_demod_list::header(sf, epoch, class_id,
                                               records < 0 ? starts.size() : records));
    last = -1;
    foreach (starts[i]) begin
      oc_demod_burst_truth burst;
      list.beats.push_back(oc_demod_list::record(100 + i, starts[i], 0));

      // A record that does not start above the last one taken is dropped, so
      // the burst drawn for the first record of that slot stays
      if (starts[i] >= 320 || starts[i] % (1 << class_id) != 0 || int'(starts[i]) <= last)
        continue;
      last = starts[i];
      if ((starts[i] >> class_id) < env.plan.slots_of(carrier)) begin
        burst = env.channel.draw_burst(carrier, list.sf, starts[i] >> class_id, class_id,
                                       env.plan.window, 15.0);
        burst.tid = 100 + i;
        env.channel.add_burst(burst);
      end
    end
    return list;
  endfunction

  virtual task body();
    oc_demod_list list;
    int unsigned  sf;
    int unsigned  numbers[$];
    int unsigned  none[$];

    configure();
    sf = first_sf;

    // First beat not a header, then a class above 5
    list = make(4, sf, 0, 0, '{0});
    void'(list.beats.pop_front());
    env.lists.add(list);
    list = make(4, sf, 0, 6, none);
    env.lists.add(list);

    // Good list, then carriers not above it and a foreign epoch
    env.lists.add(make(4, sf, 0, 0, '{0, 1, 2, 3}));
    env.lists.add(make(4, sf, 0, 0, '{0}));
    env.lists.add(make(2, sf, 0, 0, '{0}));
    env.lists.add(make(6, sf, 1, 0, '{0}));

    // Records off the grid, repeated and out of range
    env.lists.add(make(8, sf, 0, 1, '{0, 1, 2, 2, 320}));

    // Fewer records than the header says, then a beat of the wrong kind
    env.lists.add(make(10, sf, 0, 0, '{0, 1}, 3));
    list = make(12, sf, 0, 0, '{0, 1});
    list.beats[1][63:60] = 4'd3;
    env.lists.add(list);

    // Next superframe: table slots past 4,096, then more records than said
    for (int c = 20; c < 32; c++) env.lists.add(make(c, sf + 1, 0, 0, none));
    env.lists.add(make(32, sf + 1, 0, 0, none));
    env.lists.add(make(33, sf + 1, 0, 4, none));
    env.lists.add(make(40, sf + 1, 0, 4, '{0, 16}, 1));

    // The third superframe has no lists and closes the second one's bank
    env.samples.current_sf = sf;
    while (env.lists.busy()) @(posedge env.sys.clk);
    numbers = '{sf, sf + 1, sf + 2};
    env.samples.start(numbers);

    // A list for a superframe the input has passed, once a beat of the next
    // one has been taken
    while (env.samples.current_sf != sf + 1) @(posedge env.sys.clk);
    repeat (200) @(posedge env.sys.clk);
    env.lists.add(make(60, sf, 0, 0, none));
    while (env.samples.busy()) @(posedge env.sys.clk);
  endtask

endclass

// -----------------------------------------------------------------------------
// List hold: 18 ahead of the input is held, 17 ahead is not
// -----------------------------------------------------------------------------
class oc_demod_test_list_hold extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[7] = 0;
    env.plan.span_slots  = 1;
    env.plan.fill        = 100;
    env.channel.set_level(7, 15.0);
    superframes = 19;
    lead        = 18;
  endfunction

  virtual task body();
    int unsigned  numbers[$];
    oc_demod_list built[$];
    oc_demod_list last;
    longint       wait_from;

    configure();
    env.build_superframes(first_sf, superframes, numbers, built);
    last = built[built.size()-1];
    fork
      env.run_built(numbers, built);
    join_none

    // The list 18 ahead waits for the input to move on
    while (env.samples.current_sf != first_sf || !env.samples.started) @(posedge env.sys.clk);
    repeat (4000) @(posedge env.sys.clk);
    if (last.taken_cycle >= 0)
      tb_error("list_hold", "list 18 superframes ahead taken before the input moved on");
    while (env.samples.current_sf == first_sf) @(posedge env.sys.clk);
    wait_from = longint'(env.samples.now);
    while (last.taken_cycle < 0) @(posedge env.sys.clk);
    tb_figure("list_hold_release_cycles", $sformatf("%0d", last.taken_cycle - wait_from));
    if (last.taken_cycle - wait_from > 4400 + 64)
      tb_error("list_hold", $sformatf("list 18 ahead released %0d cycles after the input moved on",
                                      last.taken_cycle - wait_from));
    while (env.samples.busy() || env.lists.busy()) @(posedge env.sys.clk);
    check_list_holds('{last.sf});
  endtask

endclass

// -----------------------------------------------------------------------------
// Output drops under long m_burst and m_report stalls
// -----------------------------------------------------------------------------
class oc_demod_test_output_drop extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    int unsigned counts[6];
    counts = '{8, 2, 0, 0, 0, 0};
    env.plan.assign_classes(counts);
    env.plan.span_slots = 4;
    env.plan.esn0_db    = '{12.0};
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 12.0);
    superframes  = 2;
    burst_ready  = 50;
    report_ready = 20;
    stall_ppm    = 30;
    stall_max    = 20_000;
  endfunction

  virtual task body();
    env.scoreboard.allow_llr_drop    = 1'b1;
    env.scoreboard.allow_burst_drop  = 1'b1;
    env.scoreboard.allow_report_drop = 1'b1;
    env.model.trailer_margin         = 400_000;
    configure();
    fork
      begin
        repeat (40_000) @(posedge env.sys.clk);
        // No stall starts once the drain has begun
        env.burst_sink.ready.held  = !env.draining;
        env.report_sink.ready.held = !env.draining;
        repeat (60_000) @(posedge env.sys.clk);
        env.burst_sink.ready.held  = 1'b0;
        env.report_sink.ready.held = 1'b0;
      end
    join_none
    env.run_superframes(first_sf, superframes);
  endtask

endclass

// -----------------------------------------------------------------------------
// WINDOW written in mid-traffic, up and down
// -----------------------------------------------------------------------------
class oc_demod_test_window_write extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[3]  = 0;
    env.plan.class_of[11] = 0;
    env.plan.class_of[19] = 1;
    env.plan.span_slots   = 8;
    env.plan.window       = 3;
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 15.0);
    superframes = 2;
  endfunction

  // Writes that land in an open window with a larger or a smaller W latched
  int unsigned lowered;
  int unsigned raised;

  virtual task body();
    bit done;
    configure();
    done = 1'b0;
    fork
      begin
        while (!done) begin
          int unsigned value;
          repeat (urand_range(2000, 12_000)) @(posedge env.sys.clk);
          if (done) break;
          value = urand_range(3, 8);
          foreach (env.model.windows[c])
            if (env.model.windows[c].open) begin
              if (env.model.windows[c].w > int'(value)) lowered++;
              if (env.model.windows[c].w < int'(value)) raised++;
            end
          env.write(RegWindow, value);
        end
      end
    join_none
    env.run_superframes(first_sf, superframes);
    done = 1'b1;
  endtask

  virtual function void check();
    tb_figure("window_write_in_window", $sformatf("%0d lowered, %0d raised", lowered, raised));
    if (lowered == 0 || raised == 0)
      tb_error("window_write", "W not written both ways while a window was open");
  endfunction

endclass

// -----------------------------------------------------------------------------
// Epochs and MODCOD banks: bank choice, NO_EPOCH and refused writes
// -----------------------------------------------------------------------------
class oc_demod_test_epochs extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[6]  = 0;
    env.plan.class_of[14] = 1;
    env.plan.span_slots   = 2;
    env.plan.modcods      = '{0, 1};
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 18.0);
    env.plan.esn0_db = '{18.0};
    superframes = 4;
  endfunction

  // Bank 1 holds the same modulations at other LLR shifts, so that every LLR
  // shows which bank served it.
  virtual task configure();
    env.set_modcods();
    env.write(RegBank1Mc, modcod_word(0, 10));
    env.write(RegBank1Mc + 4, modcod_word(1, 9));
    env.write(RegBank1Epoch, 32'h8000_0005);
  endtask

  virtual task body();
    int unsigned  numbers[$];
    oc_demod_list built[$];
    int unsigned  epochs[4] = '{0, 3, 5, 200};
    logic [1:0]   resp;
    bit           done;

    configure();
    env.build_superframes(first_sf, superframes, numbers, built);
    foreach (built[i]) begin
      int unsigned index;
      index           = built[i].sf - first_sf;
      built[i].epoch  = epochs[index];
      built[i].beats[0][31:24] = 8'(epochs[index]);
    end

    // Writes to both banks while traffic holds references to them
    done = 1'b0;
    fork
      begin
        while (!done) begin
          repeat (urand_range(5000, 20_000)) @(posedge env.sys.clk);
          if (!done) env.write_reg(chance(50) ? RegBank0Mc + 12'h3C : RegBank1Mc + 12'h3C,
                                   modcod_word(0, 12), resp);
        end
      end
    join_none
    env.run_built(numbers, built);
    done = 1'b1;
  endtask

endclass

// -----------------------------------------------------------------------------
// Superframe numbers across the 8-bit and 24-bit wraps
// -----------------------------------------------------------------------------
class oc_demod_test_sf_wrap extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[0]  = 0;
    env.plan.class_of[63] = 1;
    env.plan.span_slots   = 2;
    env.channel.set_level(0, 15.0);
    env.channel.set_level(63, 15.0);
    first_sf    = 24'hFFFFFE;
    superframes = 3;
  endfunction

  virtual function void check();
    expect_all(StatusOk);
  endfunction

endclass

// -----------------------------------------------------------------------------
// Random 8PSK and 16APSK loads
// -----------------------------------------------------------------------------
class oc_demod_test_psk8_random extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    int unsigned counts[6];
    counts = '{2, 2, 2, 0, 0, 0};
    env.plan.assign_classes(counts);
    env.plan.span_slots = 4;
    env.plan.fill       = 80;
    env.plan.esn0_db    = '{10.0, 13.0, 16.0, 20.0};
    env.plan.modcods    = '{1};
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 20.0);
    superframes = 2;
    burst_ready = 80;
  endfunction

endclass

class oc_demod_test_apsk16_random extends oc_demod_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    int unsigned counts[6];
    counts = '{2, 2, 2, 0, 0, 0};
    env.plan.assign_classes(counts);
    env.plan.span_slots = 4;
    env.plan.fill       = 80;
    env.plan.esn0_db    = '{13.0, 16.0, 20.0};
    env.plan.modcods    = '{2, 0, 1};
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 20.0);
    superframes = 2;
    burst_ready = 80;
  endfunction

endclass
