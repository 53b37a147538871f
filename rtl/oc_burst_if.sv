// =============================================================================
// oc_burst_if.sv : burst requests and placement results
// =============================================================================

interface oc_burst_if;
  import oc_pkg::*;

  logic        req_valid;
  logic        req_ready;
  burst_req_t  req;

  logic        rsp_valid;
  burst_rsp_t  rsp;

  // Classes with a free slot, the placement answered in this cycle included
  class_mask_t free;

  modport alloc(
      output req_valid,
      input  req_ready,
      output req,
      input  rsp_valid,
      input  rsp,
      input  free
  );

  modport place(
      input  req_valid,
      output req_ready,
      input  req,
      output rsp_valid,
      output rsp,
      output free
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input req,
      input rsp_valid,
      input rsp,
      input free
  );
endinterface
