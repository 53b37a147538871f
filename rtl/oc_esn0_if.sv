// =============================================================================
// oc_esn0_if.sv : Es/N0 reports and logon initialisation
// =============================================================================

interface oc_esn0_if;
  import oc_pkg::*;

  logic   valid;
  logic   ready;
  logic   init;
  tid_t   tid;
  class_t report_class;
  esn0_t  value;

  modport term(
      output valid,
      input  ready,
      output init,
      output tid,
      output report_class,
      output value
  );

  modport mcs(
      input  valid,
      output ready,
      input  init,
      input  tid,
      input  report_class,
      input  value
  );
endinterface
