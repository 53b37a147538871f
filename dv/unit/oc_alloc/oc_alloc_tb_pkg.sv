// =============================================================================
// oc_alloc_tb_pkg.sv : demand tables, plan tables and pass model
// =============================================================================

package oc_alloc_tb_pkg;
  import oc_pkg::*;

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Demand profile
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned present_percent;
    int unsigned group_first;
    int unsigned group_last;
    int unsigned cra_zero_percent;
    int unsigned cra_min;
    int unsigned cra_max;
    int unsigned rbdc_percent;
    int unsigned rbdc_min;
    int unsigned rbdc_max;
    int unsigned vbdc_percent;
    int unsigned vbdc_min;
    int unsigned vbdc_max;
    int unsigned no_class_percent;
  } profile_t;

  localparam profile_t ProfileMixed = '{
      present_percent: 70,
      group_first: 0,
      group_last: NumGroups - 1,
      cra_zero_percent: 40,
      cra_min: 1,
      cra_max: 40,
      rbdc_percent: 50,
      rbdc_min: 1,
      rbdc_max: 255,
      vbdc_percent: 50,
      vbdc_min: 1,
      vbdc_max: 60000,
      no_class_percent: 3
  };

  localparam profile_t ProfilePasses = '{
      present_percent: 80,
      group_first: 0,
      group_last: 7,
      cra_zero_percent: 60,
      cra_min: 1,
      cra_max: 3,
      rbdc_percent: 50,
      rbdc_min: 1,
      rbdc_max: 6,
      vbdc_percent: 50,
      vbdc_min: 1,
      vbdc_max: 6000,
      no_class_percent: 3
  };

  localparam profile_t ProfileEmpty = '{
      present_percent: 0,
      group_first: 0,
      group_last: NumGroups - 1,
      cra_zero_percent: 50,
      cra_min: 1,
      cra_max: 8,
      rbdc_percent: 50,
      rbdc_min: 1,
      rbdc_max: 8,
      vbdc_percent: 50,
      vbdc_min: 1,
      vbdc_max: 8000,
      no_class_percent: 0
  };

  localparam profile_t ProfileLong = '{
      present_percent: 10,
      group_first: 0,
      group_last: NumGroups - 1,
      cra_zero_percent: 0,
      cra_min: 200,
      cra_max: 255,
      rbdc_percent: 0,
      rbdc_min: 1,
      rbdc_max: 1,
      vbdc_percent: 0,
      vbdc_min: 1,
      vbdc_max: 1,
      no_class_percent: 0
  };

  // ---------------------------------------------------------------------------
  // Demand table
  // ---------------------------------------------------------------------------
  // Stands in for the terminal store and MODCOD unit. Absent terminals carry
  // random fields on purpose, since the allocator must ignore them.
  class demand_table;
    int unsigned terminals;
    demand_t     records   [];

    function new(int unsigned terminals);
      this.terminals = terminals;
      records = new[terminals];
    endfunction

    function void fill(profile_t profile);
      for (int unsigned tid = 0; tid < terminals; tid++) begin
        demand_t record;
        record                           = '0;
        record.tid                       = tid_t'(tid);
        record.present                   = chance(profile.present_percent);
        record.group                     = group_t'(pick(profile.group_first, profile.group_last));
        record.pref_class                = class_t'(pick(0, NumClasses - 1));
        record.usable                    = class_mask_t'($urandom);
        record.usable[record.pref_class] = 1'b1;
        // A few terminals get no class at or above the preferred one
        if (chance(profile.no_class_percent)) begin
          for (int k = 0; k < NumClasses; k++) begin
            if (k >= int'(record.pref_class)) record.usable[k] = 1'b0;
          end
        end
        for (int k = 0; k < NumClasses; k++) begin
          record.modcod[k]  = modcod_t'($urandom);
          record.payload[k] = payload_t'($urandom);
        end
        if (!chance(profile.cra_zero_percent)) begin
          record.n_cra = burst_count_t'(pick(profile.cra_min, profile.cra_max));
        end
        if (chance(profile.rbdc_percent)) begin
          record.n_rbdc = burst_count_t'(pick(profile.rbdc_min, profile.rbdc_max));
        end
        if (chance(profile.vbdc_percent)) begin
          record.vbdc_bytes = vbdc_t'(pick(profile.vbdc_min, profile.vbdc_max));
        end
        records[tid] = record;
      end
    endfunction

    // Terminal with one usable class and fixed demand
    function void set(int unsigned tid, int unsigned group, int unsigned burst_class,
                      int unsigned cra, int unsigned rbdc, int unsigned vbdc);
      demand_t record;
      record                     = records[tid];
      record.present             = 1'b1;
      record.group               = group_t'(group);
      record.pref_class          = class_t'(burst_class);
      record.usable              = '0;
      record.usable[burst_class] = 1'b1;
      record.n_cra               = burst_count_t'(cra);
      record.n_rbdc              = burst_count_t'(rbdc);
      record.vbdc_bytes          = vbdc_t'(vbdc);
      records[tid]               = record;
    endfunction

    function void clear();
      for (int unsigned tid = 0; tid < terminals; tid++) begin
        records[tid].present = 1'b0;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Plan tables
  // ---------------------------------------------------------------------------
  class plan_tables;
    bit          [NumCarriers-1:0] enable;
    class_t                        carrier_class[NumCarriers];
    int unsigned                   weight       [  NumGroups];
    int unsigned                   guarantee    [  NumGroups];
    int unsigned                   cap          [  NumGroups];
    int unsigned                   payload      [ NumModcods];
    int unsigned                   fca_max;

    function new();
      clear();
    endfunction

    function void clear();
      enable  = '0;
      fca_max = 0;
      foreach (carrier_class[c]) carrier_class[c] = '0;
      foreach (weight[g]) begin
        weight[g]    = 0;
        guarantee[g] = 0;
        cap[g]       = 0;
      end
      foreach (payload[m]) payload[m] = 0;
    endfunction

    function int unsigned slots(int k);
      int unsigned count = 0;
      for (int c = 0; c < NumCarriers; c++) begin
        if (enable[c] && carrier_class[c] == class_t'(k)) count++;
      end
      return count * (NumUnits >> k);
    endfunction

    function int unsigned total_slots();
      int unsigned total = 0;
      for (int k = 0; k < NumClasses; k++) total += slots(k);
      return total;
    endfunction

    // Carriers of random classes until the capacity is reached
    function void random_carriers(int unsigned capacity);
      enable = '0;
      for (int c = 0; c < NumCarriers; c++) begin
        carrier_class[c] = class_t'(pick(0, NumClasses - 1));
        if (total_slots() + (NumUnits >> carrier_class[c]) <= capacity) enable[c] = 1'b1;
      end
    endfunction

    function void random_groups(int unsigned weight_max, int unsigned guarantee_max,
                                int unsigned cap_max);
      foreach (weight[g]) begin
        weight[g]    = chance(15) ? 0 : pick(1, weight_max);
        guarantee[g] = chance(20) ? 0 : pick(1, guarantee_max);
        cap[g]       = chance(10) ? pick(0, guarantee[g]) : pick(guarantee[g], cap_max);
      end
    endfunction

    function void random_payloads();
      foreach (payload[m]) payload[m] = pick(100, 1500);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Pass model
  // ---------------------------------------------------------------------------
  // Runs the passes of one plan one visit after another, from the pass rules
  // alone. Each burst request it expects goes to the placement responder,
  // which compares it with the unit's and hands back its answer. A class
  // with no free slot is blocked without a request, since its search could
  // not fit. The CRA pass may still search such a class, because the unit
  // learns that a class is full a cycle after the placement that fills it,
  // so that request is optional. The round-robin state changes only when a
  // plan completes.
  localparam int unsigned ModelLists = 3;
  localparam int unsigned ListRbdcIndex = 0;
  localparam int unsigned ListVbdcIndex = 1;
  localparam int unsigned ListAllIndex = 2;
  localparam int unsigned DeficitMax = 65535;

  typedef enum int {
    StageRbdcGuarantee,
    StageVbdcGuarantee,
    StageRbdcWeighted,
    StageVbdcWeighted,
    StageFca,
    NumStages
  } stage_e;

  class pass_model;
    int unsigned           terminals;
    demand_table           demand;
    plan_tables            tables;

    // Previous plan
    bit                    prev_valid;
    sf_t                   prev_target;
    bit                    prev_cra_only;
    bit                    prev_emitted;
    bit                    prev_edge_cra [];
    bit                    prev_edge_all [];
    int unsigned           prev_granted  [];

    // Round-robin state kept across plans
    int unsigned           pointer       [ModelLists] [NumGroups];
    int unsigned           start_group   [ModelLists];
    int unsigned           deficit       [ModelLists] [NumGroups];

    // This plan
    int unsigned           members       [ModelLists] [NumGroups] [$];
    int unsigned           position      [ModelLists] [NumGroups];
    int unsigned           successor     [ModelLists] [NumGroups];
    bit                    granted       [ModelLists] [NumGroups];
    int unsigned           work_start    [ModelLists];
    int unsigned           work_deficit  [ModelLists] [NumGroups];
    int unsigned           totals        [NumGroups ];
    int unsigned           free_slots    [NumClasses];
    int unsigned           fca_max;
    class_mask_t           blocked       [];
    bit                    row_valid     [];
    row_t                  row           [];
    bit                    seed          [];
    bit                    edge_cra      [];
    bit                    edge_all      [];
    int unsigned           rbdc_left     [];
    int unsigned           vbdc_left     [];
    int unsigned           vbdc_granted  [];
    int unsigned           fca_taken     [];

    // Observations of this plan
    int unsigned           unplaced      [4         ];
    int unsigned           requests;
    int unsigned           stage_visits  [NumStages ] [NumGroups];
    int unsigned           stage_requests[NumStages ];
    int unsigned           granted_bytes;
    stage_e                stage;
    bit                    in_passes;

    // Handshake with the responder
    mailbox #(burst_req_t) expected;
    bit                    optional      [$];
    mailbox #(burst_rsp_t) responses;
    bit                    cancelled;
    bit                    waiting;
    bit                    running;
    bit                    finished;

    function new(int unsigned terminals, demand_table demand, plan_tables tables);
      this.terminals = terminals;
      this.demand    = demand;
      this.tables    = tables;
      prev_edge_cra  = new[terminals];
      prev_edge_all  = new[terminals];
      prev_granted   = new[terminals];
      blocked        = new[terminals];
      row_valid      = new[terminals];
      row            = new[terminals];
      seed           = new[terminals];
      edge_cra       = new[terminals];
      edge_all       = new[terminals];
      rbdc_left      = new[terminals];
      vbdc_left      = new[terminals];
      vbdc_granted   = new[terminals];
      fca_taken      = new[terminals];
      reset();
    endfunction

    function void reset();
      prev_valid    = 0;
      prev_target   = '0;
      prev_cra_only = 0;
      prev_emitted  = 0;
      foreach (pointer[l, g]) begin
        pointer[l][g] = 0;
        deficit[l][g] = 0;
      end
      foreach (start_group[l]) start_group[l] = 0;
    endfunction

    // VBDC bytes the scan must settle for a terminal. Only a complete plan
    // that the plan writer emitted is settled.
    function int unsigned settle_bytes(int unsigned tid);
      return (prev_valid && !prev_cra_only && prev_emitted) ? prev_granted[tid] : 0;
    endfunction

    function bit is_member(int unsigned tid, int unsigned list);
      demand_t record = demand.records[tid];
      if (!record.present) return 0;
      if (list == ListRbdcIndex) return record.n_rbdc != '0;
      if (list == ListVbdcIndex) return record.vbdc_bytes != '0;
      return 1;
    endfunction

    function void begin_plan(sf_t target);
      bit follows = prev_valid && (target == prev_target + sf_t'(1));
      for (int unsigned tid = 0; tid < terminals; tid++) begin
        demand_t record = demand.records[tid];
        seed[tid]         = follows && (prev_cra_only ? prev_edge_cra[tid] : prev_edge_all[tid]);
        edge_cra[tid]     = 0;
        edge_all[tid]     = 0;
        blocked[tid]      = '0;
        row_valid[tid]    = 0;
        row[tid]          = '0;
        rbdc_left[tid]    = record.n_rbdc;
        vbdc_left[tid]    = record.vbdc_bytes;
        vbdc_granted[tid] = 0;
        fca_taken[tid]    = 0;
      end
      for (int l = 0; l < ModelLists; l++) begin
        work_start[l] = start_group[l];
        for (int g = 0; g < NumGroups; g++) begin
          members[l][g].delete();
          granted[l][g]      = 0;
          successor[l][g]    = 0;
          work_deficit[l][g] = deficit[l][g];
        end
      end
      for (int unsigned tid = 0; tid < terminals; tid++) begin
        for (int l = 0; l < ModelLists; l++) begin
          if (is_member(tid, l)) members[l][demand.records[tid].group].push_back(tid);
        end
      end
      // Cursor on the first member at or after the pointer, else the first
      for (int l = 0; l < ModelLists; l++) begin
        for (int g = 0; g < NumGroups; g++) begin
          position[l][g] = 0;
          for (int index = 0; index < members[l][g].size(); index++) begin
            if (members[l][g][index] >= pointer[l][g]) begin
              position[l][g] = index;
              break;
            end
          end
        end
      end
      foreach (totals[g]) totals[g] = 0;
      for (int k = 0; k < NumClasses; k++) free_slots[k] = tables.slots(k);
      fca_max = tables.fca_max;
      foreach (unplaced[c]) unplaced[c] = 0;
      foreach (stage_visits[s, g]) stage_visits[s][g] = 0;
      foreach (stage_requests[s]) stage_requests[s] = 0;
      requests      = 0;
      granted_bytes = 0;
      in_passes     = 0;
      expected      = new();
      optional.delete();
      responses     = new();
      cancelled     = 0;
      waiting       = 0;
      running       = 0;
      finished      = 0;
    endfunction

    function void end_plan(sf_t target, bit cra_only);
      prev_valid    = 1;
      prev_target   = target;
      prev_cra_only = cra_only;
      for (int unsigned tid = 0; tid < terminals; tid++) begin
        prev_edge_cra[tid] = edge_cra[tid];
        prev_edge_all[tid] = edge_all[tid];
        prev_granted[tid]  = vbdc_granted[tid];
      end
      if (!cra_only) begin
        for (int l = 0; l < ModelLists; l++) begin
          start_group[l] = work_start[l];
          for (int g = 0; g < NumGroups; g++) begin
            deficit[l][g] = work_deficit[l][g];
            if (granted[l][g]) pointer[l][g] = successor[l][g];
          end
        end
      end
    endfunction

    // The unit has finished the plan, so a request still expected is never
    // taken. The model unwinds without changing what it kept.
    function void cancel();
      burst_rsp_t none = '0;
      cancelled = 1;
      if (waiting) void'(responses.try_put(none));
    endfunction

    // -------------------------------------------------------------------------
    // Bursts
    // -------------------------------------------------------------------------
    function class_mask_t candidates(int unsigned tid);
      demand_t     record = demand.records[tid];
      class_mask_t mask = record.usable & ~blocked[tid];
      for (int k = 0; k < NumClasses; k++) begin
        if (k < int'(record.pref_class)) mask[k] = 1'b0;
      end
      return mask;
    endfunction

    // Expected requests that the unit must still make
    function int unsigned required_left();
      int unsigned count = 0;
      foreach (optional[index]) begin
        if (!optional[index]) count++;
      end
      return count;
    endfunction

    // A full class misses whether it is searched or skipped
    function void skip_full(int unsigned tid, int k, int unsigned target);
      void'(expected.try_put(request(tid, k, CatCra, target)));
      optional.push_back(1'b1);
      blocked[tid][k] = 1'b1;
    endfunction

    function bit all_full();
      foreach (free_slots[k]) begin
        if (free_slots[k] != 0) return 0;
      end
      return 1;
    endfunction

    function burst_req_t request(int unsigned tid, int k, category_e category, int unsigned target);
      burst_req_t  req;
      int unsigned bytes;
      req             = '0;
      req.tid         = tid_t'(tid);
      req.row         = row_valid[tid] ? row[tid] : '0;
      req.row_new     = !row_valid[tid];
      req.seed_unit0  = !row_valid[tid] && seed[tid];
      req.burst_class = class_t'(k);
      req.modcod      = demand.records[tid].modcod[k];
      req.category    = category;
      req.target      = unit_t'(target);
      if (category == CatVbdc) begin
        bytes          = tables.payload[req.modcod];
        req.vbdc_bytes = payload_t'((vbdc_left[tid] < bytes) ? vbdc_left[tid] : bytes);
      end
      return req;
    endfunction

    task automatic try_class(int unsigned tid, int k, category_e category, int unsigned target,
                             output bit fit);
      burst_req_t req;
      burst_rsp_t rsp;
      fit = 0;
      if (cancelled) return;
      req = request(tid, k, category, target);
      expected.put(req);
      optional.push_back(1'b0);
      waiting = 1;
      responses.get(rsp);
      waiting = 0;
      if (cancelled) return;
      requests++;
      if (in_passes) stage_requests[stage]++;
      if (!rsp.fit) begin
        blocked[tid][k] = 1'b1;
        return;
      end
      fit = 1;
      if (!row_valid[tid]) begin
        row_valid[tid] = 1;
        row[tid]       = rsp.row;
      end
      if (rsp.covers_last) begin
        if (category == CatCra) edge_cra[tid] = 1;
        edge_all[tid] = 1;
      end
      totals[demand.records[tid].group]++;
      free_slots[k]--;
      case (category)
        CatRbdc: rbdc_left[tid]--;
        CatVbdc: begin
          vbdc_left[tid] -= req.vbdc_bytes;
          vbdc_granted[tid] += req.vbdc_bytes;
          granted_bytes += req.vbdc_bytes;
        end
        CatFca:  fca_taken[tid]++;
        default: ;
      endcase
    endtask

    // One burst outside the CRA pass. A full class cannot fit, so it is
    // blocked as a search there would block it.
    task automatic pass_burst(int unsigned tid, category_e category, output bit placed);
      bit fit;
      placed = 0;
      for (int k = 0; k < NumClasses; k++) begin
        if (cancelled) return;
        if (!candidates(tid) [k]) continue;
        if (free_slots[k] == 0) begin
          blocked[tid][k] = 1'b1;
          continue;
        end
        try_class(tid, k, category, 0, fit);
        if (fit) begin
          placed = 1;
          return;
        end
      end
      if (!cancelled) unplaced[category]++;
    endtask

    // -------------------------------------------------------------------------
    // CRA pass
    // -------------------------------------------------------------------------
    task automatic cra_pass();
      for (int unsigned tid = 0; tid < terminals; tid++) begin
        demand_t     record = demand.records[tid];
        int unsigned count = record.n_cra;
        if (!record.present || count == 0) continue;
        for (int unsigned burst = 0; burst < count; burst++) begin
          bit placed = 0;
          if (cancelled) return;
          if (candidates(tid) == '0) begin
            unplaced[CatCra] += count - burst;
            break;
          end
          for (int k = 0; k < NumClasses && !placed; k++) begin
            if (!candidates(tid) [k]) continue;
            if (free_slots[k] == 0) begin
              skip_full(tid, k, (burst * NumUnits) / count);
            end else begin
              try_class(tid, k, CatCra, (burst * NumUnits) / count, placed);
            end
          end
          if (cancelled) return;
          if (!placed) unplaced[CatCra]++;
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Visits
    // -------------------------------------------------------------------------
    function bit demand_met(int unsigned tid, int unsigned list);
      if (list == ListRbdcIndex) return rbdc_left[tid] == 0;
      if (list == ListVbdcIndex) return vbdc_left[tid] == 0;
      return fca_taken[tid] >= fca_max;
    endfunction

    task automatic visit(int unsigned list, int unsigned group, category_e category,
                         output bit placed, output bit unlinked);
      int unsigned tid;
      tid      = members[list][group][position[list][group]];
      placed   = 0;
      unlinked = 1;
      stage_visits[stage][group]++;
      if (!demand_met(tid, list) && candidates(tid) != '0) begin
        pass_burst(tid, category, placed);
        if (cancelled) return;
        if (placed) unlinked = demand_met(tid, list);
      end
      // A list that empties clears the deficit of its weighted pass, in the
      // guarantee pass as well
      if (unlinked) begin
        members[list][group].delete(position[list][group]);
        if (members[list][group].size() == 0) work_deficit[list][group] = 0;
        if (position[list][group] >= members[list][group].size()) position[list][group] = 0;
      end else begin
        position[list][group] = (position[list][group] + 1) % members[list][group].size();
      end
      if (placed) begin
        granted[list][group] = 1;
        successor[list][group] = (members[list][group].size() != 0)
            ? members[list][group][position[list][group]] : tid;
      end
    endtask

    task automatic guarantee_pass(int unsigned list, category_e category);
      for (int g = 0; g < NumGroups; g++) begin
        int unsigned limit = (tables.guarantee[g] < tables.cap[g]) ? tables.guarantee[g]
            : tables.cap[g];
        while (!cancelled && members[list][g].size() != 0 && totals[g] < limit) begin
          bit placed;
          bit unlinked;
          visit(list, g, category, placed, unlinked);
        end
      end
    endtask

    function bit servable(int unsigned list, int unsigned g);
      return tables.weight[g] != 0 && members[list][g].size() != 0 && totals[g] < tables.cap[g];
    endfunction

    // Rounds start at the pass's start group. The pass ends at a full round
    // with no group to serve or no progress, or when every class is full.
    task automatic weighted_pass(int unsigned list, category_e category);
      int last = -1;
      forever begin
        bit any = 0;
        bit progress = 0;
        for (int step = 0; step < NumGroups; step++) begin
          int unsigned g = (work_start[list] + step) % NumGroups;
          if (cancelled || all_full()) begin
            any = 0;
            break;
          end
          if (!servable(list, g)) continue;
          any = 1;
          work_deficit[list][g] += tables.weight[g];
          if (work_deficit[list][g] > DeficitMax) work_deficit[list][g] = DeficitMax;
          while (!cancelled && work_deficit[list][g] >= 1 && members[list][g].size() != 0
                 && totals[g] < tables.cap[g] && !all_full()) begin
            bit placed;
            bit unlinked;
            visit(list, g, category, placed, unlinked);
            if (cancelled) return;
            progress |= placed || unlinked;
            if (placed && members[list][g].size() != 0) work_deficit[list][g]--;
          end
          last = g;
        end
        if (!any || !progress) break;
      end
      if (last >= 0) work_start[list] = (last + 1) % NumGroups;
    endtask

    // -------------------------------------------------------------------------
    // Plan
    // -------------------------------------------------------------------------
    task automatic run();
      running = 1;
      cra_pass();
      in_passes = 1;
      stage = StageRbdcGuarantee;
      guarantee_pass(ListRbdcIndex, CatRbdc);
      stage = StageVbdcGuarantee;
      guarantee_pass(ListVbdcIndex, CatVbdc);
      stage = StageRbdcWeighted;
      weighted_pass(ListRbdcIndex, CatRbdc);
      stage = StageVbdcWeighted;
      weighted_pass(ListVbdcIndex, CatVbdc);
      stage = StageFca;
      weighted_pass(ListAllIndex, CatFca);
      if (!cancelled) finished = 1;
      running = 0;
    endtask
  endclass

endpackage
