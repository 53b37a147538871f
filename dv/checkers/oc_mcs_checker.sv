// =============================================================================
// oc_mcs_checker.sv : MODCOD assignment handshake and decision assertions
// =============================================================================

module oc_mcs_checker
  import oc_pkg::*;
#(
    parameter int unsigned MaxOutstanding = 16
) (
    input logic clk,
    input logic rst_n,

    // Es/N0 reports
    input logic   esn0_valid,
    input logic   esn0_ready,
    input logic   esn0_init,
    input tid_t   esn0_tid,
    input class_t esn0_class,
    input esn0_t  esn0_value,

    // Scan
    input logic      snap_valid,
    input logic      snap_ready,
    input snapshot_t snap,
    input logic      dem_valid,
    input logic      dem_ready,
    input demand_t   dem,

    // Active tables
    input logic     [NumCarriers-1:0] carrier_enable,
    input class_t   [NumCarriers-1:0] carrier_class,
    input esn0_t    [ NumModcods-1:0] modcod_esn0_req,
    input payload_t [ NumModcods-1:0] modcod_payload,

    input logic no_usable_class
);

  localparam int unsigned QueueDepth = 2 * MaxOutstanding;
  localparam int unsigned PtrW = $clog2(QueueDepth);
  localparam int unsigned QuietLimit = 8;

  logic esn0_fire;
  logic snap_fire;
  logic dem_fire;

  assign esn0_fire = esn0_valid && esn0_ready;
  assign snap_fire = snap_valid && snap_ready;
  assign dem_fire  = dem_valid && dem_ready;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  oc_if_checker #(
      .Width(1 + TidW + ClassW + Esn0W)
  ) u_esn0 (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(esn0_valid),
      .ready(esn0_ready),
      .data ({esn0_init, esn0_tid, esn0_class, esn0_value})
  );

  oc_if_checker #(
      .Width($bits(snapshot_t))
  ) u_snap (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(snap_valid),
      .ready(snap_ready),
      .data (snap)
  );

  oc_if_checker #(
      .Width($bits(demand_t))
  ) u_dem (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(dem_valid),
      .ready(dem_ready),
      .data (dem)
  );

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({esn0_ready, snap_ready}))
  else $error("%m: ready unknown");

  a_class_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) esn0_fire && !esn0_init |->
      esn0_class < class_t'(NumClasses))
  else $error("%m: report measured at class %0d", esn0_class);

  // ---------------------------------------------------------------------------
  // Report and scan arbitration
  // ---------------------------------------------------------------------------
  // Cycles since a snapshot was last presented
  logic [4:0] quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet <= 5'd16;
    end else if (snap_valid) begin
      quiet <= '0;
    end else if (quiet != 5'd16) begin
      quiet <= quiet + 1'b1;
    end
  end

  a_ready_low_after_reset :
  assert property (@(posedge clk) !rst_n |=> !esn0_ready && !snap_ready)
  else $error("%m: ready in the cycle after reset");

  a_report_ready_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && quiet >= 5'(QuietLimit) |-> esn0_ready)
  else $error("%m: reports refused with no scan in progress");

  a_report_not_with_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n) !(esn0_fire && snap_fire))
  else $error("%m: report and snapshot in one cycle");

  a_snapshot_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) esn0_fire |=> !snap_fire [* 4])
  else $error("%m: snapshot read before the last report was written");

  // ---------------------------------------------------------------------------
  // One demand per snapshot, in order
  // ---------------------------------------------------------------------------
  snapshot_t            pending     [QueueDepth];
  logic      [PtrW-1:0] write_ptr;
  logic      [PtrW-1:0] read_ptr;
  logic      [  PtrW:0] outstanding;
  snapshot_t            head;
  logic      [    31:0] events_seen;
  logic      [    31:0] events_due;

  assign head = pending[read_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr   <= '0;
      read_ptr    <= '0;
      outstanding <= '0;
      events_seen <= '0;
      events_due  <= '0;
    end else begin
      if (snap_fire) begin
        pending[write_ptr] <= snap;
        write_ptr          <= write_ptr + 1'b1;
      end
      if (dem_fire) begin
        read_ptr <= read_ptr + 1'b1;
      end
      outstanding <= outstanding + (PtrW + 1)'(snap_fire) - (PtrW + 1)'(dem_fire);
      events_seen <= events_seen + 32'(no_usable_class);
      events_due  <= events_due + 32'(dem_fire && dem.present && dem.no_usable);
    end
  end

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= (PtrW + 1)'(MaxOutstanding))
  else $error("%m: %0d snapshots outstanding", outstanding);

  a_demand_has_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n) dem_valid |-> outstanding != '0)
  else $error("%m: demand without a snapshot");

  a_demand_order :
  assert property (@(posedge clk) disable iff (!rst_n) dem_fire |->
      dem.tid == head.tid && dem.present == head.present && dem.group == head.group &&
      dem.vbdc_bytes == head.vbdc_bytes)
  else $error("%m: demand for tid %0d, expected tid %0d", dem.tid, head.tid);

  a_event_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      events_seen >= events_due && events_seen - events_due <= 32'(MaxOutstanding + 1))
  else $error("%m: %0d no-usable events for %0d records", events_seen, events_due);

  // ---------------------------------------------------------------------------
  // Decision invariants
  // ---------------------------------------------------------------------------
  // Every value a function needs is passed in, so that it sees the sampled
  // values of the property and not the ones after the edge.
  function automatic class_mask_t carrier_classes(logic [NumCarriers-1:0] enable,
                                                  class_t [NumCarriers-1:0] classes);
    class_mask_t mask;
    mask = '0;
    for (int unsigned c = 0; c < NumCarriers; c++) begin
      if (enable[c] && classes[c] < class_t'(NumClasses)) begin
        mask[classes[c]] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic int unsigned score(demand_t record, int unsigned k);
    return int'(record.payload[k]) << (NumClasses - 1 - k);
  endfunction

  function automatic logic fields_consistent(demand_t record, class_t class_min,
                                             class_mask_t available,
                                             payload_t [NumModcods-1:0] payloads);
    for (int unsigned k = 0; k < NumClasses; k++) begin
      if (!record.usable[k]) begin
        if (record.modcod[k] != '0 || record.payload[k] != '0) return 1'b0;
      end else begin
        if (record.payload[k] == '0) return 1'b0;
        if (record.payload[k] != payloads[record.modcod[k]]) return 1'b0;
        if (!available[k] || class_t'(k) < class_min) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic preferred_best(demand_t record);
    int unsigned pref;
    pref = int'(record.pref_class);
    for (int unsigned k = 0; k < NumClasses; k++) begin
      if (record.usable[k]) begin
        if (k < pref && score(record, k) >= score(record, pref)) return 1'b0;
        if (k > pref && score(record, k) > score(record, pref)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic fallback_robust(
      demand_t record, class_t class_min, class_mask_t available,
      esn0_t [NumModcods-1:0] requirements, payload_t [NumModcods-1:0] payloads);
    modcod_t chosen;
    esn0_t   chosen_req;
    esn0_t   other_req;
    chosen     = record.modcod[record.pref_class];
    chosen_req = requirements[chosen];
    for (int unsigned k = 0; k < NumClasses; k++) begin
      if (available[k] && class_t'(k) >= class_min && class_t'(k) > record.pref_class) begin
        return 1'b0;
      end
    end
    for (int unsigned m = 0; m < NumModcods; m++) begin
      other_req = requirements[m];
      if (payloads[m] != '0) begin
        if (other_req < chosen_req) return 1'b0;
        if (other_req == chosen_req && modcod_t'(m) < chosen) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic burst_count_t expected_bursts(rate_t rate, payload_t payload);
    longint unsigned volume;
    longint unsigned divisor;
    longint unsigned count;
    volume  = 64 * longint'(rate);
    divisor = 25 * longint'(payload);
    count   = (volume + divisor - 1) / divisor;
    return (count > 255) ? burst_count_t'(255) : burst_count_t'(count);
  endfunction

  class_mask_t available;

  assign available = carrier_classes(carrier_enable, carrier_class);

  a_absent_empty :
  assert property (@(posedge clk) disable iff (!rst_n) dem_valid && !dem.present |->
      dem.usable == '0 && !dem.no_usable && dem.pref_class == '0 && dem.modcod == '0 &&
      dem.payload == '0 && dem.n_cra == '0 && dem.n_rbdc == '0)
  else $error("%m: absent tid %0d carries a decision", dem.tid);

  a_pref_usable :
  assert property (@(posedge clk) disable iff (!rst_n) dem_valid && dem.usable != '0 |->
      dem.pref_class < class_t'(NumClasses) && dem.usable[dem.pref_class])
  else $error("%m: tid %0d prefers class %0d outside %b", dem.tid, dem.pref_class, dem.usable);

  a_fields_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) dem_fire |-> fields_consistent(
      dem, head.class_min, available, modcod_payload
  ))
  else $error("%m: class fields of tid %0d do not match the tables", dem.tid);

  a_present_served :
  assert property (@(posedge clk) disable iff (!rst_n) dem_valid && dem.present &&
      !dem.no_usable |-> dem.usable != '0)
  else $error("%m: tid %0d has no class and no flag", dem.tid);

  a_fallback_single :
  assert property (@(posedge clk) disable iff (!rst_n) dem_valid && dem.no_usable |-> $onehot0(
      dem.usable
  ))
  else $error("%m: tid %0d falls back to several classes", dem.tid);

  a_preferred_best :
  assert property (@(posedge clk) disable iff (!rst_n) dem_valid && !dem.no_usable &&
      dem.usable != '0 |-> preferred_best(
      dem
  ))
  else $error("%m: class %0d of tid %0d is not the best rate", dem.pref_class, dem.tid);

  a_fallback_robust :
  assert property (@(posedge clk) disable iff (!rst_n) dem_fire && dem.no_usable &&
      dem.usable != '0 |->
      fallback_robust(
      dem, head.class_min, available, modcod_esn0_req, modcod_payload
  ))
  else $error("%m: fallback of tid %0d is not the most robust choice", dem.tid);

  a_unserved_no_bursts :
  assert property (@(posedge clk) disable iff (!rst_n) dem_valid && dem.usable == '0 |->
      dem.n_cra == '0 && dem.n_rbdc == '0)
  else $error("%m: tid %0d has bursts but no class", dem.tid);

  a_burst_counts :
  assert property (@(posedge clk) disable iff (!rst_n) dem_fire && dem.usable != '0 |->
      dem.n_cra == expected_bursts(
      head.cra_kbps, dem.payload[dem.pref_class]
  ) && dem.n_rbdc == expected_bursts(
      head.rbdc_kbps, dem.payload[dem.pref_class]
  ))
  else $error("%m: tid %0d bursts %0d and %0d", dem.tid, dem.n_cra, dem.n_rbdc);

endmodule
