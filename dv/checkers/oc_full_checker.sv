// =============================================================================
// oc_full_checker.sv : allocator full classes against placer free slots
// =============================================================================

module oc_full_checker
  import oc_pkg::*;
#(
    localparam int unsigned ClassCodes = 1 << ClassW
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input class_mask_t                                full,
    input logic        [ClassCodes-1:0][NumUnits-1:0] free_slots
);

  // The allocator skips a class only while it holds it as full, so no skip
  // passes over a class in which the placer still has a free slot.
  class_mask_t placer_free;

  always_comb begin
    for (int k = 0; k < NumClasses; k++) begin
      placer_free[k] = |free_slots[k];
    end
  end

  a_full_no_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (full & placer_free) == '0)
  else $error("classes %b held full with free slots %b", $sampled(full), $sampled(placer_free));

  // The flags are registered from the placer's next state, so they never lag
  a_full_current :
  assert property (@(posedge clk) disable iff (!rst_n) full == ~placer_free)
  else
    $error("classes %b held full, placer free slots in %b", $sampled(full), $sampled(placer_free));

endmodule
