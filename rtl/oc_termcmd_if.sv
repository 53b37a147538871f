// =============================================================================
// oc_termcmd_if.sv : logon and logoff requests
// =============================================================================

interface oc_termcmd_if;
  import oc_pkg::*;

  // Request
  logic   req_valid;
  logic   req_ready;
  logic   req_logon;
  tid_t   req_tid;
  group_t req_group;
  class_t req_class_min;
  rate_t  req_cra_kbps;
  rate_t  req_rbdc_max_kbps;

  // Result, one per request, in order
  logic    rsp_valid;
  result_e rsp_code;

  // Store swept and ready
  logic    init_done;

  modport cmd(
      output req_valid,
      input  req_ready,
      output req_logon,
      output req_tid,
      output req_group,
      output req_class_min,
      output req_cra_kbps,
      output req_rbdc_max_kbps,
      input  rsp_valid,
      input  rsp_code,
      input  init_done
  );

  modport term(
      input  req_valid,
      output req_ready,
      input  req_logon,
      input  req_tid,
      input  req_group,
      input  req_class_min,
      input  req_cra_kbps,
      input  req_rbdc_max_kbps,
      output rsp_valid,
      output rsp_code,
      output init_done
  );
endinterface
