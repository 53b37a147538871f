// =============================================================================
// oc_ready_checker.sv : causes of a low ingest ready
// =============================================================================

module oc_ready_checker
  import oc_pkg::*;
#(
    parameter int unsigned Terminals = NumTerminals
) (
    input logic   clk,
    input logic   rst_n,
    input logic   ingest_tready,
    input logic   init_done,
    input logic   plan_hold,
    input logic   cmd_req_valid,
    input logic   cmd_req_ready,
    input logic   cmd_req_logon,
    input tid_t   cmd_req_tid,
    input class_t cmd_req_class_min
);

  logic cmd_take;

  assign cmd_take = cmd_req_valid && cmd_req_ready;

  // ---------------------------------------------------------------------------
  // Ready outside the sweep and the hold
  // ---------------------------------------------------------------------------
  // In the block, the Es/N0 queue drains whenever no scan runs, so only a
  // logon or logoff taken by the store can lower ready there.
  a_ready_low_for_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && !plan_hold && !ingest_tready |-> cmd_take)
  else $error("%m: ingest ready low without a terminal command");

  a_command_not_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done && cmd_req_valid |-> cmd_req_ready)
  else $error("%m: terminal command kept waiting after the sweep");

  a_command_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_take |=> !cmd_req_valid)
  else $error("%m: terminal command offered in two cycles running");

  // Commands answered RANGE stay in the command block
  a_command_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_req_valid |-> int'(cmd_req_tid) < Terminals &&
          (!cmd_req_logon || cmd_req_class_min < class_t'(NumClasses)))
  else $error("%m: command out of range reached the terminal store");

  c_ready_low_for_command :
  cover property (@(posedge clk) disable iff (!rst_n)
      init_done && !plan_hold && cmd_take ##1 ingest_tready);

endmodule
