// =============================================================================
// oc_mcs_decide.sv : class and MODCOD decision per snapshot
// =============================================================================

module oc_mcs_decide
  import oc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Active tables
    input logic     [NumCarriers-1:0] carrier_enable,
    input class_t   [NumCarriers-1:0] carrier_class,
    input esn0_t    [ NumModcods-1:0] modcod_esn0_req,
    input payload_t [ NumModcods-1:0] modcod_payload,
    input logic     [    MarginW-1:0] margin,

    // Snapshot with its held Es/N0
    input logic      in_valid,
    input snapshot_t in_snap,
    input esn0_t     in_held,

    // Decision, burst counts still zero
    output logic     out_valid,
    output demand_t  out_dem,
    output logic     out_served,
    output modcod_t  out_modcod,
    output payload_t out_payload,
    output rate_t    out_cra_kbps,
    output rate_t    out_rbdc_kbps
);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  localparam int unsigned Groups = 4;
  localparam int unsigned GroupSize = NumModcods / Groups;
  localparam int unsigned ScoreW = PayloadW + NumClasses - 1;
  localparam int unsigned TopClass = NumClasses - 1;

  typedef logic signed [Esn0W:0] level_t;
  typedef logic [ScoreW-1:0] score_t;

  typedef struct packed {
    logic     valid;
    modcod_t  modcod;
    payload_t payload;
  } choice_t;

  typedef struct packed {
    logic     valid;
    modcod_t  modcod;
    payload_t payload;
    esn0_t    esn0_req;
  } robust_t;

  typedef struct packed {
    logic     valid;
    class_t   burst_class;
    modcod_t  modcod;
    payload_t payload;
    score_t   score;
  } offer_t;

  // Ties keep the lower index, which is always the first argument
  function automatic choice_t larger_payload(choice_t low, choice_t high);
    if (high.valid && (!low.valid || high.payload > low.payload)) begin
      return high;
    end
    return low;
  endfunction

  function automatic robust_t lower_requirement(robust_t low, robust_t high);
    esn0_t low_req;
    esn0_t high_req;
    low_req  = low.esn0_req;
    high_req = high.esn0_req;
    if (high.valid && (!low.valid || high_req < low_req)) begin
      return high;
    end
    return low;
  endfunction

  function automatic choice_t largest_of_four(choice_t [3:0] four);
    return larger_payload(larger_payload(four[0], four[1]), larger_payload(four[2], four[3]));
  endfunction

  function automatic robust_t easiest_of_four(robust_t [3:0] four);
    return
        lower_requirement(lower_requirement(four[0], four[1]), lower_requirement(four[2], four[3]));
  endfunction

  function automatic offer_t higher_score(offer_t low, offer_t high);
    if (high.valid && (!low.valid || high.score > low.score)) begin
      return high;
    end
    return low;
  endfunction

  function automatic esn0_t class_estimate(esn0_t held, class_t k);
    level_t sum;
    sum = level_t'(held) + level_t'(ClassOffsetQ4[k]);
    if (sum > level_t'(2 ** (Esn0W - 1) - 1)) begin
      return esn0_t'(2 ** (Esn0W - 1) - 1);
    end
    return esn0_t'(sum);
  endfunction

  // ---------------------------------------------------------------------------
  // Table-derived values
  // ---------------------------------------------------------------------------
  // These lag the tables by up to three cycles. The tables are stable from
  // the bank swap to the end of the scan, and every value is read at least
  // four stages after the snapshot enters, so no snapshot sees a mixture. The
  // payloads and the requirements of the robust pick are registered on entry,
  // because they arrive late from the command unit and feed trees of compares.
  payload_t    [NumModcods-1:0] payload_q;
  esn0_t       [NumModcods-1:0] esn0_req_q;
  level_t      [NumModcods-1:0] threshold;
  level_t      [NumModcods-1:0] threshold_q;
  logic        [NumModcods-1:0] enabled;
  logic        [NumModcods-1:0] enabled_q;
  class_mask_t                  has_carrier;
  class_mask_t                  has_carrier_q;
  robust_t     [NumModcods-1:0] robust_leaf;
  robust_t     [    Groups-1:0] robust_group;
  robust_t     [    Groups-1:0] robust_group_q;
  choice_t                      robust_q;

  // The requirement only ranks the candidates
  /* verilator lint_off UNUSEDSIGNAL */
  robust_t                      robust_best;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned m = 0; m < NumModcods; m++) begin
      threshold[m]            = level_t'($signed(modcod_esn0_req[m])) + level_t'({1'b0, margin});
      enabled[m]              = (payload_q[m] != '0);
      robust_leaf[m].valid    = enabled[m];
      robust_leaf[m].modcod   = modcod_t'(m);
      robust_leaf[m].payload  = payload_q[m];
      robust_leaf[m].esn0_req = esn0_req_q[m];
    end

    for (int unsigned g = 0; g < Groups; g++) begin
      robust_group[g] = easiest_of_four(robust_leaf[g*GroupSize+:GroupSize]);
    end

    for (int unsigned k = 0; k < NumClasses; k++) begin
      has_carrier[k] = 1'b0;
      for (int unsigned c = 0; c < NumCarriers; c++) begin
        has_carrier[k] |= carrier_enable[c] && (carrier_class[c] == class_t'(k));
      end
    end
  end

  assign robust_best = easiest_of_four(robust_group_q);

  always_ff @(posedge clk) begin
    payload_q        <= modcod_payload;
    esn0_req_q       <= modcod_esn0_req;
    threshold_q      <= threshold;
    enabled_q        <= enabled;
    has_carrier_q    <= has_carrier;
    robust_group_q   <= robust_group;
    robust_q.valid   <= robust_best.valid;
    robust_q.modcod  <= robust_best.modcod;
    robust_q.payload <= robust_best.payload;
  end

  // ---------------------------------------------------------------------------
  // Estimates
  // ---------------------------------------------------------------------------
  logic                       estimate_valid;
  snapshot_t                  estimate_snap;
  esn0_t     [NumClasses-1:0] estimate;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      estimate_valid <= 1'b0;
    end else begin
      estimate_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      estimate_snap <= in_snap;
      for (int unsigned k = 0; k < NumClasses; k++) begin
        estimate[k] <= class_estimate(in_held, class_t'(k));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Threshold compare
  // ---------------------------------------------------------------------------
  logic                                       usable_valid;
  snapshot_t                                  usable_snap;
  logic      [NumClasses-1:0][NumModcods-1:0] usable_next;
  logic      [NumClasses-1:0][NumModcods-1:0] usable;

  always_comb begin
    for (int unsigned k = 0; k < NumClasses; k++) begin
      for (int unsigned m = 0; m < NumModcods; m++) begin
        usable_next[k][m] = enabled_q[m] &&
            (level_t'($signed(estimate[k])) >= $signed(threshold_q[m]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      usable_valid <= 1'b0;
    end else begin
      usable_valid <= estimate_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (estimate_valid) begin
      usable_snap <= estimate_snap;
      usable      <= usable_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Best MODCOD per class, first half
  // ---------------------------------------------------------------------------
  logic                                         group_valid;
  snapshot_t                                    group_snap;
  choice_t     [NumClasses-1:0][NumModcods-1:0] leaf;
  choice_t     [NumClasses-1:0][    Groups-1:0] group_next;
  choice_t     [NumClasses-1:0][    Groups-1:0] group_best;
  class_mask_t                                  group_any;

  always_comb begin
    for (int unsigned k = 0; k < NumClasses; k++) begin
      for (int unsigned m = 0; m < NumModcods; m++) begin
        leaf[k][m].valid   = usable[k][m];
        leaf[k][m].modcod  = modcod_t'(m);
        leaf[k][m].payload = payload_q[m];
      end
      for (int unsigned g = 0; g < Groups; g++) begin
        group_next[k][g] = largest_of_four(leaf[k][g*GroupSize+:GroupSize]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
    end else begin
      group_valid <= usable_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (usable_valid) begin
      group_snap <= usable_snap;
      group_best <= group_next;
      for (int unsigned k = 0; k < NumClasses; k++) begin
        group_any[k] <= |usable[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Best MODCOD per class, second half
  // ---------------------------------------------------------------------------
  logic                         best_valid;
  snapshot_t                    best_snap;
  choice_t     [NumClasses-1:0] best_next;
  choice_t     [NumClasses-1:0] best;
  class_mask_t                  class_ok_next;
  class_mask_t                  class_ok;

  always_comb begin
    for (int unsigned k = 0; k < NumClasses; k++) begin
      best_next[k] = largest_of_four(group_best[k]);
      class_ok_next[k] = group_any[k] && has_carrier_q[k] && (class_t'(k) >= group_snap.class_min);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_valid <= 1'b0;
    end else begin
      best_valid <= group_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (group_valid) begin
      best_snap <= group_snap;
      best      <= best_next;
      class_ok  <= class_ok_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Preferred class, first half
  // ---------------------------------------------------------------------------
  localparam int unsigned Pairs = NumClasses / 2;

  logic                         pair_valid;
  demand_t                      pair_next;
  demand_t                      pair_dem;
  rate_t                        pair_cra_kbps;
  rate_t                        pair_rbdc_kbps;
  offer_t      [NumClasses-1:0] offer;
  offer_t      [     Pairs-1:0] pair_offer_next;
  offer_t      [     Pairs-1:0] pair_offer;
  class_mask_t                  fallback_mask;
  class_t                       fallback_class;
  logic                         pair_fallback;
  class_t                       pair_fallback_class;

  always_comb begin
    pair_next            = '0;
    pair_next.tid        = best_snap.tid;
    pair_next.present    = best_snap.present;
    pair_next.group      = best_snap.group;
    pair_next.usable     = class_ok;
    pair_next.vbdc_bytes = best_snap.vbdc_bytes;
    fallback_class       = '0;

    for (int unsigned k = 0; k < NumClasses; k++) begin
      offer[k].valid       = class_ok[k];
      offer[k].burst_class = class_t'(k);
      offer[k].modcod      = best[k].modcod;
      offer[k].payload     = best[k].payload;
      offer[k].score       = score_t'(best[k].payload) << (TopClass - k);
      if (class_ok[k]) begin
        pair_next.modcod[k]  = best[k].modcod;
        pair_next.payload[k] = best[k].payload;
      end

      // Highest class with a carrier from class_min up
      fallback_mask[k] = has_carrier_q[k] && (class_t'(k) >= best_snap.class_min);
      if (fallback_mask[k]) begin
        fallback_class = class_t'(k);
      end
    end

    for (int unsigned i = 0; i < Pairs; i++) begin
      pair_offer_next[i] = higher_score(offer[2*i], offer[2*i+1]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
    end else begin
      pair_valid <= best_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (best_valid) begin
      pair_dem            <= pair_next;
      pair_cra_kbps       <= best_snap.cra_kbps;
      pair_rbdc_kbps      <= best_snap.rbdc_kbps;
      pair_offer          <= pair_offer_next;
      pair_fallback       <= |fallback_mask;
      pair_fallback_class <= fallback_class;
    end
  end

  // ---------------------------------------------------------------------------
  // Preferred class, second half and record
  // ---------------------------------------------------------------------------
  demand_t  record_next;
  logic     served_next;
  modcod_t  modcod_pick;
  payload_t payload_pick;

  // The score only ranks the offers
  /* verilator lint_off UNUSEDSIGNAL */
  offer_t   winner;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    winner       = higher_score(higher_score(pair_offer[0], pair_offer[1]), pair_offer[2]);
    record_next  = pair_dem;
    served_next  = 1'b0;
    modcod_pick  = '0;
    payload_pick = '0;

    if (!pair_dem.present) begin
      record_next.usable  = '0;
      record_next.modcod  = '0;
      record_next.payload = '0;
    end else if (winner.valid) begin
      record_next.pref_class = winner.burst_class;
      served_next            = 1'b1;
      modcod_pick            = winner.modcod;
      payload_pick           = winner.payload;
    end else begin
      record_next.no_usable = 1'b1;
      if (pair_fallback && robust_q.valid) begin
        record_next.pref_class                   = pair_fallback_class;
        record_next.usable[pair_fallback_class]  = 1'b1;
        record_next.modcod[pair_fallback_class]  = robust_q.modcod;
        record_next.payload[pair_fallback_class] = robust_q.payload;
        served_next                              = 1'b1;
        modcod_pick                              = robust_q.modcod;
        payload_pick                             = robust_q.payload;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= pair_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid) begin
      out_dem       <= record_next;
      out_served    <= served_next;
      out_modcod    <= modcod_pick;
      out_payload   <= payload_pick;
      out_cra_kbps  <= pair_cra_kbps;
      out_rbdc_kbps <= pair_rbdc_kbps;
    end
  end

endmodule
