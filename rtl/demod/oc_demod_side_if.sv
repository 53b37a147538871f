// =============================================================================
// oc_demod_side_if.sv : bursts without a window, to the output
// =============================================================================

// LATE, NO_EPOCH and bank-close bursts. The output writes a header pair and a
// trailer for each, or drops it when it cannot reserve.
interface oc_demod_side_if;
  import oc_demod_pkg::*;

  logic                valid;
  logic                ready;
  logic [CarrierW-1:0] carrier;
  burst_t              burst;

  modport source(output valid, input ready, output carrier, output burst);
  modport sink(input valid, output ready, input carrier, input burst);
endinterface
