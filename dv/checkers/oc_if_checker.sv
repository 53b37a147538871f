// =============================================================================
// oc_if_checker.sv : valid-ready stability assertions
// =============================================================================

module oc_if_checker #(
    parameter int unsigned Width = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [Width-1:0] data
);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("%m: valid unknown");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("%m: valid dropped before ready");

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data))
  else $error("%m: data changed before ready");

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(data))
  else $error("%m: data unknown while valid");

endmodule
