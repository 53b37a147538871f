// =============================================================================
// oc_demod_region_if.sv : UW regions queued for the UW engine
// =============================================================================

// base is the ring count of the region's first beat (offset 16 - W). A
// region marked skip was cut short before its last beat: the engine reads
// nothing and writes an estimate entry that is not searched, so that the
// burst keeps its place in its carrier's order. The burst of a skipped
// region carries the status of its window's end (GAP or OVERRUN). done
// returns once per region when the engine has read it and decided, with the
// detection result. waiting marks the carriers whose estimate the symbol
// pipeline has yet to take.
interface oc_demod_region_if;
  import oc_demod_pkg::*;

  logic                valid;
  logic                ready;
  logic [CarrierW-1:0] carrier;
  logic [CountW-1:0]   base;
  logic [WindowW-1:0]  window;
  logic                skip;
  burst_t              burst;

  logic                done;
  logic [CarrierW-1:0] done_carrier;
  logic                done_detected;
  logic [Carriers-1:0] waiting;

  modport queue(output valid, input ready, output carrier, output base, output window,
                output skip, output burst, input done, input done_carrier, input done_detected,
                input waiting);
  modport engine(input valid, output ready, input carrier, input base, input window,
                 input skip, input burst, output done, output done_carrier, output done_detected,
                 output waiting);
endinterface
