// =============================================================================
// oc_fifo_checker.sv : FIFO occupancy and handshake assertions
// =============================================================================

module oc_fifo_checker #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [          Width-1:0] in_data,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          Width-1:0] out_data,
    input logic [$clog2(Depth+1)-1:0] count
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  logic push;
  logic pop;

  assign push = in_valid & in_ready;
  assign pop  = out_valid & out_ready;

  // Occupancy
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(Depth))
  else $error("FIFO count %0d above depth %0d", $sampled(count), Depth);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> count == $past(
      count
  ) + CountW'($past(
      push
  )) - CountW'($past(
      pop
  )))
  else $error("FIFO count %0d does not follow the transfers", $sampled(count));

  // Full and empty
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == CountW'(Depth) |-> !in_ready)
  else $error("FIFO ready while full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !out_valid)
  else $error("FIFO valid while empty");

  a_ready_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) count < CountW'(Depth) |-> in_ready)
  else $error("FIFO not ready with %0d free entries", CountW'(Depth) - $sampled(count));

  a_valid_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count != '0 |-> out_valid)
  else $error("FIFO holds %0d entries but is not valid", $sampled(count));

  // Known controls
  a_known_in_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid))
  else $error("FIFO in_valid unknown");

  // A ready that depends on the head word is X while the FIFO is empty
  a_known_out_ready :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_ready))
  else $error("FIFO out_ready unknown while valid");

  a_known_in :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !$isunknown(in_data))
  else $error("FIFO push of unknown data");

  a_known_out :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_data))
  else $error("FIFO head unknown while valid");

endmodule
