// =============================================================================
// oc_demod_lookup_if.sv : burst table lookups and input superframe
// =============================================================================

interface oc_demod_lookup_if;
  import oc_demod_pkg::*;

  // Input superframe, from the latest beat taken
  logic                cur_valid;
  logic [SfTagW-1:0]   cur_sf;

  // Carrier list of a beat's superframe, answer one cycle after the request
  logic                info_valid;
  logic [SfTagW-1:0]   info_sf;
  logic [CarrierW-1:0] info_carrier;
  logic                info_present;
  logic [ClassW-1:0]   info_class;

  // Slot lookup at a window start, answers in request order
  logic                req_valid;
  logic                req_ready;
  logic [SfTagW-1:0]   req_sf;
  logic [CarrierW-1:0] req_carrier;
  logic [SlotW-1:0]    req_slot;
  logic                rsp_valid;
  logic                rsp_hit;
  burst_t              rsp_burst;

  modport ingest(
      output cur_valid, output cur_sf,
      output info_valid, output info_sf, output info_carrier,
      input info_present, input info_class,
      output req_valid, input req_ready, output req_sf, output req_carrier, output req_slot,
      input rsp_valid, input rsp_hit, input rsp_burst
  );
  modport plan(
      input cur_valid, input cur_sf,
      input info_valid, input info_sf, input info_carrier,
      output info_present, output info_class,
      input req_valid, output req_ready, input req_sf, input req_carrier, input req_slot,
      output rsp_valid, output rsp_hit, output rsp_burst
  );
endinterface
