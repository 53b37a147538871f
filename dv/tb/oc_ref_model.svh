// =============================================================================
// oc_ref_model.svh : transaction-level model of the scheduler
// =============================================================================

// Timing assumption of the model: every call is made in the order the block
// sees the same input, and plan() is called for a target only after every
// command and ingest message that belongs to that plan's snapshot has been
// applied, and before any that came in or after its start cycle. The
// testbench keeps its stimulus inside quiet windows to make that hold. The
// emission or drop of the previous computed plan must be told first, because
// its VBDC grants are settled only when it was emitted.
//
// The model does not follow cycles, so it predicts a deadline abort only for
// a DEADLINE below the number of terminals, which the scan alone exceeds.
// Tests use such a value or one that no plan reaches. Skipped targets and
// realignments are told to the model by the tests that cause them.

class oc_ref_model;

  int unsigned            terminals;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  oc_ref_tables           shadow;
  oc_ref_tables           active;
  epoch_t                 epoch;
  bit                     commit_pending;
  sf_t                    commit_sf;
  bit                     time_valid;
  sf_t                    next_target;

  logic            [31:0] reg_arg0;
  logic            [31:0] reg_arg1;
  logic            [ 6:0] reg_irq_enable;
  int unsigned            lead;
  int unsigned            min_lead;
  int unsigned            deadline;
  int unsigned            margin;
  int unsigned            hyst_n;
  int unsigned            smooth_shift;
  int                     esn0_init;
  int unsigned            rbdc_timeout;
  int unsigned            fca_max;
  int unsigned            vbdc_limit;

  oc_ref_terminal         term              [];
  oc_ref_demand           demand            [];
  oc_ref_placer           placer;
  oc_ref_passes           passes;

  // Previous computed plan
  bit                     previous_valid;
  sf_t                    previous_target;
  bit                     previous_cra_only;
  bit                     edge_cra          [];
  bit                     edge_all          [];

  // Targets a test knows to be aborted by hub time
  bit                     abort_target      [sf_t       ];

  // Counters this model predicts, by counter index
  longint unsigned        counter           [NumCounters];
  longint unsigned        vbdc_in;
  int unsigned            plans;
  int unsigned            bursts;

  function new(int unsigned terminals);
    this.terminals = terminals;
    shadow         = new();
    active         = new();
    placer         = new();
    passes         = new(this);
    term           = new[terminals];
    demand         = new[terminals];
    edge_cra       = new[terminals];
    edge_all       = new[terminals];
    foreach (term[t]) begin
      term[t]   = new();
      demand[t] = new();
    end
    reset();
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  function void reset();
    shadow.clear();
    active.clear();
    epoch          = '0;
    commit_pending = 1'b0;
    commit_sf      = '0;
    time_valid     = 1'b0;
    next_target    = '0;
    reg_arg0       = '0;
    reg_arg1       = '0;
    reg_irq_enable = '0;
    lead           = 16;
    min_lead       = 2;
    deadline       = 800_000;
    margin         = 8;
    hyst_n         = 4;
    smooth_shift   = 2;
    esn0_init      = 0;
    rbdc_timeout   = 8;
    fca_max        = 4;
    vbdc_limit     = 24'h0F_FFFF;
    previous_valid = 1'b0;
    abort_target.delete();
    foreach (term[t]) begin
      term[t].clear();
      demand[t].clear();
      edge_cra[t] = 1'b0;
      edge_all[t] = 1'b0;
    end
    foreach (counter[i]) counter[i] = 0;
    vbdc_in = 0;
    passes.reset();
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  static function bit is_counter(logic [AxiAddrW-1:0] addr);
    return addr >= RegCntBase && addr < RegCntBase + 4 * NumCounters && addr[1:0] == 2'b00;
  endfunction

  // Expected BRESP of a write, applying it when it is legal
  function logic [1:0] write_register(logic [AxiAddrW-1:0] addr, logic [31:0] data);
    case (addr)
      RegIrqStatus:   return 2'b00;
      RegIrqEnable:   reg_irq_enable = data[6:0];
      RegCmdArg0:     reg_arg0 = data;
      RegCmdArg1:     reg_arg1 = data;
      RegCmdPush:     return 2'b00;
      RegLead: begin
        if (data[6:0] < 1 || data[6:0] > 64) return 2'b10;
        lead = data[6:0];
      end
      RegMinLead: begin
        if (data[6:0] < 1 || data[6:0] > 64) return 2'b10;
        min_lead = data[6:0];
      end
      RegDeadline:    deadline = data[23:0];
      RegMcsConfig: begin
        margin       = data[7:0];
        hyst_n       = data[11:8];
        smooth_shift = data[14:12];
      end
      RegEsn0Init:    esn0_init = sext12(data[11:0]);
      RegRbdcTimeout: rbdc_timeout = data[7:0];
      RegFcaMax:      fca_max = data[7:0];
      RegVbdcLimit:   vbdc_limit = data[23:0];
      default:        return 2'b10;
    endcase
    return 2'b00;
  endfunction

  // Expected RRESP of a read; known is set when the value is fixed by the model
  function logic [1:0] read_register(logic [AxiAddrW-1:0] addr, output logic [31:0] data,
                                     output bit known);
    known = 1'b1;
    data  = '0;
    case (addr)
      RegId: data = IdValue;
      RegIrqEnable: data = 32'(reg_irq_enable);
      RegCmdArg0: data = reg_arg0;
      RegCmdArg1: data = reg_arg1;
      RegLead: data = 32'(lead);
      RegMinLead: data = 32'(min_lead);
      RegDeadline: data = 32'(deadline);
      RegMcsConfig: data = 32'(margin | (hyst_n << 8) | (smooth_shift << 12));
      RegEsn0Init: data = {20'h0, 12'(esn0_init)};
      RegRbdcTimeout: data = 32'(rbdc_timeout);
      RegFcaMax: data = 32'(fca_max);
      RegVbdcLimit: data = 32'(vbdc_limit);
      RegEpoch: data = 32'(epoch);
      RegCmdPush: data = '0;
      RegStatus, RegIrqStatus, RegCmdFree, RegResp, RegRespCount, RegCurrentSf,
      RegNextTarget, RegCommitSf:
      known = 1'b0;
      default: begin
        if (is_counter(addr)) begin
          known = 1'b0;
          return 2'b00;
        end
        return 2'b10;
      end
    endcase
    return 2'b00;
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  function result_e execute(logic [3:0] opcode, logic [31:0] arg0, logic [31:0] arg1);
    case (opcode)
      OpNop: return RcOk;

      OpStageCarrier: begin
        if (commit_pending) return RcCommitPending;
        if (arg0[10:8] > 5) return RcRange;
        shadow.carrier_enable[arg0[5:0]] = arg0[16];
        shadow.carrier_class[arg0[5:0]]  = arg0[10:8];
        return RcOk;
      end

      OpStageModcod: begin
        if (commit_pending) return RcCommitPending;
        shadow.modcod_req[arg0[3:0]]     = sext12(arg0[27:16]);
        shadow.modcod_payload[arg0[3:0]] = arg1[11:0];
        return RcOk;
      end

      OpStageGroup: begin
        if (commit_pending) return RcCommitPending;
        if (arg1[12:0] > NumSlots || arg1[28:16] > NumSlots) return RcRange;
        shadow.group_weight[arg0[4:0]]    = arg0[15:8];
        shadow.group_guarantee[arg0[4:0]] = arg1[12:0];
        shadow.group_cap[arg0[4:0]]       = arg1[28:16];
        return RcOk;
      end

      OpCommit: begin
        if (commit_pending) return RcCommitPending;
        if (time_valid && !sf_after_or_at(arg0[23:0], next_target)) return RcCommitLate;
        if (shadow.slots() > NumSlots) return RcCapacity;
        commit_pending = 1'b1;
        commit_sf      = arg0[23:0];
        return RcOk;
      end

      OpLogon: begin
        int unsigned tid = arg0[12:0];
        if (tid >= terminals || arg0[26:24] > 5) return RcRange;
        if (term[tid].present) return RcTidBusy;
        term[tid].clear();
        term[tid].present       = 1'b1;
        term[tid].group         = arg0[20:16];
        term[tid].class_min     = arg0[26:24];
        term[tid].cra_kbps      = arg1[15:0];
        term[tid].rbdc_max_kbps = arg1[31:16];
        term[tid].held          = esn0_init;
        return RcOk;
      end

      OpLogoff: begin
        int unsigned tid = arg0[12:0];
        if (tid >= terminals) return RcRange;
        if (!term[tid].present || term[tid].leaving) return RcTidAbsent;
        term[tid].leaving = 1'b1;
        return RcOk;
      end

      default: return RcBadOpcode;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Ingest
  // ---------------------------------------------------------------------------
  // Returns 1 when the message is applied, 0 when it is dropped
  function bit ingest(logic [IngestW-1:0] data, sf_t current_sf);
    ingest_msg_t    msg = data;
    int unsigned    tid = msg.tid;
    oc_ref_terminal t;

    if (!(msg.msg_type inside {MsgRbdc, MsgVbdc, MsgEsn0}) || tid >= terminals ||
        !term[tid].present || term[tid].leaving ||
        (msg.msg_type == MsgEsn0 && msg.value[18:16] > 5)) begin
      counter[CntIngestDropped]++;
      return 1'b0;
    end
    t = term[tid];

    case (msg.msg_type)
      MsgRbdc: begin
        t.rbdc_rate  = msg.value[15:0];
        t.rbdc_stamp = current_sf;
        t.rbdc_live  = 1'b1;
      end
      MsgVbdc: begin
        longint unsigned sum = longint'(t.backlog) + msg.value[23:0];
        vbdc_in += msg.value[23:0];
        if (sum > vbdc_limit) begin
          counter[CntVbdcClipped] += sum - vbdc_limit;
          t.backlog = vbdc_limit;
        end else begin
          t.backlog = int'(sum);
        end
      end
      default: esn0_report(t, sext12(msg.value[11:0]), msg.value[18:16]);
    endcase
    return 1'b1;
  endfunction

  function void esn0_report(oc_ref_terminal t, int value, int unsigned measured_class);
    int          report = sat12(value - int'(ClassOffsetQ4[measured_class]));
    int          smoothed;
    int unsigned needed = (hyst_n == 0) ? 1 : hyst_n;

    if (!t.loaded) begin
      t.acc    = report <<< smooth_shift;
      t.loaded = 1'b1;
    end else begin
      t.acc = t.acc + report - (t.acc >>> smooth_shift);
    end
    smoothed = t.acc >>> smooth_shift;

    if (smoothed <= t.held) begin
      t.held      = smoothed;
      t.run_count = 0;
    end else begin
      t.run_min = (t.run_count == 0 || smoothed < t.run_min) ? smoothed : t.run_min;
      t.run_count++;
      if (t.run_count >= needed) begin
        t.held      = t.run_min;
        t.run_count = 0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // MODCOD and class decision
  // ---------------------------------------------------------------------------
  function void decide(oc_ref_terminal t, oc_ref_demand d, int unsigned rbdc_kbps);
    int          best_value = -1;
    int unsigned p;

    for (int unsigned k = 0; k < NumClasses; k++) begin
      int estimate = sat12(t.held + int'(ClassOffsetQ4[k]));
      int best = -1;
      for (int unsigned m = 0; m < NumModcods; m++) begin
        if (active.modcod_payload[m] != 0 &&
            estimate >= active.modcod_req[m] + int'(margin) &&
            (best < 0 || active.modcod_payload[m] > active.modcod_payload[best]))
          best = m;
      end
      if (k >= t.class_min && best >= 0 && active.class_has_carrier(k)) begin
        d.usable[k]  = 1'b1;
        d.modcod[k]  = best;
        d.payload[k] = active.modcod_payload[best];
        if (int'(d.payload[k] << (5 - k)) > best_value) begin
          best_value   = d.payload[k] << (5 - k);
          d.pref_class = k;
        end
      end
    end

    if (d.usable == '0) begin
      int fallback_class = -1;
      int fallback_modcod = -1;
      d.no_usable = 1'b1;
      counter[CntNoUsableClass]++;
      for (int k = NumClasses - 1; k >= int'(t.class_min) && fallback_class < 0; k--)
      if (active.class_has_carrier(k)) fallback_class = k;
      for (int unsigned m = 0; m < NumModcods; m++)
      if (active.modcod_payload[m] != 0 &&
            (fallback_modcod < 0 || active.modcod_req[m] < active.modcod_req[fallback_modcod]))
        fallback_modcod = m;
      if (fallback_class < 0 || fallback_modcod < 0) return;
      d.pref_class              = fallback_class;
      d.usable[fallback_class]  = 1'b1;
      d.modcod[fallback_class]  = fallback_modcod;
      d.payload[fallback_class] = active.modcod_payload[fallback_modcod];
    end

    p        = d.payload[d.pref_class];
    d.n_cra  = bursts_for(t.cra_kbps, p);
    d.n_rbdc = bursts_for(rbdc_kbps, p);
  endfunction

  static function int unsigned bursts_for(int unsigned kbps, int unsigned payload);
    int unsigned count = ceil_div(64 * longint'(kbps), 25 * longint'(payload));
    return (count > 255) ? 255 : count;
  endfunction

  // ---------------------------------------------------------------------------
  // Plan of one target
  // ---------------------------------------------------------------------------
  // start_sf is current_sf at the plan's start, used only by the RBDC timeout.
  function oc_plan_txn plan(sf_t target, sf_t start_sf);
    oc_plan_txn plan_out = new();
    bit         follows;
    bit         aborted = deadline < terminals || abort_target.exists(target);

    // Bank swap
    if (commit_pending && sf_after_or_at(target, commit_sf)) begin
      active.copy(shadow);
      epoch          = epoch + 1;
      commit_pending = 1'b0;
    end
    next_target = target + 1;

    // Scan
    if (passes.awaiting) begin
      tb_error("model", $sformatf(
               "sf %06h scanned before sf %06h was emitted or dropped", target, passes.awaiting_sf));
      passes.awaiting = 1'b0;
    end
    follows = previous_valid && (previous_target + 1'b1 == target);
    placer.begin_plan(active);
    for (int unsigned tid = 0; tid < terminals; tid++) begin
      oc_ref_terminal t = term[tid];
      oc_ref_demand   d = demand[tid];
      int unsigned    rbdc_kbps = 0;

      d.clear();
      passes.settle_terminal(tid, t);
      if (t.present && t.leaving) begin
        counter[CntVbdcDiscarded] += t.backlog;
        t.clear();
      end
      if (follows && (previous_cra_only ? edge_cra[tid] : edge_all[tid])) placer.seed(tid);
      edge_cra[tid] = 1'b0;
      edge_all[tid] = 1'b0;
      if (!t.present) continue;

      if (t.rbdc_live) begin
        sf_t age = start_sf - t.rbdc_stamp;
        if (age < rbdc_timeout)
          rbdc_kbps = (t.rbdc_rate < t.rbdc_max_kbps) ? t.rbdc_rate : t.rbdc_max_kbps;
        else t.rbdc_live = 1'b0;
      end
      d.present    = 1'b1;
      d.group      = t.group;
      d.vbdc_bytes = t.backlog;
      decide(t, d, rbdc_kbps);
    end

    // Passes
    cra_pass(plan_out);
    passes.run(target, aborted);

    // Records in slot order
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (placer.slot_used[slot]) begin
        entry_t entry = placer.slot_entry[slot];
        plan_out.entries.push_back(entry);
        if (entry.start + (1 << entry.burst_class) == NumUnits) begin
          if (entry.category == CatCra) edge_cra[entry.tid] = 1'b1;
          edge_all[entry.tid] = 1'b1;
        end
      end
    end

    plan_out.sf       = target;
    plan_out.epoch    = epoch;
    plan_out.cra_only = aborted;
    plan_out.records  = plan_out.entries.size();
    plan_out.enabled  = active.enabled_mask();
    foreach (plan_out.carrier_class[c]) plan_out.carrier_class[c] = active.carrier_class[c];

    previous_valid    = 1'b1;
    previous_target   = target;
    previous_cra_only = plan_out.cra_only;
    counter[CntPlansDone]++;
    if (aborted) counter[CntPlansCraOnly]++;
    plans++;
    bursts += plan_out.records;
    return plan_out;
  endfunction

  // ---------------------------------------------------------------------------
  // Late targets and realignment
  // ---------------------------------------------------------------------------
  function int unsigned late_limit();
    return (min_lead < lead) ? min_lead : lead;
  endfunction

  // A skipped target is not computed, so it is not the previous plan either
  function void skip_target();
    counter[CntPlansSkipped]++;
    next_target = next_target + 1;
  endfunction

  // Skips every target that lies before now + the late limit
  function int unsigned skip_late(sf_t now);
    int unsigned count = 0;
    while (!sf_after_or_at(
        next_target, now + sf_t'(late_limit())
    )) begin
      skip_target();
      count++;
    end
    return count;
  endfunction

  // Count realigned to superframe now: next_target is kept when it lies after
  // now and at most twice the lead ahead, else it restarts at now + lead.
  // Returns 1 when next_target was kept.
  function bit realign(sf_t now);
    sf_t ahead = next_target - now;
    if (ahead != 0 && !ahead[SfW-1] && ahead <= sf_t'(2 * lead)) return 1'b1;
    next_target = now + sf_t'(lead);
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Diagnostics
  // ---------------------------------------------------------------------------
  function string describe(int unsigned tid);
    oc_ref_terminal t;
    oc_ref_demand   d;
    string          text;
    if (tid >= terminals) return "out of range";
    t = term[tid];
    d = demand[tid];
    text = $sformatf(
        "tid %0d present %0d leaving %0d class_min %0d cra %0d H %0d acc %0d run %0d/%0d",
        tid,
        t.present,
        t.leaving,
        t.class_min,
        t.cra_kbps,
        t.held,
        t.acc,
        t.run_count,
        t.run_min
    );
    text = {
      text,
      $sformatf(
          "\n    last scan: present %0d no_usable %0d pref %0d usable %06b n_cra %0d",
          d.present,
          d.no_usable,
          d.pref_class,
          d.usable,
          d.n_cra
      )
    };
    for (int unsigned k = 0; k < NumClasses; k++)
    if (d.usable[k]) text = {text, $sformatf(" k%0d:m%0d/%0d", k, d.modcod[k], d.payload[k])};
    return text;
  endfunction

  function string describe_tables();
    string text = $sformatf("margin %0d hyst %0d shift %0d modcods", margin, hyst_n, smooth_shift);
    for (int unsigned m = 0; m < NumModcods; m++)
    text = {text, $sformatf(" %0d:%0d/%0d", m, active.modcod_req[m], active.modcod_payload[m])};
    return text;
  endfunction

  // ---------------------------------------------------------------------------
  // CRA pass
  // ---------------------------------------------------------------------------
  function void cra_pass(oc_plan_txn plan_out);
    for (int unsigned tid = 0; tid < terminals; tid++) begin
      oc_ref_demand d = demand[tid];
      if (!d.present || d.n_cra == 0) continue;
      for (int unsigned i = 0; i < d.n_cra; i++) begin
        int unsigned target = (i * NumUnits) / d.n_cra;
        if (!place_burst(tid, d, target, CatCra)) begin
          counter[CntUnplacedCra]++;
          plan_out.unplaced_cra++;
        end
      end
    end
  endfunction

  // Preferred class first, then every higher class that is usable and not blocked
  function bit place_burst(int unsigned tid, oc_ref_demand d, int unsigned target,
                           category_e category);
    int unsigned carrier;
    int unsigned start;
    for (int unsigned k = d.pref_class; k < NumClasses; k++) begin
      if (!d.usable[k] || d.blocked[k]) continue;
      if (placer.search(tid, k, target, carrier, start)) begin
        placer.place(tid, carrier, start, k, d.modcod[k], category, 0);
        return 1'b1;
      end
      d.blocked[k] = 1'b1;
    end
    return 1'b0;
  endfunction

endclass
