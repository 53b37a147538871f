// =============================================================================
// oc_demod_tests_coverage.svh : list counts, last slots and full rings
// =============================================================================

// -----------------------------------------------------------------------------
// Record counts against TLAST, and a record in the last slot
// -----------------------------------------------------------------------------
// Carrier 20's header counts two records and carries TLAST, and carrier 21's
// header counts none but two records follow it. Each list counts once in
// LIST_ERRORS, keeps its header and has no burst. The lists after them are
// taken as usual. Carrier 50 (class 5) has records in its first and last
// slots, so that the table write of the last record ends its list.
class oc_demod_test_list_counts extends oc_demod_directed_test;

  function new(oc_demod_env env);
    super.new(env);
  endfunction

  virtual function void set_defaults();
    env.plan.class_of[20] = 0;
    env.plan.class_of[21] = 0;
    env.plan.class_of[22] = 0;
    env.plan.class_of[50] = 5;
    env.plan.esn0_db      = '{15.0};
    for (int c = 0; c < Carriers; c++) env.channel.set_level(c, 15.0);
  endfunction

  // List with a burst drawn for each start
  function oc_demod_list make(int unsigned carrier, int unsigned sf, int unsigned starts[$],
                              int unsigned records, bit draw);
    oc_demod_list list;
    list          = new();
    list.carrier  = carrier;
    list.sf       = sf & 24'hFFFFFF;
    list.epoch    = env.plan.epoch;
    list.class_id = env.plan.class_of[carrier];
    list.beats.push_back(oc_demod_list::header(list.sf, list.epoch, list.class_id, records));
    foreach (starts[i]) begin
      oc_demod_burst_truth burst;
      list.beats.push_back(oc_demod_list::record(200 + 10 * carrier + i, starts[i], 0));
      if (!draw) continue;
      burst = env.channel.draw_burst(carrier, list.sf, starts[i] >> list.class_id,
                                     list.class_id, env.plan.window, 15.0);
      burst.tid = 200 + 10 * carrier + i;
      env.channel.add_burst(burst);
    end
    return list;
  endfunction

  virtual task body();
    logic [31:0] data;
    int unsigned none[$];
    int unsigned sf;

    configure();
    sf = first_sf;
    env.samples.current_sf = sf;
    env.lists.add(make(20, sf, none, 2, 1'b0));
    env.lists.add(make(21, sf, '{0, 1}, 0, 1'b0));
    env.lists.add(make(22, sf, '{0}, 1, 1'b1));
    env.lists.add(make(50, sf, '{0, 288}, 2, 1'b1));
    while (env.lists.busy() && env.sys.rst_n) @(posedge env.sys.clk);

    // One beat of the carrier in six cycles, below the pipeline's rate, and
    // a carrier without list for the other beats
    send_shared(22, 40, sf, 0, 1023, 1, 2);
    send_shared(50, 41, sf, 0, 1023, 1, 2);
    send_shared(50, 42, sf, 9 * 1024, 10 * 1024 - 1, 1, 2);
    env.drain();

    env.read_counter(CountListErrors, data);
    if (data != 2) tb_error("list_counts", $sformatf("LIST_ERRORS %0d, want 2", data));
    env.read_counter(CountLists, data);
    if (data != 4) tb_error("list_counts", $sformatf("LISTS %0d, want 4", data));
  endtask

  virtual function void check();
    oc_demod_outcome_t outcome;
    expect_only('{StatusOk});
    if (env.measure.groups != 3)
      tb_error("list_counts", $sformatf("%0d burst groups, want 3", env.measure.groups));
    if (!env.measure.find_outcome(50, first_sf, 288, outcome))
      tb_error("list_counts", "no group for the last slot of carrier 50");
  endfunction

endclass
