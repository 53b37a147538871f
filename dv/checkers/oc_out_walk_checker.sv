// =============================================================================
// oc_out_walk_checker.sv : slot walker handshake and order assertions
// =============================================================================

module oc_out_walk_checker
  import oc_pkg::*;
#(
    parameter int unsigned WordW = 64
) (
    input logic              clk,
    input logic              rst_n,
    input logic              start,
    input logic              slot_valid,
    input slot_t             slot,
    input logic              slot_bank,
    input logic              slot_taken,
    input logic              ahead_valid,
    input logic  [WordW-1:0] ahead_word
);

  logic  take;
  logic  taken_before;
  slot_t last_slot;

  assign take = slot_valid && slot_taken;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      taken_before <= 1'b0;
      last_slot    <= '0;
    end else if (take) begin
      taken_before <= 1'b1;
      last_slot    <= slot;
    end
  end

  // Handshake
  a_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid && !slot_taken && !start |=>
      slot_valid && $stable(
      slot
  ) && $stable(
      slot_bank
  ))
  else $error("%m: presented slot changed before it was taken");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !slot_valid)
  else $error("%m: walk started with slot %0d still presented", $sampled(slot));

  // Order
  a_slot_rising :
  assert property (@(posedge clk) disable iff (!rst_n) take && taken_before |-> slot > last_slot)
  else $error("%m: slot %0d taken after slot %0d", $sampled(slot), $sampled(last_slot));

  // A summary bit is set only with a slot of its word
  a_ahead_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_valid |-> ahead_word != '0)
  else $error("%m: fetched word holds no slot");

endmodule
