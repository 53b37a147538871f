// =============================================================================
// oc_alloc_drr.sv : group lists, totals, deficits and pointers
// =============================================================================

module oc_alloc_drr
  import oc_pkg::*;
  import oc_alloc_pkg::*;
#(
    parameter  int unsigned Terminals = NumTerminals,
    localparam int unsigned AddrW     = $clog2(Terminals)
) (
    input logic clk,
    input logic rst_n,

    // Plan control
    input logic begin_plan,
    input logic commit,

    oc_tables_if.user tables,

    // List build
    input logic                  insert,
    input logic   [   AddrW-1:0] insert_tid,
    input group_t                insert_group,
    input logic   [NumLists-1:0] insert_member,

    // Placements
    input logic   placed,
    input group_t placed_group,

    // Selected list and group
    input  list_e                     list,
    input  group_t                    group,
    input  weighted_e                 weighted,
    output logic      [    AddrW-1:0] cursor,
    output logic      [    AddrW-1:0] pred,
    output logic                      nonempty,
    output logic                      under_limit,
    output logic                      servable,
    output logic                      under_cap,
    output logic      [NumGroups-1:0] eligible,
    output logic                      credit,
    output logic                      credit_spare,
    output group_t                    start_group,

    // Walk steps
    input logic             step,
    input logic [AddrW-1:0] step_cursor,
    input logic [AddrW-1:0] step_pred,
    input logic             step_empty,
    input logic             step_granted,

    // Deficit and start group updates
    input logic   raise,
    input logic   consume,
    input logic   clear,
    input logic   start_set,
    input group_t start_value
);

  typedef logic [AddrW-1:0] addr_t;

  // ---------------------------------------------------------------------------
  // List cursors
  // ---------------------------------------------------------------------------
  addr_t  [NumLists-1:0][NumGroups-1:0] pointers;
  addr_t  [NumLists-1:0][NumGroups-1:0] successors;
  addr_t  [NumLists-1:0][NumGroups-1:0] cursors;
  addr_t  [NumLists-1:0][NumGroups-1:0] preds;
  logic   [NumLists-1:0][NumGroups-1:0] granted;
  logic   [NumLists-1:0][NumGroups-1:0] populated;
  logic   [NumLists-1:0][NumGroups-1:0] above;
  logic   [NumLists-1:0][NumGroups-1:0] below;

  // The scan inserts in descending order. The cursor ends on the lowest member
  // at or above the pointer, else on the head, and its predecessor on the
  // highest member below the pointer, else on the tail.

  // Insert stage
  // An insert is compared with the pointers in its own cycle and applied in
  // the next. The pointers change only at a commit, after the passes, and the
  // list state is read where the insert is applied.
  logic                                 insert_q;
  addr_t                                insert_tid_q;
  group_t                               insert_group_q;
  logic   [NumLists-1:0]                insert_member_q;
  logic   [NumLists-1:0]                insert_after_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      insert_q <= 1'b0;
    end else begin
      insert_q <= insert && !begin_plan;
    end
  end

  always_ff @(posedge clk) begin
    if (insert) begin
      insert_tid_q    <= insert_tid;
      insert_group_q  <= insert_group;
      insert_member_q <= insert_member;
      for (int index = 0; index < NumLists; index++) begin
        insert_after_q[index] <= insert_tid >= pointers[index][insert_group];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      populated <= '0;
      above <= '0;
      below <= '0;
      granted <= '0;
    end else if (begin_plan) begin
      populated <= '0;
      above <= '0;
      below <= '0;
      granted <= '0;
    end else if (insert_q) begin
      for (int index = 0; index < NumLists; index++) begin
        if (insert_member_q[index]) begin
          populated[index][insert_group_q] <= 1'b1;
          if (insert_after_q[index]) begin
            above[index][insert_group_q] <= 1'b1;
          end else begin
            below[index][insert_group_q] <= 1'b1;
          end
        end
      end
    end else if (step) begin
      for (int index = 0; index < NumLists; index++) begin
        if (list == list_e'(index)) begin
          populated[index][group] <= !step_empty;
          if (step_granted) begin
            granted[index][group] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert_q) begin
      for (int index = 0; index < NumLists; index++) begin
        if (insert_member_q[index]) begin
          if (insert_after_q[index] || !above[index][insert_group_q]) begin
            cursors[index][insert_group_q] <= insert_tid_q;
          end
          if (!populated[index][insert_group_q]
              || (!insert_after_q[index] && !below[index][insert_group_q])) begin
            preds[index][insert_group_q] <= insert_tid_q;
          end
        end
      end
    end else if (step) begin
      for (int index = 0; index < NumLists; index++) begin
        if (list == list_e'(index)) begin
          cursors[index][group] <= step_cursor;
          preds[index][group]   <= step_pred;
          if (step_granted) begin
            successors[index][group] <= step_cursor;
          end
        end
      end
    end
  end

  // Pointers move only when a plan completes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointers <= '0;
    end else if (commit) begin
      for (int index = 0; index < NumLists; index++) begin
        for (int g = 0; g < NumGroups; g++) begin
          if (granted[index][g]) begin
            pointers[index][g] <= successors[index][g];
          end
        end
      end
    end
  end

  // Three lists in a two-bit index, so the entries are picked by compare
  logic [NumGroups-1:0] list_populated;
  logic                 list_inserted;

  always_comb begin
    cursor         = cursors[ListAll][group];
    pred           = preds[ListAll][group];
    list_populated = populated[ListAll];
    list_inserted  = insert_member_q[ListAll];
    for (int index = 0; index < NumLists; index++) begin
      if (list == list_e'(index)) begin
        cursor         = cursors[index][group];
        pred           = preds[index][group];
        list_populated = populated[index];
        list_inserted  = insert_member_q[index];
      end
    end
  end

  // Selected list state
  // Registered from this cycle's group and list with this cycle's update.
  // The pass reads it from the second cycle after a change of group or list.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nonempty <= 1'b0;
    end else if (begin_plan) begin
      nonempty <= 1'b0;
    end else if (insert_q) begin
      nonempty <= list_populated[group] || (insert_group_q == group && list_inserted);
    end else if (step) begin
      nonempty <= !step_empty;
    end else begin
      nonempty <= list_populated[group];
    end
  end

  // ---------------------------------------------------------------------------
  // Group totals
  // ---------------------------------------------------------------------------
  // The comparisons with the limits are registered with the totals, which
  // keeps them off the path from the selected group to the burst request.
  // The step flags hold the comparisons after one more burst. Each flag is
  // worked out for both outcomes of this cycle's placement, so the group of
  // the placement only picks between them.
  slot_count_t [NumGroups-1:0] totals;
  slot_count_t [NumGroups-1:0] totals_next;
  logic        [NumGroups-1:0] below_limit;
  logic        [NumGroups-1:0] below_cap;
  logic        [NumGroups-1:0] below_limit_step;
  logic        [NumGroups-1:0] below_cap_step;
  logic        [NumGroups-1:0] below_limit_next;
  logic        [NumGroups-1:0] below_cap_next;
  logic        [NumGroups-1:0] below_limit_step_next;
  logic        [NumGroups-1:0] below_cap_step_next;
  logic                        placed_here;
  logic                        clear_totals;

  function automatic logic total_below(slot_count_t total, logic [1:0] extra, slot_count_t limit);
    return ({1'b0, total} + (SlotCountW + 1)'(extra)) < {1'b0, limit};
  endfunction

  always_comb begin
    totals_next = totals;
    if (clear_totals) begin
      totals_next = '0;
    end else if (placed) begin
      totals_next[placed_group] = totals[placed_group] + 1'b1;
    end
  end

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      logic [2:0] cap_flags;
      logic [2:0] limit_flags;
      for (int unsigned extra = 0; extra < 3; extra++) begin
        cap_flags[extra] = total_below(totals[g], 2'(extra), tables.group_cap[g]);
        limit_flags[extra] = total_below(totals[g], 2'(extra), tables.group_guarantee[g]) &&
            cap_flags[extra];
      end
      if (clear_totals) begin
        below_cap_next[g] = total_below('0, 2'd0, tables.group_cap[g]);
        below_cap_step_next[g] = total_below('0, 2'd1, tables.group_cap[g]);
        below_limit_next[g] = total_below('0, 2'd0, tables.group_guarantee[g]) && below_cap_next[g];
        below_limit_step_next[g] = total_below('0, 2'd1, tables.group_guarantee[g]) &&
            below_cap_step_next[g];
      end else if (placed && placed_group == group_t'(g)) begin
        below_cap_next[g]        = cap_flags[1];
        below_cap_step_next[g]   = cap_flags[2];
        below_limit_next[g]      = limit_flags[1];
        below_limit_step_next[g] = limit_flags[2];
      end else begin
        below_cap_next[g]        = cap_flags[0];
        below_cap_step_next[g]   = cap_flags[1];
        below_limit_next[g]      = limit_flags[0];
        below_limit_step_next[g] = limit_flags[1];
      end
    end
  end

  assign placed_here = placed && (placed_group == group);

  // The totals are cleared one cycle after the plan begins, which keeps the
  // start input off the 128 limit flags. No burst is placed that early.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_totals <= 1'b0;
    end else begin
      clear_totals <= begin_plan;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      totals           <= '0;
      below_limit      <= '0;
      below_cap        <= '0;
      below_limit_step <= '0;
      below_cap_step   <= '0;
      under_limit      <= 1'b0;
      under_cap        <= 1'b0;
    end else begin
      totals           <= totals_next;
      below_limit      <= below_limit_next;
      below_cap        <= below_cap_next;
      below_limit_step <= below_limit_step_next;
      below_cap_step   <= below_cap_step_next;
      under_limit      <= placed_here ? below_limit_step[group] : below_limit[group];
      under_cap        <= placed_here ? below_cap_step[group] : below_cap[group];
    end
  end

  // The guarantee pass decides whether to serve a group in the cycle it
  // selects it, so this one is read directly.
  assign servable = list_populated[group] && below_limit[group];

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      eligible[g] = (tables.group_weight[g] != '0) && list_populated[g] && below_cap[g];
    end
  end

  // ---------------------------------------------------------------------------
  // Deficits and start groups
  // ---------------------------------------------------------------------------
  // The plan works on copies, so an aborted plan leaves the kept values alone
  deficit_t [NumWeighted-1:0][NumGroups-1:0] deficits;
  deficit_t [NumWeighted-1:0][NumGroups-1:0] deficits_kept;
  group_t   [NumWeighted-1:0]                starts;
  group_t   [NumWeighted-1:0]                starts_kept;
  deficit_t                                  deficit;
  deficit_t                                  deficit_stored;
  deficit_t                                  deficit_next;
  logic                                      deficit_write;
  logic     [    WeightW-1:0]                weight;
  logic     [     DeficitW:0]                raised;

  always_comb begin
    deficit_stored = deficits[WeightedFca][group];
    start_group    = starts[WeightedFca];
    for (int index = 0; index < NumWeighted; index++) begin
      if (weighted == weighted_e'(index)) begin
        deficit_stored = deficits[index][group];
        start_group    = starts[index];
      end
    end
  end

  // The selected deficit and weight are registered like the list state
  // above, so the pass raises a deficit no sooner than the second cycle
  // after it changes group.
  assign deficit_write = raise || clear || consume;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deficit <= '0;
      weight  <= '0;
    end else begin
      deficit <= deficit_write ? deficit_next : deficit_stored;
      weight  <= tables.group_weight[group];
    end
  end

  assign raised = {1'b0, deficit} + (DeficitW + 1)'(weight);

  always_comb begin
    deficit_next = deficit;
    if (raise) begin
      deficit_next = raised[DeficitW] ? '1 : raised[DeficitW-1:0];
    end else if (clear) begin
      deficit_next = '0;
    end else if (consume) begin
      deficit_next = deficit - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deficits      <= '0;
      deficits_kept <= '0;
      starts        <= '0;
      starts_kept   <= '0;
    end else if (begin_plan) begin
      deficits <= deficits_kept;
      starts   <= starts_kept;
    end else if (commit) begin
      deficits_kept <= deficits;
      starts_kept   <= starts;
    end else begin
      for (int index = 0; index < NumWeighted; index++) begin
        if (weighted == weighted_e'(index)) begin
          if (deficit_write) begin
            deficits[index][group] <= deficit_next;
          end
          if (start_set) begin
            starts[index] <= start_value;
          end
        end
      end
    end
  end

  // Credit of the selected group, valid from the cycle after its raise,
  // since the group stays selected while it is served
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit       <= 1'b0;
      credit_spare <= 1'b0;
    end else begin
      credit       <= (deficit_next != '0);
      credit_spare <= (deficit_next > deficit_t'(1));
    end
  end

endmodule
