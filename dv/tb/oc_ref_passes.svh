// =============================================================================
// oc_ref_passes.svh : RBDC, VBDC and FCA passes of the model
// =============================================================================

typedef class oc_ref_model;

typedef enum int unsigned {
  ListRbdc = 0,
  ListVbdc = 1,
  ListAll  = 2
} ref_list_e;

localparam int unsigned NumLists = 3;

// -----------------------------------------------------------------------------
// Figures of one predicted plan
// -----------------------------------------------------------------------------
class oc_ref_plan_stats;
  sf_t             sf;
  bit              cra_only;
  int unsigned     slots;
  int unsigned     records;
  int unsigned     group_of      [];

  // Per group: min(guarantee, cap), weight, bursts asked and bursts placed
  int unsigned     limit         [NumGroups];
  int unsigned     weight        [NumGroups];
  int unsigned     demand        [NumGroups];
  int unsigned     total         [NumGroups];

  // Bursts asked over all groups, CRA, RBDC and VBDC
  longint unsigned demand_bursts;
endclass

// -----------------------------------------------------------------------------
// Passes after CRA, with the state they keep across plans
// -----------------------------------------------------------------------------
class oc_ref_passes;

  oc_ref_model      model;

  // Kept across plans; an aborted plan leaves them as they were
  int unsigned      pointer          [          NumLists] [NumGroups];
  int unsigned      start_group      [          NumLists];
  longint unsigned  deficit          [          NumLists] [NumGroups];

  // VBDC bytes of the last computed plan. The next scan settles them only
  // when the plan writer emitted that plan, so they wait for its decision.
  int unsigned      settle           [                ];
  longint unsigned  settle_shortfall;
  bit               awaiting;
  sf_t              awaiting_sf;

  // Lists of the plan, by list * NumGroups + group
  int unsigned      members          [NumLists*NumGroups] [        $];
  int unsigned      cursor           [NumLists*NumGroups];
  bit               granted          [NumLists*NumGroups];
  int unsigned      granted_next     [NumLists*NumGroups];

  int unsigned      total            [         NumGroups];
  int unsigned      rbdc_left        [                ];
  int unsigned      vbdc_left        [                ];
  int unsigned      fca_taken        [                ];
  int unsigned      vbdc_granted     [                ];
  int unsigned      free_slots;

  oc_ref_plan_stats stats            [              sf_t];
  oc_ref_plan_stats last_stats;

  function new(oc_ref_model model);
    this.model   = model;
    settle       = new[model.terminals];
    rbdc_left    = new[model.terminals];
    vbdc_left    = new[model.terminals];
    fca_taken    = new[model.terminals];
    vbdc_granted = new[model.terminals];
    reset();
  endfunction

  function void reset();
    foreach (pointer[l, g]) begin
      pointer[l][g] = 0;
      deficit[l][g] = 0;
    end
    foreach (start_group[l]) start_group[l] = 0;
    foreach (settle[t]) settle[t] = 0;
    settle_shortfall = 0;
    awaiting         = 1'b0;
    stats.delete();
    last_stats = null;
  endfunction

  // ---------------------------------------------------------------------------
  // Scan: grants of the last complete and emitted plan leave the backlog
  // ---------------------------------------------------------------------------
  function void settle_terminal(int unsigned tid, oc_ref_terminal t);
    if (t.backlog >= settle[tid]) begin
      t.backlog -= settle[tid];
    end else begin
      settle_shortfall += settle[tid] - t.backlog;
      t.backlog = 0;
    end
    settle[tid] = 0;
  endfunction

  // Backlog as it stands once the pending grants are settled
  function longint unsigned backlog_total();
    longint unsigned sum = 0;
    foreach (model.term[t])
    if (model.term[t].backlog > settle[t]) sum += model.term[t].backlog - settle[t];
    return sum;
  endfunction

  // Pending grants that the next scan will find too little backlog for
  function longint unsigned pending_shortfall();
    longint unsigned sum = 0;
    foreach (model.term[t])
    if (settle[t] > model.term[t].backlog) sum += settle[t] - model.term[t].backlog;
    return sum;
  endfunction

  // ---------------------------------------------------------------------------
  // Plan
  // ---------------------------------------------------------------------------
  function void run(sf_t target, bit aborted);
    oc_ref_plan_stats plan_stats = new();
    longint unsigned  bytes = 0;

    begin_plan();
    record_demand(plan_stats);
    if (!aborted) begin
      guarantee_pass(ListRbdc);
      guarantee_pass(ListVbdc);
      weighted_pass(ListRbdc);
      weighted_pass(ListVbdc);
      weighted_pass(ListAll);
      foreach (granted[i]) if (granted[i]) pointer[i/NumGroups][i%NumGroups] = granted_next[i];
    end

    foreach (settle[tid]) begin
      settle[tid] = aborted ? 0 : vbdc_granted[tid];
      bytes += settle[tid];
    end
    model.counter[CntVbdcGranted] += bytes;
    awaiting    = 1'b1;
    awaiting_sf = target;

    plan_stats.sf       = target;
    plan_stats.cra_only = aborted;
    plan_stats.slots    = model.active.slots();
    plan_stats.records  = plan_stats.slots - free_slots;
    plan_stats.total    = total;
    stats[target]       = plan_stats;
    last_stats          = plan_stats;
  endfunction

  // ---------------------------------------------------------------------------
  // Emission decision of the last computed plan
  // ---------------------------------------------------------------------------
  function bit decided(sf_t sf, string what);
    if (awaiting && awaiting_sf == sf) return 1'b1;
    tb_error("model", $sformatf(
             "sf %06h %s, but the plan awaiting emission is %s",
             sf,
             what,
             awaiting ? $sformatf("sf %06h", awaiting_sf) : "none"
             ));
    return 1'b0;
  endfunction

  function void plan_emitted(sf_t sf);
    if (decided(sf, "emitted")) awaiting = 1'b0;
  endfunction

  // A dropped plan moves its bytes from VBDC_GRANTED to VBDC_DROPPED. They
  // stay in the backlog, since no scan settles them, and later plans grant
  // them again.
  function void plan_dropped(oc_plan_txn plan);
    longint unsigned bytes = 0;
    if (decided(plan.sf, "dropped")) begin
      foreach (settle[tid]) settle[tid] = 0;
      awaiting = 1'b0;
    end
    foreach (plan.entries[i]) bytes += plan.entries[i].vbdc_bytes;
    model.counter[CntVbdcGranted] -= bytes;
    model.counter[CntVbdcDropped] += bytes;
    model.counter[CntPlansDropped]++;
  endfunction

  // Lists in ascending tid order, cursors from the pointers, CRA totals
  function void begin_plan();
    foreach (members[i]) begin
      members[i].delete();
      granted[i] = 1'b0;
    end
    foreach (total[g]) total[g] = 0;

    for (int unsigned tid = 0; tid < model.terminals; tid++) begin
      oc_ref_demand d = model.demand[tid];
      rbdc_left[tid]    = d.n_rbdc;
      vbdc_left[tid]    = d.vbdc_bytes;
      fca_taken[tid]    = 0;
      vbdc_granted[tid] = 0;
      if (!d.present) continue;
      if (d.n_rbdc > 0) members[ListRbdc*NumGroups+d.group].push_back(tid);
      if (d.vbdc_bytes > 0) members[ListVbdc*NumGroups+d.group].push_back(tid);
      members[ListAll*NumGroups+d.group].push_back(tid);
    end

    foreach (members[i]) begin
      cursor[i] = 0;
      for (int unsigned j = 0; j < members[i].size(); j++) begin
        if (members[i][j] >= pointer[i/NumGroups][i%NumGroups]) begin
          cursor[i] = j;
          break;
        end
      end
    end

    free_slots = model.active.slots();
    foreach (model.placer.slot_used[s]) begin
      if (model.placer.slot_used[s]) begin
        total[model.demand[model.placer.slot_entry[s].tid].group]++;
        free_slots--;
      end
    end
  endfunction

  function void record_demand(oc_ref_plan_stats plan_stats);
    plan_stats.group_of = new[model.terminals];
    foreach (plan_stats.demand[g]) begin
      int unsigned guarantee = model.active.group_guarantee[g];
      int unsigned cap = model.active.group_cap[g];
      plan_stats.limit[g]  = (guarantee < cap) ? guarantee : cap;
      plan_stats.weight[g] = model.active.group_weight[g];
      plan_stats.demand[g] = 0;
    end
    for (int unsigned tid = 0; tid < model.terminals; tid++) begin
      oc_ref_demand d = model.demand[tid];
      int unsigned  asked;
      plan_stats.group_of[tid] = d.group;
      if (!d.present || d.usable == '0) continue;
      asked = d.n_cra + d.n_rbdc + ceil_div(d.vbdc_bytes, d.payload[d.pref_class]);
      plan_stats.demand[d.group] += asked;
      plan_stats.demand_bursts += asked;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Guarantee pass: groups in turn up to min(guarantee, cap)
  // ---------------------------------------------------------------------------
  function void guarantee_pass(ref_list_e kind);
    for (int unsigned g = 0; g < NumGroups; g++) begin
      int unsigned guarantee = model.active.group_guarantee[g];
      int unsigned cap = model.active.group_cap[g];
      int unsigned limit = (guarantee < cap) ? guarantee : cap;
      while (total[g] < limit && members[kind*NumGroups+g].size() > 0) begin
        bit unlinked;
        void'(visit(kind, g, 1'b0, unlinked));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Weighted pass: deficit rounds from the persistent start group
  // ---------------------------------------------------------------------------
  function bit can_serve(ref_list_e kind, int unsigned g);
    return model.active.group_weight[g] > 0 && members[kind*NumGroups+g].size() > 0 &&
        total[g] < model.active.group_cap[g];
  endfunction

  function void weighted_pass(ref_list_e kind);
    int last_group = -1;
    bit progress = 1'b1;
    bit full = 1'b0;

    while (progress && !full) begin
      progress = 1'b0;
      for (int unsigned i = 0; i < NumGroups && !full; i++) begin
        int unsigned g = (start_group[kind] + i) % NumGroups;
        if (free_slots == 0) begin
          full = 1'b1;
          break;
        end
        if (!can_serve(kind, g)) continue;
        deficit[kind][g] += model.active.group_weight[g];
        while (deficit[kind][g] >= 1 && can_serve(
            kind, g
        ) && free_slots > 0) begin
          bit unlinked;
          bit placed = visit(kind, g, 1'b1, unlinked);
          last_group = g;
          if (placed || unlinked) progress = 1'b1;
        end
      end
    end
    if (last_group >= 0) start_group[kind] = (last_group + 1) % NumGroups;
  endfunction

  // ---------------------------------------------------------------------------
  // One visit at a list cursor
  // ---------------------------------------------------------------------------
  function bit demand_met(ref_list_e kind, int unsigned tid);
    case (kind)
      ListRbdc: return rbdc_left[tid] == 0;
      ListVbdc: return vbdc_left[tid] == 0;
      default:  return fca_taken[tid] >= model.fca_max;
    endcase
  endfunction

  // Some class from the preferred one up is usable and not blocked
  static function bit class_left(oc_ref_demand d);
    for (int unsigned k = d.pref_class; k < NumClasses; k++)
    if (d.usable[k] && !d.blocked[k]) return 1'b1;
    return 1'b0;
  endfunction

  // A weighted visit that places a burst costs one unit of deficit
  function bit visit(ref_list_e kind, int unsigned g, bit weighted, output bit unlinked);
    int unsigned  list = kind * NumGroups + g;
    int unsigned  size = members[list].size();
    int unsigned  index = cursor[list];
    int unsigned  tid = members[list][index];
    oc_ref_demand d = model.demand[tid];
    bit           placed = 1'b0;

    // A terminal whose classes were all blocked earlier is unlinked without a
    // burst, so nothing is counted as unplaced for it.
    if (!demand_met(kind, tid) && class_left(d)) begin
      placed = place_one(kind, tid, d);
      if (!placed) model.counter[unplaced_counter(kind)]++;
    end
    if (placed) begin
      if (weighted) deficit[kind][g]--;
      total[g]++;
      granted[list]      = 1'b1;
      granted_next[list] = members[list][(index+1)%size];
    end

    // The deficit of the list's weighted pass is cleared when the list empties,
    // also when that happens in the guarantee pass.
    unlinked = demand_met(kind, tid) || !class_left(d);
    if (unlinked) begin
      members[list].delete(index);
      if (members[list].size() == 0) deficit[kind][g] = 0;
      if (index >= members[list].size()) cursor[list] = 0;
    end else begin
      cursor[list] = (index + 1) % size;
    end
    return placed;
  endfunction

  static function counter_e unplaced_counter(ref_list_e kind);
    case (kind)
      ListRbdc: return CntUnplacedRbdc;
      ListVbdc: return CntUnplacedVbdc;
      default:  return CntUnplacedFca;
    endcase
  endfunction

  // Preferred class first, then each higher class usable and not blocked
  function bit place_one(ref_list_e kind, int unsigned tid, oc_ref_demand d);
    int unsigned carrier;
    int unsigned start;
    for (int unsigned k = d.pref_class; k < NumClasses; k++) begin
      if (!d.usable[k] || d.blocked[k]) continue;
      if (model.placer.search(tid, k, 0, carrier, start)) begin
        int unsigned bytes = 0;
        category_e   category = CatFca;
        case (kind)
          ListRbdc: begin
            category = CatRbdc;
            rbdc_left[tid]--;
          end
          ListVbdc: begin
            category = CatVbdc;
            bytes    = (d.payload[k] < vbdc_left[tid]) ? d.payload[k] : vbdc_left[tid];
            vbdc_left[tid] -= bytes;
            vbdc_granted[tid] += bytes;
          end
          default: fca_taken[tid]++;
        endcase
        model.placer.place(tid, carrier, start, k, d.modcod[k], category, bytes);
        free_slots--;
        return 1'b1;
      end
      d.blocked[k] = 1'b1;
    end
    return 1'b0;
  endfunction

endclass
