// =============================================================================
// oc_place_tb_pkg.sv : placement reference model for the placer testbench
// =============================================================================

package oc_place_tb_pkg;
  import oc_pkg::*;

  typedef struct {
    bit fit;
    int carrier;
    int start;
    int row;
    bit covers_last;
    int slot;
  } placement_t;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  class place_model;
    int carrier_count;
    int unit_count;
    int class_count;
    bit enable[];
    int carrier_class[];
    int base[];
    bit taken[][];
    bit timeline[$][];

    function new(int carriers, int units_per_frame, int classes);
      carrier_count = carriers;
      unit_count    = units_per_frame;
      class_count   = classes;
      enable        = new[carrier_count];
      carrier_class = new[carrier_count];
      base          = new[carrier_count];
      taken         = new[carrier_count];
      foreach (taken[c]) taken[c] = new[unit_count];
    endfunction

    // Plan start
    function void begin_plan(bit plan_enable[], int plan_class[]);
      int sum;
      sum = 0;
      for (int c = 0; c < carrier_count; c++) begin
        enable[c]        = plan_enable[c];
        carrier_class[c] = plan_class[c];
        base[c]          = sum;
        if (enable[c]) sum += unit_count >> carrier_class[c];
        for (int u = 0; u < unit_count; u++) taken[c][u] = 0;
      end
      timeline.delete();
    endfunction

    function int total_slots();
      int sum;
      sum = 0;
      for (int c = 0; c < carrier_count; c++) if (enable[c]) sum += unit_count >> carrier_class[c];
      return sum;
    endfunction

    // Lowest enabled carrier of the class that is free at the start, or -1
    function int free_carrier(int k, int start);
      for (int c = 0; c < carrier_count; c++) begin
        if (enable[c] && carrier_class[c] == k && !taken[c][start]) return c;
      end
      return -1;
    endfunction

    function bit terminal_fits(bit row[], int start, int span);
      for (int u = start; u < start + span; u++) if (row[u]) return 0;
      return 1;
    endfunction

    // One burst request, applied in acceptance order
    function placement_t place(burst_req_t req);
      placement_t result;
      bit row[];
      int k;
      int span;
      int first;
      int chosen;

      k    = int'(req.burst_class);
      span = 1 << k;
      if (req.row_new) begin
        row = new[unit_count];
        row[0] = req.seed_unit0;
      end else begin
        row = timeline[req.row];
      end

      // Earliest start at or after the target, then once from unit 0
      first  = ((int'(req.target) + span - 1) / span) * span;
      chosen = -1;
      for (int s = first; s + span <= unit_count && chosen < 0; s += span) begin
        if (terminal_fits(row, s, span) && free_carrier(k, s) >= 0) chosen = s;
      end
      for (int s = 0; s + span <= unit_count && chosen < 0; s += span) begin
        if (terminal_fits(row, s, span) && free_carrier(k, s) >= 0) chosen = s;
      end

      result     = '{default: 0};
      result.fit = (k < class_count) && (chosen >= 0);
      if (!result.fit) return result;

      result.start                  = chosen;
      result.carrier                = free_carrier(k, chosen);
      result.covers_last            = (chosen + span == unit_count);
      result.slot                   = base[result.carrier] + chosen / span;
      taken[result.carrier][chosen] = 1;

      // Burst and one unit of guard each side, no wrap
      for (int u = chosen - 1; u <= chosen + span; u++) begin
        if (u >= 0 && u < unit_count) row[u] = 1;
      end
      if (req.row_new) begin
        result.row = timeline.size();
        timeline.push_back(row);
      end else begin
        result.row = int'(req.row);
        timeline[req.row] = row;
      end
      return result;
    endfunction
  endclass

endpackage
