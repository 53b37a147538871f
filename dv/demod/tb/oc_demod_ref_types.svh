// =============================================================================
// oc_demod_ref_types.svh : expected burst groups and shared types
// =============================================================================

typedef struct packed {
  logic signed [11:0] q;
  logic signed [11:0] i;
} cplx12_t;

// Where an expected group may leave relative to its carrier's other groups
typedef enum int {
  GroupInOrder = 0,
  GroupSide    = 1
} ref_group_order_e;

// ---------------------------------------------------------------------------
// Expected burst group
// ---------------------------------------------------------------------------
// status is the trailer status and header_status the one of the first header
// beat. alternative holds one bit per status code that may stand in for both
// when the specification leaves the outcome to timing the model cannot see.
class oc_demod_ref_group;

  int unsigned      carrier;
  bit        [23:0] sf;
  int unsigned      start;
  int unsigned      slot;
  bit        [12:0] tid;
  bit        [ 3:0] modcod;
  bit        [ 7:0] epoch;
  int unsigned      class_id;
  int               modcod_bank;
  ref_group_order_e order;

  bit        [ 2:0] header_status;
  bit        [ 2:0] status;
  bit        [ 7:0] alternative;
  bit               searched;
  bit               detected;
  bit        [63:0] header;
  bit        [63:0] estimate;
  int               esn0;
  int unsigned      llr_count;
  bit        [31:0] llr                 [];
  longint           finish_cycle;

  // A record taken while the lookup of its window start is under way is
  // either LATE or found. The two outcomes are twins, and the scoreboard
  // withdraws the one that did not come out. With twin_later set the record
  // stays in the table, and its lookup or the bank close makes the twin.
  oc_demod_ref_group twin;
  bit               twin_later;
  bit               withdrawn;
  bit               matched;

  function bit [63:0] trailer(int unsigned dropped, int unsigned written);
    return oc_demod_pkg::pack_trailer(status, esn0[11:0], dropped[9:0], written[9:0]);
  endfunction

  function bit [63:0] report();
    return oc_demod_pkg::pack_report(tid, class_id[2:0], esn0[11:0]);
  endfunction

  function bit [63:0] llr_beat(int unsigned symbol);
    return oc_demod_pkg::pack_llr(symbol[9:0], llr[symbol]);
  endfunction

  function string name();
    return $sformatf("carrier %0d sf %06h start %0d", carrier, sf, start);
  endfunction

endclass
