// =============================================================================
// oc_demod_ring_read_if.sv : sample ring read port
// =============================================================================

// A request taken (valid and ready) returns data two cycles later. The UW
// engine's port returns the beats at addr and addr + 1 (data and data_next);
// the symbol pipeline's port uses data only.
interface oc_demod_ring_read_if;
  import oc_demod_pkg::*;

  logic                 valid;
  logic                 ready;
  logic [CarrierW-1:0]  carrier;
  logic [RingAddrW-1:0] addr;
  logic                 rsp_valid;
  logic [BeatW-1:0]     data;
  logic [BeatW-1:0]     data_next;

  modport reader(output valid, input ready, output carrier, output addr,
                 input rsp_valid, input data, input data_next);
  modport ring(input valid, output ready, input carrier, input addr,
               output rsp_valid, output data, output data_next);
endinterface
