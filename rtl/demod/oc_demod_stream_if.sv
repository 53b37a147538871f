// =============================================================================
// oc_demod_stream_if.sv : burst beats from the symbol pipeline onward
// =============================================================================

// One item per cycle, never held. Header, estimate and trailer items carry
// their packed beat; a symbol item carries the normalized, derotated symbol
// until the demapper turns it into an LLR beat. A trailer item also carries
// what its report and its bank release need.
interface oc_demod_stream_if;
  import oc_demod_pkg::*;

  logic                           valid;
  beat_kind_e                     kind;
  logic        [CarrierW-1:0]     carrier;
  logic        [63:0]             beat;
  logic signed [SymbolValueW-1:0] symbol_i;
  logic signed [SymbolValueW-1:0] symbol_q;
  logic        [DataW-1:0]        symbol;
  logic                           bank;
  logic        [ModcodW-1:0]      modcod;
  logic        [TidW-1:0]         tid;
  logic        [ClassW-1:0]       class_id;
  logic        [StatusW-1:0]      status;
  logic signed [Db16W-1:0]        esn0;

  modport source(output valid, output kind, output carrier, output beat, output symbol_i,
                 output symbol_q, output symbol, output bank, output modcod, output tid,
                 output class_id, output status, output esn0);
  modport sink(input valid, input kind, input carrier, input beat, input symbol_i,
               input symbol_q, input symbol, input bank, input modcod, input tid,
               input class_id, input status, input esn0);
endinterface
