// =============================================================================
// oc_hub_monitor.svh : hub time count and plan starts seen at the ports
// =============================================================================

typedef struct {
  longint unsigned cycle;
  sf_t             sf;
  int unsigned     unit;
} plan_start_t;

class oc_hub_monitor;

  virtual oc_hub_tb_if    hub_vif;
  virtual oc_ingest_tb_if ingest_vif;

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

  // Low runs of ingest ready shorter than a scan are not plan starts
  int unsigned            min_hold;
  int unsigned            low_cycles;
  bit                     fell;
  bit                     candidate;
  plan_start_t            pending;
  int unsigned            short_stalls;

  function new(int unsigned terminals, virtual oc_hub_tb_if hub_vif,
               virtual oc_ingest_tb_if ingest_vif);
    this.hub_vif    = hub_vif;
    this.ingest_vif = ingest_vif;
    min_hold        = terminals / 2;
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
    fell             = 1'b0;
    candidate        = 1'b0;
  endfunction

  // The block samples at the rising edge, so the middle of each cycle shows
  // the inputs it will take next and the outputs of the cycle itself. Ingest
  // ready falls in the start cycle of every plan and stays low for the scan.
  // A start is queued at once, so that a prediction made early in the scan
  // finds it, and taken back when ready rises again within min_hold cycles.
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

  function void watch_ready(bit ready);
    if (!ready) low_cycles++;
    if (ready_q && !ready) fell = 1'b1;

    if (ready_q && !ready && time_valid) begin
      pending   = '{cycle: tb_cycle, sf: current_sf, unit: unit};
      candidate = 1'b1;
      starts.push_back(pending);
    end
    if (candidate && low_cycles >= min_hold) begin
      candidate = 1'b0;
      start_count++;
      tb_note(2, "monitor", $sformatf(
              "plan start in superframe %06h unit %0d", pending.sf, pending.unit));
    end

    if (ready && fell && low_cycles < min_hold) begin
      short_stalls++;
      tb_note(2, "monitor", $sformatf("ingest ready low for %0d cycles", low_cycles));
      if (candidate) begin
        if (starts.size() > 0 && starts[$].cycle == pending.cycle) void'(starts.pop_back());
        else tb_error("monitor", $sformatf(
                      "ingest ready low for %0d cycles from cycle %0d, already taken as a plan start",
                      low_cycles,
                      pending.cycle
                      ));
      end
    end
    if (ready) begin
      low_cycles = 0;
      fell       = 1'b0;
      candidate  = 1'b0;
    end
    ready_q = ready;
  endfunction

  // ---------------------------------------------------------------------------
  // Unit count, syncs and realignment
  // ---------------------------------------------------------------------------
  function void count(logic tick, logic sync, sf_t number);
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
