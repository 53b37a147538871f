// =============================================================================
// oc_demod_event_if.sv : counter and interrupt events of one unit
// =============================================================================

// One pulse per counter and cycle. A counter is driven by one unit only.
interface oc_demod_event_if;
  import oc_demod_pkg::*;

  logic [Counters-1:0] count;

  modport source(output count);
  modport regs(input count);
endinterface
