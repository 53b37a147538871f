// =============================================================================
// oc_stream_sinks.svh : encapsulator and demodulator models
// =============================================================================

// -----------------------------------------------------------------------------
// Ready pattern with long stalls
// -----------------------------------------------------------------------------
class oc_ready_source;
  int unsigned     ready_percent   = 70;
  int unsigned     stall_ppm       = 0;
  int unsigned     stall_max       = 1000;
  int unsigned     stall_left;
  longint unsigned stalls;
  longint unsigned stalled_cycles;

  // Set by a sink to stop its stream until the test releases it
  bit              held;

  function bit next();
    if (held) return 1'b0;
    if (stall_left > 0) begin
      stall_left--;
      stalled_cycles++;
      return 1'b0;
    end
    if (stall_ppm > 0 && ($urandom % 1_000_000) < stall_ppm) begin
      stall_left = urand_range(stall_max / 4, stall_max);
      stalls++;
      return 1'b0;
    end
    return chance(ready_percent);
  endfunction
endclass

// -----------------------------------------------------------------------------
// One plan as a stream offered it
// -----------------------------------------------------------------------------
// Cycles are those in which a beat was offered for the first time, whether or
// not the sink took it then.
class oc_stream_plan;
  sf_t                              sf;
  longint unsigned                  header_offer;

  // Plan stream: the enabled carriers from the header, and the last beat
  logic            [NumCarriers-1:0] enabled;
  longint unsigned                  last_offer;

  // Burst-list stream: the last beat of each carrier's list
  longint unsigned                  list_last_offer[int unsigned];
  int                               last_carrier = -1;

  bit                               claimed;
endclass

// -----------------------------------------------------------------------------
// Encapsulator: plan stream
// -----------------------------------------------------------------------------
class oc_plan_sink;

  virtual oc_plan_tb_if             vif;
  virtual oc_sys_tb_if              sys;
  oc_ready_source                   ready;
  oc_scoreboard                     scoreboard;
  oc_hub_driver                     hub;
  oc_plan_txn                       current;
  int unsigned                      beats;
  int unsigned                      plans;
  int unsigned                      cut_by_reset;

  // Stall armed after the header of one plan
  bit                               hold_armed;
  sf_t                              hold_sf;

  // Headers first offered after their superframe began in hub time
  int unsigned                      late_offers;

  // Cycle of the first offer of each plan header not yet claimed by the env
  longint unsigned                  offered          [sf_t];

  // Every plan offered since reset, oldest first
  oc_stream_plan                    seen             [$];

  // Stall from the first offer of the last beat of one plan, or a cycle later
  bit                               cut_armed;
  sf_t                              cut_sf;
  int unsigned                      cut_delay;
  longint unsigned                  cut_cycle;

  // Stall held on the last beat of one plan
  bit                               last_stall_armed;
  sf_t                              last_stall_sf;
  int unsigned                      last_stall_cycles;
  int unsigned                      last_beat_waited;

  logic                             last_valid;
  logic                             last_ready;
  logic                             last_end;
  logic                 [PlanW-1:0] last_data;

  function new(virtual oc_plan_tb_if vif, virtual oc_sys_tb_if sys, oc_scoreboard scoreboard);
    this.vif        = vif;
    this.sys        = sys;
    this.scoreboard = scoreboard;
    ready           = new();
  endfunction

  function void idle();
    vif.tready = 1'b0;
  endfunction

  // A beat offered in the cycle before and not taken
  function bit waiting();
    return last_valid && !last_ready;
  endfunction

  task run();
    fork
      watch_last();
    join_none
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        if (current != null) cut_by_reset++;
        current    = null;
        last_valid = 1'b0;
        cut_armed  = 1'b0;
        offered.delete();
        seen.delete();
      end else begin
        if (vif.tvalid === 1'b1 && !(last_valid && !last_ready)) note_offer();
        check_stable();
        if (vif.tvalid && !vif.tready && vif.tlast && current != null &&
            last_stall_cycles != 0 && current.sf == last_stall_sf)
          last_beat_waited++;
        if (vif.tvalid && vif.tready) take(vif.tdata, vif.tlast);
      end
      vif.tready <= ready.next();
    end
  endtask

  // Stops the stream once the header of plan sf has been taken
  function void hold_after_header(sf_t sf);
    hold_armed = 1'b1;
    hold_sf    = sf;
  endfunction

  function void release_hold();
    hold_armed = 1'b0;
    ready.held = 1'b0;
  endfunction

  // Holds tready low for this many cycles once the last beat of plan sf is
  // next. The plan must carry at least one record.
  function void stall_last_beat(sf_t sf, int unsigned cycles);
    last_stall_armed  = 1'b1;
    last_stall_sf     = sf;
    last_stall_cycles = cycles;
    last_beat_waited  = 0;
  endfunction

  // Holds tready low from the cycle in which the last beat of plan sf is
  // first offered, or from the cycle after with delay 1, until released
  function void stall_at_last(sf_t sf, int unsigned delay);
    cut_armed = 1'b1;
    cut_sf    = sf;
    cut_delay = delay;
    cut_cycle = 0;
  endfunction

  // The stall must act in the cycle of the offer itself, so tready is
  // lowered in the middle of that cycle, before the block samples it.
  task watch_last();
    forever begin
      @(negedge vif.clk);
      if (cut_armed && vif.rst_n && vif.tvalid === 1'b1 && vif.tlast === 1'b1 && offers(cut_sf))
      begin
        cut_armed  = 1'b0;
        cut_cycle  = sys.cycle;
        ready.held = 1'b1;
        if (cut_delay == 0) vif.tready = 1'b0;
      end
    end
  endtask

  // A record beat belongs to the plan whose header was taken last
  function bit offers(sf_t sf);
    plan_header_t header = plan_header_t'(vif.tdata);
    if (vif.tdata[PlanW-1-:4] == KindHeader) return header.sf == sf;
    return current != null && current.sf == sf;
  endfunction

  function void note_offer();
    plan_header_t header = plan_header_t'(vif.tdata);
    if (vif.tdata[PlanW-1-:4] == KindHeader) begin
      oc_stream_plan plan = new();
      plan.sf           = header.sf;
      plan.header_offer = sys.cycle;
      plan.enabled      = header.enabled;
      seen.push_back(plan);
      offered[header.sf] = sys.cycle;
      if (hub != null && hub.running && sf_after_or_at(hub.current_sf, header.sf)) late_offers++;
    end
    if (vif.tlast === 1'b1 && seen.size() > 0) seen[$].last_offer = sys.cycle;
  endfunction

  function void check_stable();
    if ($isunknown(vif.tvalid)) tb_error("plan", "tvalid unknown");
    if (last_valid && !last_ready) begin
      if (!vif.tvalid) tb_error("plan", "tvalid dropped before the transfer");
      else if (vif.tdata !== last_data || vif.tlast !== last_end)
        tb_error("plan", "beat changed while waiting for tready");
    end
    last_valid = vif.tvalid;
    last_ready = vif.tready;
    last_data  = vif.tdata;
    last_end   = vif.tlast;
  endfunction

  function void take(logic [PlanW-1:0] data, logic last);
    plan_header_t header;
    plan_record_t record;
    entry_t       entry;

    beats++;
    if ($isunknown(data)) tb_error("plan", $sformatf("unknown bits in beat %032h", data));
    header = plan_header_t'(data);
    record = plan_record_t'(data);

    case (data[PlanW-1-:4])
      KindHeader: begin
        if (current != null) tb_error("plan", $sformatf("header inside plan sf %06h", current.sf));
        if (header.reserved0 != 0 || header.reserved1 != 0 || header.reserved2 != 0)
          tb_error("plan", $sformatf("reserved header bits set: %032h", data));
        current             = new();
        current.sf          = header.sf;
        current.epoch       = header.epoch;
        current.cra_only    = header.cra_only;
        current.records     = header.records;
        current.enabled     = header.enabled;
        current.first_cycle = sys.cycle;
        if (hold_armed && header.sf == hold_sf) ready.held = 1'b1;
      end
      KindRecord: begin
        if (current == null) begin
          tb_error("plan", "record outside a plan");
          return;
        end
        if (record.reserved0 != 0 || record.reserved1 != 0 || record.reserved2 != 0 ||
            record.reserved3 != 0 || record.reserved4 != 0 || record.reserved5 != 0 ||
            record.reserved6 != 0 || record.reserved7 != 0)
          tb_error("plan", $sformatf("reserved record bits set: %032h", data));
        if (record.sf != current.sf || record.epoch != current.epoch)
          tb_error("plan", $sformatf(
                   "record sf %06h epoch %0d in plan sf %06h epoch %0d",
                   record.sf,
                   record.epoch,
                   current.sf,
                   current.epoch
                   ));
        entry.tid         = record.tid;
        entry.carrier     = record.carrier;
        entry.start       = record.start;
        entry.burst_class = record.burst_class;
        entry.modcod      = record.modcod;
        entry.category    = record.category;
        entry.vbdc_bytes  = record.vbdc_bytes;
        current.entries.push_back(entry);
      end
      default: begin
        tb_error("plan", $sformatf("beat of unknown kind: %032h", data));
        return;
      end
    endcase

    if (current == null) return;
    if (last_stall_armed && current.sf == last_stall_sf && !last &&
        current.entries.size() + 1 == current.records) begin
      ready.stall_left = last_stall_cycles;
      last_stall_armed = 1'b0;
    end
    if (last) begin
      if (current.entries.size() != current.records)
        tb_error("plan", $sformatf(
                 "sf %06h: tlast after %0d records, header says %0d",
                 current.sf,
                 current.entries.size(),
                 current.records
                 ));
      current.last_cycle = sys.cycle;
      plans++;
      scoreboard.add_plan(current);
      current = null;
    end else if (current.entries.size() >= current.records) begin
      tb_error("plan", $sformatf(
               "sf %06h: no tlast after %0d records", current.sf, current.entries.size()));
    end
  endfunction

endclass

// -----------------------------------------------------------------------------
// Demodulators: burst-list stream
// -----------------------------------------------------------------------------
class oc_list_sink;

  virtual oc_list_tb_if                vif;
  virtual oc_sys_tb_if                 sys;
  oc_ready_source                      ready;
  oc_scoreboard                        scoreboard;
  oc_list_txn                          current;
  int unsigned                         beats;
  int unsigned                         lists;
  bit                                  hold_armed;
  sf_t                                 hold_sf;

  // Every plan offered since reset, oldest first
  oc_stream_plan                       seen             [$];

  // Stall from the first offer of the last beat of one carrier's list
  bit                                  cut_armed;
  sf_t                                 cut_sf;
  int unsigned                         cut_carrier;
  int unsigned                         cut_delay;
  longint unsigned                     cut_cycle;

  logic                                last_valid;
  logic                                last_ready;
  logic                                last_end;
  logic                 [CarrierW-1:0] last_dest;
  logic                 [   ListW-1:0] last_data;

  function new(virtual oc_list_tb_if vif, virtual oc_sys_tb_if sys, oc_scoreboard scoreboard);
    this.vif        = vif;
    this.sys        = sys;
    this.scoreboard = scoreboard;
    ready           = new();
  endfunction

  function bit waiting();
    return last_valid && !last_ready;
  endfunction

  function void idle();
    vif.tready = 1'b0;
  endfunction

  // Stops the stream once the first list header of plan sf has been taken
  function void hold_after_header(sf_t sf);
    hold_armed = 1'b1;
    hold_sf    = sf;
  endfunction

  function void release_hold();
    hold_armed = 1'b0;
    ready.held = 1'b0;
  endfunction

  task run();
    fork
      watch_last();
    join_none
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        current    = null;
        last_valid = 1'b0;
        cut_armed  = 1'b0;
        seen.delete();
      end else begin
        if (vif.tvalid === 1'b1 && !(last_valid && !last_ready)) note_offer();
        check_stable();
        if (vif.tvalid && vif.tready) take(vif.tdata, vif.tdest, vif.tlast);
      end
      vif.tready <= ready.next();
    end
  endtask

  // Holds tready low from the cycle in which the last beat of the list of
  // carrier is first offered in plan sf, or from the cycle after with delay 1
  function void stall_at_last(sf_t sf, int unsigned carrier, int unsigned delay);
    cut_armed   = 1'b1;
    cut_sf      = sf;
    cut_carrier = carrier;
    cut_delay   = delay;
    cut_cycle   = 0;
  endfunction

  task watch_last();
    forever begin
      @(negedge vif.clk);
      if (cut_armed && vif.rst_n && vif.tvalid === 1'b1 && vif.tlast === 1'b1 &&
          vif.tdest == cut_carrier && offers(cut_sf)) begin
        cut_armed  = 1'b0;
        cut_cycle  = sys.cycle;
        ready.held = 1'b1;
        if (cut_delay == 0) vif.tready = 1'b0;
      end
    end
  endtask

  function bit offers(sf_t sf);
    list_header_t header = list_header_t'(vif.tdata);
    if (vif.tdata[ListW-1-:4] == KindHeader) return header.sf == sf;
    return current != null && current.sf == sf;
  endfunction

  // Carriers come in rising order within a plan, so a list header of the
  // same superframe at or below the last carrier starts another plan.
  function void note_offer();
    list_header_t header = list_header_t'(vif.tdata);
    int unsigned  carrier = vif.tdest;
    if (vif.tdata[ListW-1-:4] == KindHeader) begin
      if (seen.size() == 0 || seen[$].sf != header.sf || int'(carrier) <= seen[$].last_carrier) begin
        oc_stream_plan plan = new();
        plan.sf           = header.sf;
        plan.header_offer = sys.cycle;
        seen.push_back(plan);
      end
      seen[$].last_carrier = carrier;
    end
    if (vif.tlast === 1'b1 && seen.size() > 0) seen[$].list_last_offer[carrier] = sys.cycle;
  endfunction

  function void check_stable();
    if ($isunknown(vif.tvalid)) tb_error("list", "tvalid unknown");
    if (last_valid && !last_ready) begin
      if (!vif.tvalid) tb_error("list", "tvalid dropped before the transfer");
      else if (vif.tdata !== last_data || vif.tlast !== last_end || vif.tdest !== last_dest)
        tb_error("list", "beat changed while waiting for tready");
    end
    last_valid = vif.tvalid;
    last_ready = vif.tready;
    last_data  = vif.tdata;
    last_end   = vif.tlast;
    last_dest  = vif.tdest;
  endfunction

  function void take(logic [ListW-1:0] data, logic [CarrierW-1:0] dest, logic last);
    list_header_t header;
    list_record_t record;
    list_entry_t  entry;

    beats++;
    if ($isunknown({data, dest})) tb_error("list", $sformatf("unknown bits in beat %016h", data));
    header = list_header_t'(data);
    record = list_record_t'(data);

    case (data[ListW-1-:4])
      KindHeader: begin
        if (current != null)
          tb_error("list", $sformatf("header inside list of carrier %0d", current.carrier));
        if (header.reserved0 != 0 || header.reserved1 != 0 || header.reserved2 != 0)
          tb_error("list", $sformatf("reserved header bits set: %016h", data));
        current               = new();
        current.sf            = header.sf;
        current.epoch         = header.epoch;
        current.carrier       = dest;
        current.carrier_class = header.carrier_class;
        current.records       = header.records;
        if (hold_armed && header.sf == hold_sf) ready.held = 1'b1;
      end
      KindRecord: begin
        if (current == null) begin
          tb_error("list", "record outside a list");
          return;
        end
        if (record.reserved0 != 0 || record.reserved1 != 0 || record.reserved2 != 0 ||
            record.reserved3 != 0)
          tb_error("list", $sformatf("reserved record bits set: %016h", data));
        entry.tid      = record.tid;
        entry.start    = record.start;
        entry.modcod   = record.modcod;
        entry.category = record.category;
        current.entries.push_back(entry);
      end
      default: begin
        tb_error("list", $sformatf("beat of unknown kind: %016h", data));
        return;
      end
    endcase

    if (current == null) return;
    if (dest != current.carrier)
      tb_error("list", $sformatf("tdest %0d inside list of carrier %0d", dest, current.carrier));
    if (last) begin
      if (current.entries.size() != current.records)
        tb_error("list", $sformatf(
                 "%s: tlast after %0d records", current.header_string(), current.entries.size()));
      lists++;
      scoreboard.add_list(current);
      current = null;
    end else if (current.entries.size() >= current.records) begin
      tb_error("list", $sformatf("%s: no tlast after the last record", current.header_string()));
    end
  endfunction

endclass
