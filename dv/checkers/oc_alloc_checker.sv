// =============================================================================
// oc_alloc_checker.sv : demand allocator protocol assertions
// =============================================================================

module oc_alloc_checker
  import oc_pkg::*;
  import oc_alloc_pkg::*;
#(
    parameter int unsigned Terminals = NumTerminals,
    parameter bit          Probes    = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Plan control
    input logic compute,
    input logic scan_done,
    input logic cra_done,
    input logic abort,
    input logic done,
    input logic done_cra_only,
    input logic decision_parity,
    input logic decision_emitted,

    // Scan
    input logic      scan_req_valid,
    input logic      scan_req_ready,
    input scan_req_t scan_req,
    input logic      dem_valid,
    input logic      dem_ready,
    input demand_t   dem,

    // Bursts
    input logic       burst_req_valid,
    input logic       burst_req_ready,
    input burst_req_t burst_req,
    input logic       rsp_valid,
    input burst_rsp_t rsp,

    // Events
    input logic         [3:0] unplaced,
    input burst_count_t       unplaced_bursts,

    // Probes inside the unit, connected when Probes is set
    input pass_e       pass = PassIdle,
    input logic        visit = 1'b0,
    input logic        visit_placed = 1'b0,
    input logic        visit_unlinked = 1'b0,
    input class_mask_t full = '0,

    // Classes skipped without a search, probed like the above
    input logic        cra_push = 1'b0,
    input class_mask_t cra_push_skipped = '0,
    input logic        cra_miss = 1'b0,
    input class_t      cra_class = '0,
    input class_mask_t cra_blocked = '0,
    input class_mask_t cra_blocked_next = '0,
    input logic        pass_load_try = 1'b0,
    input logic        pass_load_idle = 1'b0,
    input logic        pass_met = 1'b0,
    input class_mask_t pass_candidates = '0,
    input class_t      pass_first = '0
);

  localparam int unsigned TidCountW = $clog2(Terminals + 1);
  localparam int unsigned OpenW = 4;
  localparam logic [TidW:0] TidLimit = (TidW + 1)'(Terminals);

  typedef enum logic [1:0] {
    StepIdle,
    StepScan,
    StepCra,
    StepPasses
  } step_e;

  // ---------------------------------------------------------------------------
  // Plan tracking
  // ---------------------------------------------------------------------------
  step_e step;
  logic [TidCountW-1:0] reqs_left;
  logic [TidCountW-1:0] dems_left;
  logic [OpenW-1:0] outstanding;
  logic abort_seen;
  logic cra_tid_valid;
  tid_t cra_tid;
  logic scan_take;
  logic dem_take;
  logic burst_take;

  assign scan_take  = scan_req_valid && scan_req_ready;
  assign dem_take   = dem_valid && dem_ready;
  assign burst_take = burst_req_valid && burst_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step          <= StepIdle;
      reqs_left     <= '0;
      dems_left     <= '0;
      outstanding   <= '0;
      abort_seen    <= 1'b0;
      cra_tid_valid <= 1'b0;
      cra_tid       <= '0;
    end else begin
      if (scan_take) begin
        reqs_left <= reqs_left - 1'b1;
      end
      if (dem_take) begin
        dems_left <= dems_left - 1'b1;
      end
      if (burst_take && !rsp_valid) begin
        outstanding <= outstanding + 1'b1;
      end else if (rsp_valid && !burst_take) begin
        outstanding <= outstanding - 1'b1;
      end
      if (abort) begin
        abort_seen <= 1'b1;
      end
      if (burst_take) begin
        cra_tid_valid <= 1'b1;
        cra_tid       <= burst_req.tid;
      end

      case (step)
        StepIdle: begin
          if (compute) begin
            step          <= StepScan;
            reqs_left     <= TidCountW'(Terminals);
            dems_left     <= TidCountW'(Terminals);
            abort_seen    <= abort;
            cra_tid_valid <= 1'b0;
          end
        end
        StepScan:   if (scan_done) step <= StepCra;
        StepCra:    if (cra_done) step <= StepPasses;
        StepPasses: if (done) step <= StepIdle;
        default:    step <= StepIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Pass order
  // ---------------------------------------------------------------------------
  a_compute_idle :
  assert property (@(posedge clk) disable iff (!rst_n) compute |-> step == StepIdle)
  else $error("compute while a plan is computing");

  a_scan_done_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_done |-> step == StepScan && dems_left == '0)
  else $error("scan_done out of order or before the last demand record");

  a_cra_done_order :
  assert property (@(posedge clk) disable iff (!rst_n) cra_done |-> step == StepCra)
  else $error("cra_done out of order");

  a_done_order :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> step == StepPasses)
  else $error("done before the end of the CRA pass");

  a_done_cra_only :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> done_cra_only == abort_seen)
  else $error("done_cra_only %0b, abort seen %0b", $sampled(done_cra_only), $sampled(abort_seen));

  a_pulses_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({scan_done, cra_done, done}))
  else $error("plan pulses overlap");

  // ---------------------------------------------------------------------------
  // Settlement after the emission decision
  // ---------------------------------------------------------------------------
  // The plan writer toggles decision_parity at every plan it decides, so it
  // matches the parity of the finished plans once the last one is decided.
  logic prev_valid;
  logic prev_complete;
  logic finish_parity;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_valid    <= 1'b0;
      prev_complete <= 1'b0;
      finish_parity <= 1'b0;
    end else if (done) begin
      prev_valid    <= 1'b1;
      prev_complete <= !done_cra_only;
      finish_parity <= !finish_parity;
    end
  end

  a_scan_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_req_valid && prev_valid |-> decision_parity == finish_parity)
  else $error("scan request before the plan writer decided the previous plan");

  a_settle_emitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_req_valid && scan_req.settle_bytes != '0 |-> prev_valid && prev_complete
      && decision_emitted)
  else $error("tid %0d settles %0d bytes of a plan that was not emitted complete",
              $sampled(scan_req.tid), $sampled(scan_req.settle_bytes));

  a_decided_before_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && prev_valid |-> decision_parity == finish_parity)
  else $error("plan finished before the plan writer decided the one before it");

  // ---------------------------------------------------------------------------
  // Scan requests and demand records
  // ---------------------------------------------------------------------------
  a_scan_req_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_req_valid |-> step == StepScan && reqs_left != '0)
  else $error("scan request outside the scan");

  a_scan_req_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_req_valid |-> scan_req.tid == tid_t'(reqs_left) - tid_t'(1))
  else $error("scan request for tid %0d, %0d left", $sampled(scan_req.tid), $sampled(reqs_left));

  // The held checks sample the reset in the antecedent as well, because a
  // reset of one cycle is released again before disable iff looks at it.
  a_scan_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && scan_req_valid && !scan_req_ready |=> scan_req_valid && $stable(
      scan_req
  ))
  else $error("scan request changed before it was taken");

  a_dem_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      dem_ready |-> step == StepScan && dems_left != '0)
  else $error("demand record taken outside the scan");

  a_dem_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dem_take |-> dem.tid == tid_t'(dems_left) - tid_t'(1))
  else $error("demand record for tid %0d, %0d left", $sampled(dem.tid), $sampled(dems_left));

  a_dem_known :
  assert property (@(posedge clk) disable iff (!rst_n) dem_valid |-> !$isunknown(dem))
  else $error("demand record unknown while valid");

  a_dem_after_req :
  assert property (@(posedge clk) disable iff (!rst_n) dem_take |-> dems_left > reqs_left)
  else $error("demand record ahead of its scan request");

  // ---------------------------------------------------------------------------
  // Burst requests
  // ---------------------------------------------------------------------------
  a_burst_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_req_valid |-> step == StepCra || step == StepPasses)
  else $error("burst request outside the passes");

  a_burst_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && burst_req_valid && !burst_req_ready |=> burst_req_valid && $stable(
      burst_req
  ))
  else $error("burst request changed before it was taken");

  a_burst_known :
  assert property (@(posedge clk) disable iff (!rst_n) burst_req_valid |-> !$isunknown(burst_req))
  else $error("burst request unknown while valid");

  a_burst_category :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_req_valid |-> (burst_req.category == CatCra) == (step == StepCra))
  else $error("burst category %0d in the wrong pass", $sampled(burst_req.category));

  a_cra_no_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_req_valid && burst_req.category == CatCra |-> burst_req.vbdc_bytes == '0)
  else $error("CRA burst carries VBDC bytes");

  a_cra_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_take && step == StepCra && cra_tid_valid |-> burst_req.tid >= cra_tid)
  else $error("CRA burst for tid %0d after tid %0d", $sampled(burst_req.tid), $sampled(cra_tid));

  a_burst_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_req_valid |-> {1'b0, burst_req.tid} < TidLimit
      && burst_req.burst_class < class_t'(NumClasses)
      && burst_req.target < unit_t'(NumUnits))
  else $error("burst request field out of range");

  a_seed_new_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_req_valid && burst_req.seed_unit0 |-> burst_req.row_new)
  else $error("seed_unit0 without row_new");

  a_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> !$isunknown(
      rsp.fit
  ) && (!rsp.fit || !$isunknown(
      rsp
  )))
  else $error("placement result unknown");

  a_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> outstanding != '0)
  else $error("response without an open request");

  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding != '1)
  else $error("too many burst requests open");

  // A CRA burst depends on the answer to the one before it, which may come
  // in the same cycle
  a_cra_one_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_take && step == StepCra |-> outstanding == '0 || (outstanding == 1 && rsp_valid))
  else $error("CRA burst request taken while one is open");

  a_passes_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      cra_done || done |-> outstanding == '0 && !burst_req_valid)
  else $error("pass ended with a burst request open");

  // ---------------------------------------------------------------------------
  // Pass order seen in burst categories
  // ---------------------------------------------------------------------------
  // The passes after CRA ask for RBDC, VBDC, RBDC, VBDC and FCA bursts in
  // that order, so a category may only repeat or move forward in the list.
  localparam int unsigned NumStages = 5;
  localparam category_e StageCategory[NumStages] = '{CatRbdc, CatVbdc, CatRbdc, CatVbdc, CatFca};

  typedef logic [2:0] stage_t;

  stage_t stage;
  stage_t stage_next;
  logic   stage_found;

  always_comb begin
    stage_next  = stage;
    stage_found = 1'b0;
    for (int index = NumStages - 1; index >= 0; index--) begin
      if (stage_t'(index) >= stage && StageCategory[index] == burst_req.category) begin
        stage_next  = stage_t'(index);
        stage_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || compute) begin
      stage <= '0;
    end else if (burst_take && step == StepPasses) begin
      stage <= stage_next;
    end
  end

  a_category_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_take && step == StepPasses |-> stage_found)
  else
    $error(
        "category %0d burst after pass stage %0d", $sampled(burst_req.category), $sampled(stage)
    );

  a_one_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_take |-> outstanding == '0 || (outstanding == 1 && rsp_valid))
  else $error("burst request taken while one is open");

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  // After an abort in the passes only the request already offered may be
  // taken, and the plan ends as soon as the placer has answered.
  localparam int unsigned AbortLimit = 8;

  logic [3:0] abort_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || step != StepPasses || !abort_seen || outstanding != '0 || burst_req_valid) begin
      abort_wait <= '0;
    end else begin
      abort_wait <= abort_wait + 1'b1;
    end
  end

  a_abort_no_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && step == StepPasses && abort_seen && !burst_req_valid |=> !burst_req_valid)
  else $error("burst request offered after the abort");

  a_abort_ends :
  assert property (@(posedge clk) disable iff (!rst_n) abort_wait < 4'(AbortLimit))
  else $error("plan still running %0d cycles after an abort", AbortLimit);

  // ---------------------------------------------------------------------------
  // Passes inside the unit
  // ---------------------------------------------------------------------------
  localparam int unsigned VisitLimit = NumSlots + 3 * Terminals;
  localparam int unsigned FullLimit = 8;

  function automatic pass_e pass_after(pass_e current);
    case (current)
      PassIdle:          return PassRbdcGuarantee;
      PassRbdcGuarantee: return PassVbdcGuarantee;
      PassVbdcGuarantee: return PassRbdcWeighted;
      PassRbdcWeighted:  return PassVbdcWeighted;
      PassVbdcWeighted:  return PassFca;
      default:           return PassIdle;
    endcase
  endfunction

  pass_e                            pass_past;
  logic                             fca_left;
  logic  [$clog2(VisitLimit+2)-1:0] visits;
  logic  [                     3:0] full_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_past <= PassIdle;
      fca_left  <= 1'b0;
      visits    <= '0;
      full_wait <= '0;
    end else begin
      pass_past <= pass;
      if (compute) begin
        fca_left <= 1'b0;
        visits   <= '0;
      end else begin
        if (pass_past == PassFca && pass == PassIdle) fca_left <= 1'b1;
        if (visit) visits <= visits + 1'b1;
      end
      if (pass_is_weighted(
              pass
          ) && pass == pass_past && full == '1 && outstanding == '0 && !burst_req_valid) begin
        full_wait <= full_wait + 1'b1;
      end else begin
        full_wait <= '0;
      end
    end
  end

  if (Probes) begin : g_probes
    a_pass_order :
    assert property (@(posedge clk) disable iff (!rst_n) pass != pass_past |-> pass == pass_after(
        pass_past
    ) || (pass == PassIdle && abort_seen))
    else $error("pass %0d follows pass %0d", $sampled(pass), $sampled(pass_past));

    a_pass_step :
    assert property (@(posedge clk) disable iff (!rst_n) pass != PassIdle |-> step == StepPasses)
    else $error("pass %0d outside the passes", $sampled(pass));

    a_pass_category :
    assert property (@(posedge clk) disable iff (!rst_n)
        burst_req_valid && step == StepPasses |-> burst_req.category == pass_category(
        pass
    ))
    else $error("category %0d burst in pass %0d", $sampled(burst_req.category), $sampled(pass));

    a_unplaced_pass :
    assert property (@(posedge clk) disable iff (!rst_n)
        (unplaced & ~(4'b0001 << CatCra)) != '0 |-> unplaced == (4'b0001 << pass_category(
        pass
    )))
    else $error("unplaced burst of another category in pass %0d", $sampled(pass));

    a_complete_plan :
    assert property (@(posedge clk) disable iff (!rst_n) done && !done_cra_only |-> fca_left)
    else $error("complete plan before the end of the FCA pass");

    // Every visit places or unlinks, which bounds the visits of a plan and
    // rules out a weighted round that does neither
    a_visit_progress :
    assert property (@(posedge clk) disable iff (!rst_n) visit |-> visit_placed || visit_unlinked)
    else $error("visit that neither placed nor unlinked");

    a_visit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) visits <= ($bits(visits))'(VisitLimit))
    else $error("more than %0d visits in a plan", VisitLimit);

    a_visit_step :
    assert property (@(posedge clk) disable iff (!rst_n) visit |-> pass != PassIdle)
    else $error("visit outside the passes");

    a_full_class :
    assert property (@(posedge clk) disable iff (!rst_n)
        burst_take && burst_req.category != CatCra |-> !full[burst_req.burst_class])
    else $error("burst request for full class %0d", $sampled(burst_req.burst_class));

    a_full_ends :
    assert property (@(posedge clk) disable iff (!rst_n) full_wait < 4'(FullLimit))
    else $error("weighted pass still running %0d cycles after every class filled", FullLimit);
  end

  // ---------------------------------------------------------------------------
  // Skipped classes
  // ---------------------------------------------------------------------------
  // A class is skipped when it is blocked without a request of its own: in
  // the CRA pass at the read of a terminal and beside a class that missed,
  // and in the other passes below the class of a loaded visit, or every
  // candidate of a visit that has none open. Each must be full, and full
  // means no free slot in the placer, which the top-level checker asserts.
  class_mask_t cra_skipped;
  class_mask_t pass_skipped;

  always_comb begin
    cra_skipped = cra_push ? cra_push_skipped : '0;
    if (cra_miss) begin
      cra_skipped |= cra_blocked_next & ~cra_blocked & ~(class_mask_t'(1) << cra_class);
    end
    pass_skipped = '0;
    if (pass_load_try) begin
      pass_skipped = pass_candidates & classes_below(pass_first);
    end else if (pass_load_idle && !pass_met) begin
      pass_skipped = pass_candidates;
    end
  end

  if (Probes) begin : g_skip_probes
    a_skip_full :
    assert property (@(posedge clk) disable iff (!rst_n) ((cra_skipped | pass_skipped) & ~full) == '0)
    else
      $error(
          "classes %b skipped with a free slot, full %b",
          $sampled(
              cra_skipped | pass_skipped
          ),
          $sampled(
              full
          )
      );
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  a_unplaced_cra :
  assert property (@(posedge clk) disable iff (!rst_n) unplaced[CatCra] |-> step == StepCra)
  else $error("unplaced CRA counted outside the CRA pass");

  a_unplaced_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (unplaced & ~(4'b0001 << CatCra)) != '0 |-> step == StepPasses)
  else $error("unplaced burst counted outside the passes");

  a_unplaced_one :
  assert property (@(posedge clk) disable iff (!rst_n) unplaced != '0 |-> $onehot(unplaced))
  else $error("unplaced bursts of two categories in one cycle");

  a_unplaced_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      unplaced != '0 |-> unplaced_bursts != '0
      && (unplaced[CatCra] || unplaced_bursts == burst_count_t'(1)))
  else $error("unplaced event of %0d bursts", $sampled(unplaced_bursts));

  a_known_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {scan_req_valid, dem_ready, burst_req_valid, scan_done, cra_done, done, unplaced}
  ))
  else $error("allocator control output unknown");

endmodule
