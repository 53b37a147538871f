// =============================================================================
// oc_hub_monitor.svh : hub time count and plan starts seen at the ports
// =============================================================================

typedef struct {
  longint unsigned cycle;
  sf_t             sf;
  int unsigned     unit;
  int unsigned     hold;
} plan_start_t;

// Ingest hold of one plan, from its start cycle to the end of its scan, and
// the earliest cycle by which the ports showed that the plan had ended
typedef struct {
  longint unsigned first;
  longint unsigned last;
  longint unsigned ended_by;
} plan_hold_t;

// The block's count after the tick sampled in this cycle
typedef struct {
  longint unsigned cycle;
  sf_t             sf;
} time_change_t;

class oc_hub_monitor;

  virtual oc_hub_tb_if    hub_vif;
  virtual oc_ingest_tb_if ingest_vif;
  virtual oc_sys_tb_if    sys;

  // ---------------------------------------------------------------------------
  // Hub time as the block counts it
  // ---------------------------------------------------------------------------
  bit                     time_valid;
  sf_t                    current_sf;
  int unsigned            unit;

  // current_sf during the cycle of the latest sample
  sf_t                    cycle_sf;

  bit                     sync_seen;
  sf_t                    sync_number;
  int unsigned            ticks_since_sync;
  int unsigned            realigns;

  // ---------------------------------------------------------------------------
  // Plan starts, oldest first
  // ---------------------------------------------------------------------------
  plan_start_t            starts           [$];
  int unsigned            start_count;
  bit                     ready_q;
  int unsigned            low_cycles;
  plan_start_t            fall;

  // Every hold and every change of the count since reset
  plan_hold_t             holds            [$];
  time_change_t           changes          [$];

  // LOGON and LOGOFF pushed that reach the store, and single low cycles seen
  int unsigned            store_pushed;
  int unsigned            store_seen;
  bit                     store_due;
  int unsigned            store_stalls;

  function new(virtual oc_hub_tb_if hub_vif, virtual oc_ingest_tb_if ingest_vif,
               virtual oc_sys_tb_if sys);
    this.hub_vif    = hub_vif;
    this.ingest_vif = ingest_vif;
    this.sys        = sys;
    clear();
  endfunction

  function void clear();
    time_valid       = 1'b0;
    current_sf       = '0;
    cycle_sf         = '0;
    unit             = 0;
    sync_seen        = 1'b0;
    sync_number      = '0;
    ticks_since_sync = 0;
    ready_q          = 1'b0;
    low_cycles       = 0;
    store_pushed     = 0;
    store_seen       = 0;
    holds.delete();
    changes.delete();
  endfunction

  // The block samples at the rising edge, so the middle of each cycle shows
  // the inputs it will take next and the outputs of the cycle itself.
  task run();
    forever begin
      @(negedge hub_vif.clk);
      if (!hub_vif.rst_n) begin
        clear();
        continue;
      end
      cycle_sf = current_sf;
      watch_ready(ingest_vif.tready === 1'b1);
      count(hub_vif.tick, hub_vif.sync, hub_vif.number);
    end
  endtask

  // Ingest ready falls in the start cycle of every plan and stays low until
  // the scan ends. A LOGON or LOGOFF lowers it for one cycle, and two of those
  // cycles are never adjacent, so a fall that lasts a second cycle is a start.
  // A store cycle can still come directly before the start cycle. When one
  // may be due and the two cycles lie in different superframes, the start
  // superframe cannot be told and the run is flagged.
  function void watch_ready(bit ready);
    plan_start_t second;

    if (!ready) low_cycles++;
    if (ready_q && !ready) begin
      fall      = '{cycle: tb_cycle, sf: current_sf, unit: unit, hold: 0};
      store_due = store_pushed > store_seen;
    end

    if (low_cycles == 2 && fall.cycle + 1 == tb_cycle && time_valid) begin
      second = '{cycle: tb_cycle, sf: current_sf, unit: unit, hold: 0};
      if (store_due && second.sf != fall.sf)
        tb_error("monitor", $sformatf(
                 "ingest ready fell in cycle %0d at the end of superframe %06h with a LOGON or LOGOFF due, so the plan start superframe is unknown",
                 fall.cycle,
                 fall.sf
                 ));
      open_hold(sys.cycle - 1);
      fall.hold = holds.size() - 1;
      starts.push_back(fall);
      start_count++;
      tb_note(2, "monitor", $sformatf(
              "plan start in superframe %06h unit %0d", fall.sf, fall.unit));
    end

    if (ready && !ready_q && holds.size() > 0 && holds[$].last == 0 &&
        low_cycles >= sys.cycle - holds[$].first)
      holds[$].last = sys.cycle - 1;

    if (ready && low_cycles == 1 && ready_q == 1'b0) begin
      store_seen++;
      store_stalls++;
      tb_note(2, "monitor", "ingest ready low for one cycle");
    end
    if (ready) low_cycles = 0;
    ready_q = ready;
  endfunction

  // One plan is computed at a time, so a start also ends the plan before it
  function void open_hold(longint unsigned first);
    foreach (holds[i]) if (holds[i].ended_by == 0) holds[i].ended_by = first;
    holds.push_back('{first: first, last: 0, ended_by: 0});
  endfunction

  // A STATUS read without plan_active, requested in cycle asked and returned
  // in cycle returned. Every plan started two cycles or more before the
  // request had ended by the return, since the status bits lag by a cycle.
  function void note_idle(longint unsigned asked, longint unsigned returned);
    foreach (holds[i])
    if (holds[i].ended_by == 0 && holds[i].first + 2 <= asked) holds[i].ended_by = returned;
  endfunction

  // ---------------------------------------------------------------------------
  // Unit count, syncs and realignment
  // ---------------------------------------------------------------------------
  function void count(logic tick, logic sync, sf_t number);
    sf_t earlier   = current_sf;
    bit  was_valid = time_valid;
    update_count(tick, sync, number);
    if (time_valid && (!was_valid || current_sf != earlier))
      changes.push_back('{cycle: sys.cycle, sf: current_sf});
  endfunction

  function void update_count(logic tick, logic sync, sf_t number);
    bit entered_zero = 1'b0;

    if (tick && time_valid) begin
      if (unit == NumUnits - 1) begin
        unit         = 0;
        current_sf   = current_sf + 1'b1;
        entered_zero = 1'b1;
      end else begin
        unit++;
      end
    end
    if (tick && sync_seen) ticks_since_sync++;
    if (!sync) return;

    if (!time_valid) begin
      time_valid = 1'b1;
      current_sf = number;
      unit       = 0;
    end else if (!(tick && entered_zero && number == current_sf)) begin
      if (tick && sync_seen && ticks_since_sync == NumUnits && number == sync_number + 1'b1) begin
        current_sf = number;
        unit       = 0;
        realigns++;
      end
    end
    sync_seen        = 1'b1;
    sync_number      = number;
    ticks_since_sync = 0;
  endfunction

endclass
