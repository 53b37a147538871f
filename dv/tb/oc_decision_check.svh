// =============================================================================
// oc_decision_check.svh : emission or drop judged at the decision cycle
// =============================================================================

typedef enum {
  OutcomeOpen,
  OutcomeEmitted,
  OutcomeDropped
} outcome_e;

// Cycles from lo to hi, both included
typedef struct {
  longint lo;
  longint hi;
} cycle_window_t;

localparam longint CycleNever = 64'sh1000_0000_0000;
localparam longint CycleBefore = -64'sh1000_0000_0000;

// -----------------------------------------------------------------------------
// One computed plan, in the order of the starts
// -----------------------------------------------------------------------------
class oc_decision_record;
  sf_t             sf;
  int unsigned     hold;
  outcome_e        outcome;

  // Cycle of the counter read that showed the drop, 0 when a test declared it
  longint unsigned drop_seen;

  oc_stream_plan   plan_seen;
  oc_stream_plan   list_seen;

  // Cycles the decision can lie in, and whether they allow one outcome only
  bit              judged;
  cycle_window_t   decision;
  bit              pinned;
endclass

// -----------------------------------------------------------------------------
// Emission or drop against current_sf at the decision cycle
// -----------------------------------------------------------------------------
// The ports leave two things open. current_sf may take a new superframe in any
// of the three cycles after the tick that starts it, as an ingest stamp may.
// The hand-off is known only from the end of the plan's scan to the first sign
// that the plan had ended (the next start, a STATUS read without plan_active,
// its first header offer or a drop seen in PLANS_DROPPED), so where that span
// holds the first stream's last offer of the plan before, both the cycle after
// that offer and four cycles before the header count. Either outcome is let
// pass only where these cycles see current_sf on both sides of the target.
class oc_decision_check;

  virtual oc_sys_tb_if sys;
  oc_hub_monitor       monitor;
  oc_plan_sink         plan_sink;
  oc_list_sink         list_sink;

  oc_decision_record   records       [$];
  oc_decision_record   latest        [sf_t];

  // Drops noted before their plan was judged
  sf_t                 drop_sf       [$];
  longint unsigned     drop_cycle    [$];

  int unsigned         judged;
  int unsigned         pinned;
  int unsigned         either;
  int unsigned         unjudged;

  function new(virtual oc_sys_tb_if sys, oc_hub_monitor monitor, oc_plan_sink plan_sink,
               oc_list_sink list_sink);
    this.sys       = sys;
    this.monitor   = monitor;
    this.plan_sink = plan_sink;
    this.list_sink = list_sink;
  endfunction

  function void clear();
    records.delete();
    latest.delete();
    drop_sf.delete();
    drop_cycle.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  function void add_plan(sf_t sf, int unsigned hold);
    oc_decision_record record = new();
    record.sf      = sf;
    record.hold    = hold;
    record.outcome = OutcomeOpen;
    records.push_back(record);
  endfunction

  // seen is the cycle in which PLANS_DROPPED showed the drop, or 0
  function void note_dropped(sf_t sf, longint unsigned seen);
    drop_sf.push_back(sf);
    drop_cycle.push_back(seen);
  endfunction

  // ---------------------------------------------------------------------------
  // Judging, oldest plan first
  // ---------------------------------------------------------------------------
  // With last set, a plan is judged on what the ports have shown so far.
  function void run(bit last = 1'b0);
    apply_drops();
    foreach (records[i]) begin
      if (records[i].judged) continue;
      if (!judge(i, last)) begin
        if (last) unjudged += records.size() - i;
        return;
      end
    end
  endfunction

  function void apply_drops();
    int unsigned index = 0;
    while (index < drop_sf.size()) begin
      bit placed = 1'b0;
      foreach (records[i]) begin
        if (records[i].sf == drop_sf[index] && records[i].outcome == OutcomeOpen) begin
          records[i].outcome   = OutcomeDropped;
          records[i].drop_seen = drop_cycle[index];
          placed               = 1'b1;
          break;
        end
      end
      if (placed) begin
        drop_sf.delete(index);
        drop_cycle.delete(index);
      end else begin
        index++;
      end
    end
  endfunction

  // The oldest plan of this superframe that a stream offered and no earlier
  // record has taken
  function oc_stream_plan claim(int stream, sf_t sf);
    oc_stream_plan seen[$];
    seen = (stream == 0) ? plan_sink.seen : list_sink.seen;
    foreach (seen[i]) begin
      if (!seen[i].claimed && seen[i].sf == sf) begin
        seen[i].claimed = 1'b1;
        return seen[i];
      end
    end
    return null;
  endfunction

  // A plan offered on either stream was emitted
  function void resolve(oc_decision_record record);
    if (record.outcome == OutcomeDropped) return;
    if (record.plan_seen == null) record.plan_seen = claim(0, record.sf);
    if (record.list_seen == null && !(record.plan_seen != null && record.plan_seen.enabled == 0))
      record.list_seen = claim(1, record.sf);
    if (record.plan_seen != null || record.list_seen != null) record.outcome = OutcomeEmitted;
  endfunction

  function bit judge(int unsigned index, bit last);
    oc_decision_record record = records[index];
    longint            now = longint'(sys.cycle);
    cycle_window_t     handoff;
    cycle_window_t     finished         [2];
    cycle_window_t     windows          [$];
    bit                can_late = 1'b0;
    bit                can_early = 1'b0;

    // Outcome
    resolve(record);
    if (record.outcome == OutcomeOpen) return 1'b0;
    if (record.outcome == OutcomeEmitted && !last &&
        (record.plan_seen == null || (record.plan_seen.enabled != 0 && record.list_seen == null)))
      return 1'b0;

    // A drop that a test declared ahead is bounded by the next plan's offers
    if (record.outcome == OutcomeDropped && record.drop_seen == 0 && !last) begin
      if (index + 1 >= records.size()) return 1'b0;
      resolve(records[index+1]);
      if (records[index+1].outcome == OutcomeOpen) return 1'b0;
    end

    handoff     = handoff_window(index, now);
    finished[0] = finished_window(int'(index) - 1, 0, now);
    finished[1] = finished_window(int'(index) - 1, 1, now);

    // Candidates of each stream that can have been first
    for (int stream = 0; stream < 2; stream++) begin
      cycle_window_t own = finished[stream];
      cycle_window_t other = finished[1-stream];
      if (own.lo > other.hi) continue;

      // Handed off by the last beat of the plan before
      if (own.lo != CycleBefore && handoff.lo <= own.hi) add_window(windows, own.lo + 1, own.hi + 1);

      // Handed off later
      if (own.lo == CycleBefore || handoff.hi > own.lo) begin
        longint after = (own.lo == CycleBefore) ? handoff.lo : max_cycle(own.lo + 1, handoff.lo);
        oc_stream_plan seen = (stream == 0) ? record.plan_seen : record.list_seen;
        longint        header = (seen != null) ? longint'(seen.header_offer) - 4 : 0;
        if (record.outcome == OutcomeDropped) add_window(windows, after, drop_bound(index));
        else if (seen != null && (own.lo == CycleBefore || header > own.lo))
          add_window(windows, header, header);
        else if (stream == 1 && record.plan_seen != null && record.plan_seen.enabled == 0)
          add_window(windows, after, longint'(record.plan_seen.header_offer) - 1);
        else if (seen == null) add_window(windows, after, CycleNever);
      end
    end

    // Outcome against current_sf over the candidate cycles
    record.decision = '{CycleNever, CycleBefore};
    foreach (windows[i]) begin
      sides(windows[i], record.sf, can_late, can_early);
      if (windows[i].lo < record.decision.lo) record.decision.lo = windows[i].lo;
      if (windows[i].hi > record.decision.hi) record.decision.hi = windows[i].hi;
    end
    record.pinned     = !(can_late && can_early);
    record.judged     = 1'b1;
    latest[record.sf] = record;
    judged++;
    if (record.pinned) pinned++;
    else either++;

    if (windows.size() == 0)
      tb_error("decision", $sformatf("sf %06h: no cycle fits the decision rule", record.sf));
    else if (record.outcome == OutcomeEmitted && !can_early)
      tb_error("decision", $sformatf(
               "sf %06h emitted, but current_sf was at or after it in every cycle it can have been decided in (%s)",
               record.sf,
               window_string(
                   record.decision
               )
               ));
    else if (record.outcome == OutcomeDropped && !can_late)
      tb_error("decision", $sformatf(
               "sf %06h dropped, but current_sf was before it in every cycle it can have been decided in (%s)",
               record.sf,
               window_string(
                   record.decision
               )
               ));
    tb_note(1, "decision", $sformatf(
            "sf %06h %s, decided in %s, %s (handed off in %s, streams done with the plan before in %s and %s)",
            record.sf,
            (record.outcome == OutcomeEmitted) ? "emitted" : "dropped",
            window_string(record.decision),
            record.pinned ? "one outcome allowed" : "either outcome allowed",
            window_string(handoff),
            window_string(finished[0]),
            window_string(finished[1])
            ));
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Windows
  // ---------------------------------------------------------------------------
  static function longint max_cycle(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  static function longint min_cycle(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  static function void add_window(ref cycle_window_t windows[$], input longint lo, input longint hi);
    if (lo <= hi) windows.push_back('{lo, hi});
  endfunction

  static function string window_string(cycle_window_t window);
    if (window.hi == CycleBefore) return "no cycle";
    if (window.hi >= CycleNever) return $sformatf("cycle %0d or later", window.lo);
    if (window.lo == window.hi) return $sformatf("cycle %0d", window.lo);
    return $sformatf("cycles %0d to %0d", window.lo, window.hi);
  endfunction

  // The plan writer may take the hand-off a cycle after the plan's end, so a
  // cycle is allowed on either side.
  function cycle_window_t handoff_window(int unsigned index, longint now);
    oc_decision_record record = records[index];
    plan_hold_t        hold;
    cycle_window_t     window = '{0, CycleNever};
    if (record.hold >= monitor.holds.size()) return window;
    hold      = monitor.holds[record.hold];
    window.lo = longint'((hold.last != 0) ? hold.last : hold.first);
    if (hold.ended_by != 0) window.hi = longint'(hold.ended_by) + 1;
    if (record.plan_seen != null)
      window.hi = min_cycle(window.hi, longint'(record.plan_seen.header_offer));
    if (record.list_seen != null)
      window.hi = min_cycle(window.hi, longint'(record.list_seen.header_offer));
    if (record.outcome == OutcomeDropped && record.drop_seen != 0)
      window.hi = min_cycle(window.hi, longint'(record.drop_seen) + 1);
    return window;
  endfunction

  // Latest cycle a dropped plan can have been decided in: before the next
  // plan's first offer, and by the read that showed the drop
  function longint drop_bound(int unsigned index);
    longint bound = CycleNever;
    if (records[index].drop_seen != 0) bound = longint'(records[index].drop_seen);
    if (index + 1 < records.size()) begin
      oc_decision_record next = records[index+1];
      if (next.plan_seen != null) bound = min_cycle(bound, longint'(next.plan_seen.header_offer) - 1);
      if (next.list_seen != null) bound = min_cycle(bound, longint'(next.list_seen.header_offer) - 1);
      if (next.outcome == OutcomeDropped && next.drop_seen != 0)
        bound = min_cycle(bound, longint'(next.drop_seen));
    end
    return bound;
  endfunction

  // Cycles from which a stream (0 plan, 1 burst list) has finished every plan
  // up to index. A dropped plan is finished at its decision, and a plan
  // without an enabled carrier at its hand-off on the burst-list stream.
  function cycle_window_t finished_window(int index, int stream, longint now);
    oc_decision_record record;
    cycle_window_t     earlier;
    cycle_window_t     own;
    oc_stream_plan     seen;
    longint            offer = 0;

    if (index < 0) return '{CycleBefore, CycleBefore};
    record = records[index];

    // Last beat offered
    if (record.outcome != OutcomeDropped &&
        !(stream == 1 && record.plan_seen != null && record.plan_seen.enabled == 0)) begin
      seen = (stream == 0) ? record.plan_seen : record.list_seen;
      if (seen != null && stream == 0 && seen.last_offer != 0) offer = longint'(seen.last_offer);
      if (seen != null && stream == 1 && record.plan_seen != null) begin
        int unsigned carrier = last_carrier(record.plan_seen.enabled);
        if (seen.list_last_offer.exists(carrier)) offer = longint'(seen.list_last_offer[carrier]);
      end
      if (offer != 0) return '{offer, offer};
      return '{now + 1, CycleNever};
    end

    // Decision or hand-off, after the plans before
    own     = (record.outcome == OutcomeDropped) ? record.decision : handoff_window(index, now);
    earlier = finished_window(index - 1, stream, now);
    return '{max_cycle(earlier.lo, own.lo), max_cycle(earlier.hi, own.hi)};
  endfunction

  static function int unsigned last_carrier(logic [NumCarriers-1:0] enabled);
    for (int c = NumCarriers - 1; c >= 0; c--) if (enabled[c]) return c;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // current_sf against the target over a window
  // ---------------------------------------------------------------------------
  // A change made by the tick sampled in cycle m shows from cycle m + 1 at the
  // earliest and from m + 4 at the latest.
  function void sides(cycle_window_t window, sf_t target, inout bit can_late, inout bit can_early);
    for (longint delay = 1; delay <= 4; delay++) begin
      sf_t value = '0;
      foreach (monitor.changes[i]) begin
        longint shows = longint'(monitor.changes[i].cycle) + delay;
        if (shows <= window.lo) value = monitor.changes[i].sf;
        else if (shows <= window.hi) mark(monitor.changes[i].sf, target, can_late, can_early);
      end
      mark(value, target, can_late, can_early);
    end
  endfunction

  static function void mark(sf_t value, sf_t target, inout bit can_late, inout bit can_early);
    if (sf_after_or_at(value, target)) can_late = 1'b1;
    else can_early = 1'b1;
  endfunction

endclass
