// =============================================================================
// oc_place_search.sv : earliest-fit slot and carrier search
// =============================================================================

module oc_place_search
  import oc_pkg::*;
#(
    parameter  int unsigned Carriers    = NumCarriers,
    parameter  int unsigned Units       = NumUnits,
    parameter  int unsigned Classes     = NumClasses,
    parameter  int unsigned GroupSize   = 32,
    parameter  int unsigned Groups      = 10,
    localparam int unsigned SlotIdxW    = $clog2(Units),
    localparam int unsigned CarrierIdxW = $clog2(Carriers)
) (
    input logic clk,

    // Request, held from accept to response
    input class_t burst_class,
    input unit_t  target,

    // Stage 1: timeline row and free slots
    input logic             stage1,
    input logic [Units-1:0] row,
    input logic [Units-1:0] free_slots,

    // Stage 2: first slot per group and its occupancy column
    input  logic                              stage2,
    output logic [ Groups-1:0][GroupSize-1:0] column_select,
    input  logic [ Groups-1:0][ Carriers-1:0] column,
    input  logic [Classes-1:0][ Carriers-1:0] class_carriers,

    // Stage 3: slot and carrier
    input  logic                    stage3,
    output logic                    found,
    output logic  [   SlotIdxW-1:0] slot,
    output unit_t                   start,
    output logic  [CarrierIdxW-1:0] carrier,
    output logic                    last,
    output logic                    covers_last
);

  localparam int unsigned GroupIdxW = (GroupSize > 1) ? $clog2(GroupSize) : 1;
  localparam int unsigned GroupSelW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned PadUnits = Groups * GroupSize;
  localparam int unsigned ClassCodes = 1 << ClassW;

  // ===========================================================================
  // Stage 1
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Row reduced to each class grid
  // ---------------------------------------------------------------------------
  // Class codes without a grid read as fully blocked.
  logic [ClassCodes-1:0][Units-1:0] grid_marked;
  logic [     Units-1:0]            blocked;
  logic [     Units-1:0]            fits;

  always_comb begin
    grid_marked[0] = row;
    for (int unsigned k = 1; k < Classes; k++) begin
      grid_marked[k] = '0;
      for (int unsigned j = 0; j < (Units >> k); j++) begin
        grid_marked[k][j] = grid_marked[k-1][2*j] | grid_marked[k-1][2*j+1];
      end
    end
    for (int unsigned k = Classes; k < ClassCodes; k++) begin
      grid_marked[k] = '1;
    end
  end

  assign blocked = grid_marked[burst_class];
  assign fits    = free_slots & ~blocked;

  // ---------------------------------------------------------------------------
  // Slots at or after the target
  // ---------------------------------------------------------------------------
  logic [  UnitW:0] span_less_one;
  logic [  UnitW:0] target_slot;
  logic [Units-1:0] ahead;

  assign span_less_one = (UnitW + 1)'((1 << burst_class) - 1);
  assign target_slot   = ({1'b0, target} + span_less_one) >> burst_class;

  always_comb begin
    for (int unsigned j = 0; j < Units; j++) begin
      ahead[j] = (UnitW + 1)'(j) >= target_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate slots
  // ---------------------------------------------------------------------------
  logic [Groups-1:0][GroupSize-1:0] candidates;
  logic [Groups-1:0][GroupSize-1:0] candidates_ahead;

  always_ff @(posedge clk) begin
    if (stage1) begin
      candidates       <= PadUnits'(fits);
      candidates_ahead <= PadUnits'(fits & ahead);
    end
  end

  // ===========================================================================
  // Stage 2
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // First slot per group
  // ---------------------------------------------------------------------------
  // A group's pick is its first slot ahead of the target if it has one, else
  // its first slot. The second level then needs only one pick per group.
  logic [    Groups-1:0]                any_ahead;
  logic [    Groups-1:0]                any_candidate;
  logic [    Groups-1:0][GroupSize-1:0] first_ahead;
  logic [    Groups-1:0][GroupSize-1:0] first_candidate;
  logic [    Groups-1:0][GroupIdxW-1:0] index_ahead;
  logic [    Groups-1:0][GroupIdxW-1:0] index_candidate;
  logic [    Groups-1:0][GroupIdxW-1:0] pick;
  logic [ClassCodes-1:0][ Carriers-1:0] carriers_by_code;
  logic [  Carriers-1:0]                class_mask;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    oc_place_prio #(
        .Width(GroupSize)
    ) u_ahead (
        .bits (candidates_ahead[g]),
        .any  (any_ahead[g]),
        .first(first_ahead[g]),
        .index(index_ahead[g])
    );

    oc_place_prio #(
        .Width(GroupSize)
    ) u_slot (
        .bits (candidates[g]),
        .any  (any_candidate[g]),
        .first(first_candidate[g]),
        .index(index_candidate[g])
    );

    assign column_select[g] = any_ahead[g] ? first_ahead[g] : first_candidate[g];
    assign pick[g]          = any_ahead[g] ? index_ahead[g] : index_candidate[g];
  end

  assign carriers_by_code = (ClassCodes * Carriers)'(class_carriers);
  assign class_mask       = carriers_by_code[burst_class];

  logic [Groups-1:0]                group_ahead_q;
  logic [Groups-1:0]                group_any_q;
  logic [Groups-1:0][GroupIdxW-1:0] pick_q;
  logic [Groups-1:0][ Carriers-1:0] free_carriers_q;

  always_ff @(posedge clk) begin
    if (stage2) begin
      group_ahead_q <= any_ahead;
      group_any_q   <= any_candidate;
      pick_q        <= pick;
      for (int unsigned g = 0; g < Groups; g++) begin
        free_carriers_q[g] <= class_mask & ~column[g];
      end
    end
  end

  // ===========================================================================
  // Stage 3
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Lowest free carrier per group
  // ---------------------------------------------------------------------------
  // A slot in the free vector always has a free carrier, so the any flag of
  // the carrier encoders is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Groups-1:0]                  carrier_any;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Groups-1:0][   Carriers-1:0] carrier_first;
  logic [Groups-1:0][CarrierIdxW-1:0] carrier_index;
  logic [Groups-1:0]                  carrier_more;

  for (genvar g = 0; g < Groups; g++) begin : g_carrier
    oc_place_prio #(
        .Width(Carriers)
    ) u_carrier (
        .bits (free_carriers_q[g]),
        .any  (carrier_any[g]),
        .first(carrier_first[g]),
        .index(carrier_index[g])
    );

    assign carrier_more[g] = |(free_carriers_q[g] & ~carrier_first[g]);
  end

  // ---------------------------------------------------------------------------
  // First group, wrapping once
  // ---------------------------------------------------------------------------
  logic                 found_ahead;
  logic                 found_any;
  logic [   Groups-1:0] group_first_ahead;
  logic [   Groups-1:0] group_first_any;
  logic [   Groups-1:0] group_onehot;
  logic [GroupSelW-1:0] group_index_ahead;
  logic [GroupSelW-1:0] group_index_any;

  oc_place_prio #(
      .Width(Groups)
  ) u_group_ahead (
      .bits (group_ahead_q),
      .any  (found_ahead),
      .first(group_first_ahead),
      .index(group_index_ahead)
  );

  oc_place_prio #(
      .Width(Groups)
  ) u_group_any (
      .bits (group_any_q),
      .any  (found_any),
      .first(group_first_any),
      .index(group_index_any)
  );

  assign group_onehot = found_ahead ? group_first_ahead : group_first_any;

  // ---------------------------------------------------------------------------
  // Result select
  // ---------------------------------------------------------------------------
  logic [   SlotIdxW-1:0] slot_d;
  logic [CarrierIdxW-1:0] carrier_d;
  logic                   more_d;
  logic [   SlotIdxW-1:0] class_last_slot;

  logic [  GroupSelW-1:0] group_index;
  logic [  GroupIdxW-1:0] pick_d;

  assign group_index = found_ahead ? group_index_ahead : group_index_any;

  always_comb begin
    pick_d    = '0;
    carrier_d = '0;
    more_d    = 1'b0;
    for (int unsigned g = 0; g < Groups; g++) begin
      if (group_onehot[g]) begin
        pick_d |= pick_q[g];
        carrier_d |= carrier_index[g];
        more_d |= carrier_more[g];
      end
    end
  end

  assign slot_d = SlotIdxW'(32'(group_index) * GroupSize + 32'(pick_d));

  assign class_last_slot = SlotIdxW'((Units >> burst_class) - 1);

  always_ff @(posedge clk) begin
    if (stage3) begin
      found       <= found_any;
      slot        <= slot_d;
      start       <= unit_t'(slot_d) << burst_class;
      carrier     <= carrier_d;
      last        <= ~more_d;
      covers_last <= (slot_d == class_last_slot);
    end
  end

endmodule
