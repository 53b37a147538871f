// =============================================================================
// oc_demod_estimate_if.sv : burst estimates from the UW engine
// =============================================================================

// The engine owns the array and its valid bits. The symbol pipeline reads
// one carrier's entry (one cycle) and clears its valid bit when it takes it.
interface oc_demod_estimate_if;
  import oc_demod_pkg::*;

  logic [Carriers-1:0] ready;
  logic [CarrierW-1:0] rd_carrier;
  burst_t              rd_burst;
  estimate_t           rd_estimate;
  logic                rd_searched;
  logic [CountW-1:0]   rd_base;
  logic                take;
  logic [CarrierW-1:0] take_carrier;

  modport engine(output ready, input rd_carrier, output rd_burst, output rd_estimate,
                 output rd_searched, output rd_base, input take, input take_carrier);
  modport pipeline(input ready, output rd_carrier, input rd_burst, input rd_estimate,
                   input rd_searched, input rd_base, output take, output take_carrier);
endinterface
