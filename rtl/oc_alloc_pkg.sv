// =============================================================================
// oc_alloc_pkg.sv : demand entry, pass types and CRA spacing
// =============================================================================

package oc_alloc_pkg;
  import oc_pkg::*;

  // ---------------------------------------------------------------------------
  // Demand entry
  // ---------------------------------------------------------------------------
  // Payload bytes are not stored, because the plan's MODCOD table is fixed
  // for the whole computation and gives them from each class's MODCOD.
  typedef struct packed {
    logic                               present;
    group_t                             group;
    class_t                             pref_class;
    class_mask_t                        usable;
    logic [NumClasses-1:0][ModcodW-1:0] modcod;
    burst_count_t                       cra_left;
    burst_count_t                       rbdc_left;
    vbdc_t                              vbdc_left;
    vbdc_t                              vbdc_granted;
    burst_count_t                       fca_taken;
    class_mask_t                        blocked;
    row_t                               row;
    logic                               row_valid;
    logic                               seed;
    logic                               edge_cra;
    logic                               edge_all;
  } demand_entry_t;

  localparam int unsigned EntryW = $bits(demand_entry_t);

  // ---------------------------------------------------------------------------
  // Group lists
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ListRbdc = 2'd0,
    ListVbdc = 2'd1,
    ListAll  = 2'd2
  } list_e;

  localparam int unsigned NumLists = 3;

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    PassIdle          = 3'd0,
    PassCra           = 3'd1,
    PassRbdcGuarantee = 3'd2,
    PassVbdcGuarantee = 3'd3,
    PassRbdcWeighted  = 3'd4,
    PassVbdcWeighted  = 3'd5,
    PassFca           = 3'd6
  } pass_e;

  // Round-robin state is kept for each weighted pass
  typedef enum logic [1:0] {
    WeightedRbdc = 2'd0,
    WeightedVbdc = 2'd1,
    WeightedFca  = 2'd2
  } weighted_e;

  localparam int unsigned NumWeighted = 3;

  // Deficits saturate at the top of this width
  localparam int unsigned DeficitW = 16;

  typedef logic [DeficitW-1:0] deficit_t;

  function automatic list_e pass_list(pass_e pass);
    case (pass)
      PassRbdcGuarantee, PassRbdcWeighted: return ListRbdc;
      PassVbdcGuarantee, PassVbdcWeighted: return ListVbdc;
      default:                             return ListAll;
    endcase
  endfunction

  function automatic category_e pass_category(pass_e pass);
    case (pass)
      PassCra:                             return CatCra;
      PassRbdcGuarantee, PassRbdcWeighted: return CatRbdc;
      PassVbdcGuarantee, PassVbdcWeighted: return CatVbdc;
      default:                             return CatFca;
    endcase
  endfunction

  // The guarantee passes walk the lists of the weighted passes too
  function automatic weighted_e pass_weighted(pass_e pass);
    case (pass)
      PassRbdcGuarantee, PassRbdcWeighted: return WeightedRbdc;
      PassVbdcGuarantee, PassVbdcWeighted: return WeightedVbdc;
      default:                             return WeightedFca;
    endcase
  endfunction

  function automatic logic pass_is_weighted(pass_e pass);
    return pass inside {PassRbdcWeighted, PassVbdcWeighted, PassFca};
  endfunction

  // ---------------------------------------------------------------------------
  // CRA spacing
  // ---------------------------------------------------------------------------
  // Burst i of n targets floor(i*320/n). Successive targets differ by the
  // quotient of 320/n, plus one each time the running remainder reaches n.
  typedef struct packed {
    unit_t        quotient;
    burst_count_t remainder;
  } cra_step_t;

  localparam int unsigned NumBurstCounts = 2 ** BurstCountW;

  typedef cra_step_t [NumBurstCounts-1:0] cra_step_table_t;

  function automatic cra_step_table_t build_cra_steps();
    cra_step_table_t steps;
    int unsigned     quotient;
    steps    = '0;
    quotient = NumUnits;
    for (int unsigned count = 1; count < NumBurstCounts; count++) begin
      while (quotient * count > NumUnits) begin
        quotient--;
      end
      steps[count].quotient  = unit_t'(quotient);
      steps[count].remainder = burst_count_t'(NumUnits - quotient * count);
    end
    return steps;
  endfunction

  localparam cra_step_table_t CraSteps = build_cra_steps();

  // ---------------------------------------------------------------------------
  // Class masks
  // ---------------------------------------------------------------------------
  function automatic class_t lowest_class(class_mask_t mask);
    class_t result;
    result = '0;
    for (int k = NumClasses - 1; k >= 0; k--) begin
      if (mask[k]) begin
        result = class_t'(k);
      end
    end
    return result;
  endfunction

  function automatic modcod_t class_modcod(logic [NumClasses-1:0][ModcodW-1:0] modcods, class_t k);
    modcod_t result;
    result = '0;
    for (int index = 0; index < NumClasses; index++) begin
      if (k == class_t'(index)) begin
        result = modcods[index];
      end
    end
    return result;
  endfunction

  function automatic class_mask_t classes_below(class_t limit);
    class_mask_t result;
    for (int k = 0; k < NumClasses; k++) begin
      result[k] = (class_t'(k) < limit);
    end
    return result;
  endfunction

  // Classes below the lowest one in the mask, every class if it is empty
  function automatic class_mask_t classes_before(class_mask_t mask);
    class_mask_t result;
    logic        seen;
    seen = 1'b0;
    for (int k = 0; k < NumClasses; k++) begin
      seen      = seen | mask[k];
      result[k] = !seen;
    end
    return result;
  endfunction

  function automatic class_mask_t classes_from(class_t first);
    class_mask_t result;
    for (int k = 0; k < NumClasses; k++) begin
      result[k] = (class_t'(k) >= first);
    end
    return result;
  endfunction

endpackage
