// =============================================================================
// oc_scan_if.sv : scan requests, snapshots and demand records
// =============================================================================

interface oc_scan_if;
  import oc_pkg::*;

  // Request with settlement, oc_alloc to oc_term
  logic      req_valid;
  logic      req_ready;
  scan_req_t req;

  // Snapshot, oc_term to oc_mcs
  logic      snap_valid;
  logic      snap_ready;
  snapshot_t snap;

  // Demand record, oc_mcs to oc_alloc
  logic      dem_valid;
  logic      dem_ready;
  demand_t   dem;

  modport alloc(
      output req_valid,
      input  req_ready,
      output req,
      input  dem_valid,
      output dem_ready,
      input  dem
  );

  modport term(
      input  req_valid,
      output req_ready,
      input  req,
      output snap_valid,
      input  snap_ready,
      output snap
  );

  modport mcs(
      input  snap_valid,
      output snap_ready,
      input  snap,
      output dem_valid,
      input  dem_ready,
      output dem
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input req,
      input snap_valid,
      input snap_ready,
      input snap,
      input dem_valid,
      input dem_ready,
      input dem
  );
endinterface
