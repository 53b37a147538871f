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
// Encapsulator: plan stream
// -----------------------------------------------------------------------------
class oc_plan_sink;

  virtual oc_plan_tb_if             vif;
  oc_ready_source                   ready;
  oc_scoreboard                     scoreboard;
  oc_hub_driver                     hub;
  oc_plan_txn                       current;
  int unsigned                      beats;
  int unsigned                      plans;
  int unsigned                      cut_by_reset;

  // Header offers and the stall armed for one plan
  longint unsigned                  offer_cycle;
  sf_t                              offer_hub_sf;
  bit                               offer_hub_running;
  bit                               hold_armed;
  sf_t                              hold_sf;
  int unsigned                      late_offers;

  // Cycle of the first offer of each plan header not yet claimed by the env
  longint unsigned                  offered          [sf_t];

  // Stall held on the last beat of one plan
  bit                               last_stall_armed;
  sf_t                              last_stall_sf;
  int unsigned                      last_stall_cycles;
  int unsigned                      last_beat_waited;

  logic                             last_valid;
  logic                             last_ready;
  logic                             last_end;
  logic                 [PlanW-1:0] last_data;

  function new(virtual oc_plan_tb_if vif, oc_scoreboard scoreboard);
    this.vif        = vif;
    this.scoreboard = scoreboard;
    ready           = new();
  endfunction

  function void idle();
    vif.tready = 1'b0;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        if (current != null) cut_by_reset++;
        current    = null;
        last_valid = 1'b0;
        offered.delete();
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

  // Hub time when a beat is first offered. A plan header must be offered
  // before its superframe begins; the few cycles after a boundary are let
  // pass because the hub count runs ahead of the block's.
  function void note_offer();
    plan_header_t header = plan_header_t'(vif.tdata);
    offer_cycle       = tb_cycle;
    offer_hub_running = hub != null && hub.running;
    if (offer_hub_running) offer_hub_sf = hub.current_sf;
    if (vif.tdata[PlanW-1-:4] == KindHeader) offered[header.sf] = tb_cycle;
  endfunction

  function void check_offer(sf_t sf);
    if (!offer_hub_running || !sf_after_or_at(offer_hub_sf, sf)) return;
    if (offer_hub_sf == sf && offer_cycle <= hub.boundary_cycle + 3) return;
    late_offers++;
    tb_error("plan", $sformatf(
             "plan sf %06h offered in superframe %06h at cycle %0d", sf, offer_hub_sf, offer_cycle
             ));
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
        current.first_cycle = tb_cycle;
        // The offer decides between emission and drop. A header offered in
        // time may wait for tready into its own superframe or later, since
        // valid must then stay high until the transfer.
        check_offer(header.sf);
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
      current.last_cycle = tb_cycle;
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
  oc_ready_source                      ready;
  oc_scoreboard                        scoreboard;
  oc_list_txn                          current;
  int unsigned                         beats;
  int unsigned                         lists;
  bit                                  hold_armed;
  sf_t                                 hold_sf;

  logic                                last_valid;
  logic                                last_ready;
  logic                                last_end;
  logic                 [CarrierW-1:0] last_dest;
  logic                 [   ListW-1:0] last_data;

  function new(virtual oc_list_tb_if vif, oc_scoreboard scoreboard);
    this.vif        = vif;
    this.scoreboard = scoreboard;
    ready           = new();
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
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        current    = null;
        last_valid = 1'b0;
      end else begin
        check_stable();
        if (vif.tvalid && vif.tready) take(vif.tdata, vif.tdest, vif.tlast);
      end
      vif.tready <= ready.next();
    end
  endtask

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
