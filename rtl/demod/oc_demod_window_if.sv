// =============================================================================
// oc_demod_window_if.sv : stored beats and window ends per carrier
// =============================================================================

// stored counts the beats written to each carrier's ring since reset. A
// window end gives the count after its last stored beat and its status (OK
// for a full window, GAP or OVERRUN for one cut short, MISSED when the engine
// found no UW). No count past a window's end is shown before that end, so in
// the cycle of an end sent at a cut the count leaves out the beat that started
// the next window. tail is the symbol pipeline's oldest unread beat per
// carrier, and holding marks the carriers with a burst in the pipeline, from
// the take of its estimate to the take of its end.
interface oc_demod_window_if;
  import oc_demod_pkg::*;

  logic [CountW-1:0]   stored[Carriers];
  logic                end_valid;
  logic [CarrierW-1:0] end_carrier;
  logic [CountW-1:0]   end_count;
  logic [StatusW-1:0]  end_status;
  logic [CountW-1:0]   tail[Carriers];
  logic [Carriers-1:0] holding;

  modport ingest(output stored, output end_valid, output end_carrier, output end_count,
                 output end_status, input tail, input holding);
  modport pipeline(input stored, input end_valid, input end_carrier, input end_count,
                   input end_status, output tail, output holding);
endinterface
