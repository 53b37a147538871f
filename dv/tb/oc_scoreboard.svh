// =============================================================================
// oc_scoreboard.svh : plan and list checks against the model
// =============================================================================

class oc_scoreboard;

  oc_plan_txn                    expected                    [sf_t];
  oc_plan_txn                    emitted                     [sf_t];
  oc_list_txn                    lists                       [   $];
  oc_plan_txn                    list_plan                   [sf_t];
  int unsigned                   list_index                  [sf_t];

  oc_plan_txn                    last_emitted;
  oc_ref_model                   model;

  // Every plan emitted since the last flush, by sf and in order
  oc_plan_txn                    emitted_log                 [sf_t];
  sf_t                           emitted_order               [   $];
  sf_t                           predicted_order             [   $];
  epoch_t                        emitted_epoch               [sf_t];
  logic        [NumCarriers-1:0] epoch_enabled[int unsigned];

  int unsigned                   plans_matched;
  int unsigned                   plans_failed;
  int unsigned                   lists_matched;
  int unsigned                   records_matched;
  int unsigned                   cross_plan_checks;
  int unsigned                   max_report                          = 8;

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  function void add_expected(oc_plan_txn plan);
    if (expected.exists(plan.sf))
      tb_error("scoreboard", $sformatf("sf %06h predicted twice", plan.sf));
    tb_note(1, "model", $sformatf("predicted %s", plan.header_string()));
    predicted_order.push_back(plan.sf);
    if (plan.enabled != 0) begin
      list_plan[plan.sf]  = plan;
      list_index[plan.sf] = 0;
    end
    if (emitted.exists(plan.sf)) begin
      compare_plan(plan, emitted[plan.sf]);
      emitted.delete(plan.sf);
    end else begin
      expected[plan.sf] = plan;
    end
    match_lists();
  endfunction

  function void add_plan(oc_plan_txn plan);
    tb_note(1, "plan", $sformatf(
            "emitted %s in cycles %0d..%0d", plan.header_string(), plan.first_cycle, plan.last_cycle
            ));
    check_invariants(plan);
    emitted_epoch[plan.sf] = plan.epoch;
    emitted_log[plan.sf]   = plan;
    emitted_order.push_back(plan.sf);
    if (expected.exists(plan.sf)) begin
      compare_plan(expected[plan.sf], plan);
      expected.delete(plan.sf);
    end else begin
      emitted[plan.sf] = plan;
    end
  endfunction

  function void add_list(oc_list_txn list);
    lists.push_back(list);
    match_lists();
  endfunction

  function void flush();
    expected.delete();
    emitted.delete();
    lists.delete();
    list_plan.delete();
    list_index.delete();
    epoch_enabled.delete();
    emitted_epoch.delete();
    emitted_log.delete();
    emitted_order.delete();
    predicted_order.delete();
    last_emitted = null;
  endfunction

  // A realignment that moves time back plans earlier superframes again
  function void restart_order();
    last_emitted = null;
  endfunction

  // The model predicted this plan, but the block must drop it at emission
  function void expect_dropped(sf_t sf);
    int              position[$];
    longint unsigned bytes = 0;
    if (!expected.exists(sf)) begin
      tb_error("scoreboard", $sformatf("sf %06h to be dropped was emitted or never predicted", sf));
      return;
    end
    foreach (expected[sf].entries[i]) bytes += expected[sf].entries[i].vbdc_bytes;
    if (model != null) model.passes.plan_dropped(expected[sf]);
    expected.delete(sf);
    list_plan.delete(sf);
    list_index.delete(sf);
    position = predicted_order.find_last_index(item) with (item == sf);
    if (position.size() != 0) predicted_order.delete(position[0]);
    tb_note(1, "scoreboard", $sformatf(
            "sf %06h expected to be dropped with %0d VBDC bytes", sf, bytes));
  endfunction

  // ---------------------------------------------------------------------------
  // Plan against model
  // ---------------------------------------------------------------------------
  function void compare_plan(oc_plan_txn want, oc_plan_txn got);
    int unsigned faults = 0;
    int unsigned count;
    bit          described = 1'b0;

    if (want.epoch != got.epoch || want.cra_only != got.cra_only ||
        want.records != got.records || want.enabled != got.enabled) begin
      tb_error("scoreboard", $sformatf(
               "header mismatch\n  want %s\n  got  %s", want.header_string(), got.header_string()));
      faults++;
    end

    count = (want.entries.size() > got.entries.size()) ? want.entries.size() : got.entries.size();
    for (int unsigned i = 0; i < count; i++) begin
      string want_text = (i < want.entries.size()) ? entry_string(want.entries[i]) : "none";
      string got_text = (i < got.entries.size()) ? entry_string(got.entries[i]) : "none";
      if (i >= want.entries.size() || i >= got.entries.size() ||
          want.entries[i] != got.entries[i]) begin
        if (faults < max_report)
          tb_error("scoreboard", $sformatf(
                   "sf %06h record %0d\n  want %s\n  got  %s", want.sf, i, want_text, got_text));
        if (!described && model != null && i < want.entries.size() && i < got.entries.size()) begin
          described = 1'b1;
          tb_note(0, "model", model.describe(want.entries[i].tid));
          tb_note(0, "model", model.describe(got.entries[i].tid));
          tb_note(0, "model", model.describe_tables());
        end
        faults++;
      end
    end

    if (faults != 0 && tb_verbosity >= 1) begin
      foreach (want.entries[i]) $display("want %0d %s", i, entry_string(want.entries[i]));
      foreach (got.entries[i]) $display("got %0d %s", i, entry_string(got.entries[i]));
    end
    if (faults == 0) begin
      plans_matched++;
      records_matched += got.records;
    end else begin
      plans_failed++;
      tb_note(0, "scoreboard", $sformatf("sf %06h: %0d differences", want.sf, faults));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Lists against the predicted plan
  // ---------------------------------------------------------------------------
  function void match_lists();
    while (lists.size() > 0) begin
      oc_list_txn list = lists[0];
      oc_plan_txn plan;
      int unsigned carrier;
      int unsigned index;
      list_entry_t want[$];

      if (!list_plan.exists(list.sf)) break;
      void'(lists.pop_front());
      plan = list_plan[list.sf];

      // Next enabled carrier of the plan
      index = list_index[list.sf];
      carrier = 0;
      begin
        int unsigned seen = 0;
        for (int unsigned c = 0; c < NumCarriers; c++) begin
          if (plan.enabled[c]) begin
            if (seen == index) begin
              carrier = c;
              break;
            end
            seen++;
          end
        end
      end
      list_index[list.sf] = index + 1;
      if (list_index[list.sf] == $countones(plan.enabled)) begin
        list_plan.delete(list.sf);
        list_index.delete(list.sf);
      end

      foreach (plan.entries[i]) begin
        if (plan.entries[i].carrier == carrier) begin
          list_entry_t item;
          item.tid      = plan.entries[i].tid;
          item.start    = plan.entries[i].start;
          item.modcod   = plan.entries[i].modcod;
          item.category = plan.entries[i].category;
          want.push_back(item);
        end
      end

      if (list.carrier != carrier || list.epoch != plan.epoch ||
          list.carrier_class != plan.carrier_class[carrier] || list.records != want.size()) begin
        tb_error("scoreboard", $sformatf(
                 "list header\n  want sf %06h epoch %0d carrier %0d class %0d records %0d\n  got  %s",
                 plan.sf,
                 plan.epoch,
                 carrier,
                 plan.carrier_class[carrier],
                 want.size(),
                 list.header_string()
                 ));
        continue;
      end
      begin
        bit same = (list.entries.size() == want.size());
        foreach (want[i]) if (same && list.entries[i] != want[i]) same = 1'b0;
        if (!same) begin
          tb_error("scoreboard", $sformatf(
                   "list records of %s differ from the plan", list.header_string()));
          foreach (want[i]) begin
            if (i < list.entries.size() && list.entries[i] != want[i]) begin
              tb_note(0, "scoreboard", $sformatf(
                      "  %0d: want tid %0d s%0d m%0d, got tid %0d s%0d m%0d",
                      i,
                      want[i].tid,
                      want[i].start,
                      want[i].modcod,
                      list.entries[i].tid,
                      list.entries[i].start,
                      list.entries[i].modcod
                      ));
              break;
            end
          end
        end else begin
          lists_matched++;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Invariants, independent of the model
  // ---------------------------------------------------------------------------
  function void check_invariants(oc_plan_txn plan);
    bit          [NumUnits-1:0] used             [int unsigned];
    int unsigned                guard_faults = 0;

    // Order and epoch across plans
    if (last_emitted != null) begin
      epoch_t step = plan.epoch - last_emitted.epoch;
      if (!sf_after_or_at(plan.sf, last_emitted.sf + 1))
        tb_error("invariant", $sformatf(
                 "plan sf %06h emitted after sf %06h", plan.sf, last_emitted.sf));
      if (step[EpochW-1])
        tb_error("invariant", $sformatf(
                 "epoch went back from %0d to %0d", last_emitted.epoch, plan.epoch));
    end
    if (epoch_enabled.exists(plan.epoch) && epoch_enabled[plan.epoch] != plan.enabled)
      tb_error("invariant", $sformatf(
               "sf %06h epoch %0d: carriers %016h, earlier %016h",
               plan.sf,
               plan.epoch,
               plan.enabled,
               epoch_enabled[plan.epoch]
               ));
    epoch_enabled[plan.epoch] = plan.enabled;
    if (plan.records > NumSlots)
      tb_error("invariant", $sformatf("sf %06h holds %0d records", plan.sf, plan.records));

    foreach (plan.entries[i]) begin
      entry_t      entry = plan.entries[i];
      int unsigned span = 1 << entry.burst_class;
      int          low = int'(entry.start) - 1;
      int unsigned high = entry.start + span;

      // Carrier, grid and slot order
      if (!plan.enabled[entry.carrier])
        tb_error("invariant", $sformatf(
                 "sf %06h: burst on disabled carrier: %s", plan.sf, entry_string(entry)));
      if (entry.burst_class > 5 || entry.start % span != 0 || entry.start + span > NumUnits)
        tb_error("invariant", $sformatf(
                 "sf %06h: burst off its class grid: %s", plan.sf, entry_string(entry)));
      if (entry.category != CatVbdc && entry.vbdc_bytes != 0)
        tb_error("invariant", $sformatf(
                 "sf %06h: VBDC bytes on another category: %s", plan.sf, entry_string(entry)));
      if (i > 0) begin
        entry_t prior = plan.entries[i-1];
        if (prior.carrier > entry.carrier ||
            (prior.carrier == entry.carrier && prior.start >= entry.start))
          tb_error("invariant", $sformatf(
                   "sf %06h: records %0d and %0d out of slot order", plan.sf, i - 1, i));
        else if (prior.carrier == entry.carrier &&
                 (prior.burst_class != entry.burst_class ||
                  prior.start + (1 << prior.burst_class) > entry.start))
          tb_error("invariant", $sformatf(
                   "sf %06h: carrier %0d slot shared or mixed classes", plan.sf, entry.carrier));
      end

      // Guard around each burst of a terminal
      if (!used.exists(entry.tid)) used[entry.tid] = '0;
      for (int u = low; u <= int'(high); u++) begin
        if (u >= 0 && u < NumUnits && used[entry.tid][u]) begin
          if (guard_faults < max_report)
            tb_error("invariant", $sformatf(
                     "sf %06h: tid %0d within its guard at unit %0d: %s",
                     plan.sf,
                     entry.tid,
                     u,
                     entry_string(
                         entry
                     )
                     ));
          guard_faults++;
          break;
        end
      end
      for (int unsigned u = entry.start; u < high && u < NumUnits; u++) used[entry.tid][u] = 1'b1;
    end

    // Guard across the superframe boundary
    if (last_emitted != null && last_emitted.sf + 1'b1 == plan.sf) begin
      bit covers_last[int unsigned];
      foreach (last_emitted.entries[i])
      if (last_emitted.entries[i].start + (1 << last_emitted.entries[i].burst_class) == NumUnits)
        covers_last[last_emitted.entries[i].tid] = 1'b1;
      foreach (plan.entries[i]) begin
        if (plan.entries[i].start == 0 && covers_last.exists(plan.entries[i].tid))
          tb_error("invariant", $sformatf(
                   "sf %06h: tid %0d at unit 0 after unit 319 of sf %06h",
                   plan.sf,
                   plan.entries[i].tid,
                   last_emitted.sf
                   ));
      end
      cross_plan_checks += covers_last.num();
    end
    last_emitted = plan;
  endfunction

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  function void final_check(int unsigned allowed_missing);
    int unsigned missing = 0;
    foreach (expected[sf]) begin
      missing++;
      if (missing > allowed_missing)
        tb_error("scoreboard", $sformatf("sf %06h predicted but not emitted", sf));
    end
    foreach (emitted[sf])
    tb_error("scoreboard", $sformatf("sf %06h emitted but never predicted", sf));
    foreach (list_plan[sf])
    if (!expected.exists(sf))
      tb_error(
          "scoreboard", $sformatf(
          "sf %06h: %0d of %0d lists seen", sf, list_index[sf], $countones(list_plan[sf].enabled)));
    foreach (lists[i])
    tb_error("scoreboard", $sformatf("list without a plan: %s", lists[i].header_string()));
  endfunction

endclass
